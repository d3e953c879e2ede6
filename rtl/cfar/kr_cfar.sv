// ============================================================================
// kr_cfar.sv : two-dimensional CFAR and detection list
// ============================================================================

module kr_cfar
  import kr_pkg::*;
#(
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  frame_cfg_t  [ NCTX-1:0] i_ctx_cfg,
    input  logic                    i_start,
    input  logic        [CTX_W-1:0] i_start_ctx,
    input  logic                    i_abort,
    output logic                    o_idle,
    // Power rows from kr_dfft
    input  logic                    i_pw_valid,
    output logic                    o_pw_ready,
    input  power_word_t             i_pw,
    // Detections in range order, closed by an eof entry
    output logic                    o_det_valid,
    input  logic                    i_det_ready,
    output det_t                    o_det,
    // Per-frame counts, valid with the eof entry
    output logic        [     31:0] o_det_total,
    output logic                    o_det_overflow
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int TRAIN_D_MAX = 16;
  localparam int GUARD_D_MAX = 8;
  localparam int TRAIN_R_MAX = 8;
  localparam int GUARD_R_MAX = 4;
  localparam int EXTENT_MAX = TRAIN_R_MAX + GUARD_R_MAX;
  // One slot beyond the deepest range window and the row being written. The
  // count is a multiple of BANKS, so any column of all slots is read in
  // GROUPS cycles with one read per bank.
  localparam int BANKS = 9;
  localparam int GROUPS = 3;
  localparam int SLOTS = BANKS * GROUPS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BANK_W = $clog2(BANKS);
  localparam int GROUP_W = $clog2(GROUPS + 1);
  localparam int COL_W = $clog2(ND_MAX);
  localparam int ROW_W = $clog2(NR_MAX);
  localparam int LB_ADDR_W = GROUP_W + COL_W;
  localparam int ALIGN_W = 23;
  localparam int SUM_W = 27;
  localparam int COUNT_W = 6;
  // A full step reads the column in GROUPS cycles and the Doppler word in one
  localparam int PHASE_LAST = GROUPS;
  // Stages from a Doppler word entering the window, and from the range column
  // feed, to the test inputs, and through the threshold
  localparam int DOPPLER_LATENCY = 5;
  localparam int RANGE_LATENCY = 8;
  localparam int THRESH_LATENCY = 7;
  localparam int JOIN_STAGE = DOPPLER_LATENCY + THRESH_LATENCY;
  localparam int RANGE_TAIL = RANGE_LATENCY + THRESH_LATENCY;
  // The range column of a cell is fed one full step before its last Doppler
  // word enters, so its result waits the difference
  localparam int RANGE_WAIT = JOIN_STAGE + PHASE_LAST + 1 - RANGE_TAIL;
  // Stages from the feed of the column after a cell to its local maximum
  localparam int LOCAL_MAX_STAGE = 1;
  localparam int LOCAL_MAX_WAIT = RANGE_TAIL - (PHASE_LAST + 1) - LOCAL_MAX_STAGE;
  localparam int UP_POSITION = SLOTS / 2 - 1;
  localparam int DOWN_POSITION = SLOTS / 2 + 1;

  if (SLOTS < 2 * EXTENT_MAX + 2) begin : g_slots_check
    $error("line buffer needs %0d slots", 2 * EXTENT_MAX + 2);
  end

  if (RANGE_WAIT < 1) begin : g_join_check
    $error("range results must reach the join before the Doppler results");
  end

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SWEEP,
    ST_LIST
  } state_e;

  typedef struct packed {
    logic             valid;
    logic             last;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } step_t;

  function automatic logic [GROUP_W-1:0] group_of(input logic [SLOT_W-1:0] slot);
    if (slot >= SLOT_W'(2 * BANKS)) return GROUP_W'(2);
    if (slot >= SLOT_W'(BANKS)) return GROUP_W'(1);
    return '0;
  endfunction

  function automatic logic [GROUP_W-1:0] next_group(input logic [GROUP_W-1:0] group);
    unique case (group)
      GROUP_W'(0): return GROUP_W'(1);
      GROUP_W'(1): return GROUP_W'(2);
      default:     return '0;
    endcase
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [SLOT_W-1:0] slot);
    if (slot >= SLOT_W'(2 * BANKS)) return BANK_W'(slot - SLOT_W'(2 * BANKS));
    if (slot >= SLOT_W'(BANKS)) return BANK_W'(slot - SLOT_W'(BANKS));
    return BANK_W'(slot);
  endfunction

  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  frame_cfg_t             cfg;
  state_e                 state_r;
  logic       [  ROW_W:0] nr_r;
  logic       [  COL_W:0] nd_r;
  logic       [COL_W-1:0] col_mask_r;
  cfar_type_e             type_d_r;
  cfar_type_e             type_r_r;
  logic       [      4:0] train_d_r;
  logic       [      3:0] guard_d_r;
  logic       [      3:0] train_r_r;
  logic       [      2:0] guard_r_r;
  logic       [      5:0] rank_d_r;
  logic       [      4:0] rank_r_r;
  logic       [     15:0] scale_d_r;
  logic       [     15:0] scale_r_r;
  logic       [DET_W-1:0] limit_r;
  logic       [CTX_W-1:0] ctx_r;
  logic       [      5:0] span_r;
  logic       [      4:0] extent_r;
  logic                   list_finished;
  logic                   done_r;

  assign cfg = i_ctx_cfg[i_start_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else if (i_abort) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE:  if (i_start) state_r <= ST_SWEEP;
        ST_SWEEP: if (done_r) state_r <= ST_LIST;
        ST_LIST:  if (list_finished) state_r <= ST_IDLE;
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  // The Doppler rank is held below the window size, as the descriptor checks
  // already require
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nr_r       <= '0;
      nd_r       <= '0;
      col_mask_r <= '0;
      type_d_r   <= CFAR_CA;
      type_r_r   <= CFAR_CA;
      train_d_r  <= 5'd1;
      guard_d_r  <= '0;
      train_r_r  <= 4'd1;
      guard_r_r  <= '0;
      rank_d_r   <= '0;
      rank_r_r   <= '0;
      scale_d_r  <= '0;
      scale_r_r  <= '0;
      limit_r    <= '0;
      ctx_r      <= '0;
      span_r     <= 6'd1;
      extent_r   <= 5'd1;
    end else if (i_start && state_r == ST_IDLE) begin
      nr_r       <= (ROW_W + 1)'(1) << cfg.log2_nr;
      nd_r       <= (COL_W + 1)'(1) << cfg.log2_nd;
      col_mask_r <= COL_W'(((COL_W + 1)'(1) << cfg.log2_nd) - (COL_W + 1)'(1));
      type_d_r   <= cfg.cfar_type_d;
      type_r_r   <= cfg.cfar_type_r;
      train_d_r  <= cfg.train_d;
      guard_d_r  <= cfg.guard_d;
      train_r_r  <= cfg.train_r;
      guard_r_r  <= cfg.guard_r;
      if (cfg.rank_d < {cfg.train_d, 1'b0}) rank_d_r <= cfg.rank_d;
      else rank_d_r <= {cfg.train_d, 1'b0} - 6'd1;
      rank_r_r  <= cfg.rank_r;
      scale_d_r <= cfg.cfar_scale_d;
      scale_r_r <= cfg.cfar_scale_r;
      limit_r   <= cfg.det_limit;
      ctx_r     <= i_start_ctx;
      span_r    <= 6'(cfg.train_d) + 6'(cfg.guard_d);
      extent_r  <= 5'(cfg.train_r) + 5'(cfg.guard_r);
    end
  end

  assign o_idle = state_r == ST_IDLE;

  // ==========================================================================
  // Line buffer write
  // ==========================================================================

  logic [   ROW_W:0]                  rows_in_r;
  logic [ COL_W-1:0]                  col_in_r;
  logic [SLOT_W-1:0]                  slot_in_r;
  logic [ SLOTS-1:0][POWER_EXP_W-1:0] row_exp_r;
  logic [   ROW_W:0]                  guard_sweep;
  logic                               accept;
  logic                               slot_free;

  // Sweep s tests row s - E, so its oldest row is s - 2E. A slot is free once
  // no sweep in progress or to come needs its old row.
  assign slot_free = (rows_in_r + (ROW_W + 1)'({extent_r, 1'b0})) <=
      (guard_sweep + (ROW_W + 1)'(SLOTS - 1));
  assign o_pw_ready = i_rst_n && (state_r == ST_SWEEP) && (rows_in_r < nr_r) && slot_free;
  assign accept = i_pw_valid && o_pw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      rows_in_r <= '0;
      col_in_r  <= '0;
      slot_in_r <= '0;
    end else if (accept) begin
      if (col_in_r == col_mask_r) begin
        col_in_r  <= '0;
        rows_in_r <= rows_in_r + (ROW_W + 1)'(1);
        slot_in_r <= (slot_in_r == SLOT_W'(SLOTS - 1)) ? '0 : slot_in_r + SLOT_W'(1);
      end else begin
        col_in_r <= col_in_r + COL_W'(1);
      end
    end
  end

  logic [POWER_EXP_W-1:0] input_exp;

  assign input_exp = i_pw.power[POWER_W-1-:POWER_EXP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_exp_r <= '0;
    end else if (accept) begin
      if (col_in_r == '0 || input_exp > row_exp_r[slot_in_r]) row_exp_r[slot_in_r] <= input_exp;
    end
  end

  // ==========================================================================
  // Sweep sequencer
  // ==========================================================================

  // Sweeps are numbered s = 0 to Nr + E - 1 and sweep s tests row s - E. The
  // first E sweeps only build the range ranks of every column and run no
  // Doppler window. A sweep of a real row first enters 2 span - 2 Doppler
  // words, one every second cycle. It then runs Nd + 2 full steps of four
  // cycles. Full step j reads column j - 1 of every slot in three cycles and
  // enters one more Doppler word in the fourth, which completes cell j - 2.
  // Columns -1 and Nd are read only for the local maximum of the end cells.
  // Sweeps start on a step boundary of the free-running phase, so Doppler and
  // range results keep their own cycles of the shared threshold.
  logic [      GROUP_W-1:0] phase_r;
  logic                     sweep_active_r;
  logic                     sweep_full_r;
  logic                     sweep_real_r;
  logic [          ROW_W:0] sweep_row_r;
  logic [       SLOT_W-1:0] sweep_slot_r;
  logic [  POWER_EXP_W-1:0] sweep_exp_r;
  logic [              5:0] lead_left_r;
  logic [          COL_W:0] full_step_r;
  logic [        COL_W-1:0] entry_col_r;
  logic [        COL_W-1:0] gather_col_r;
  logic [          ROW_W:0] next_row_r;
  logic [       SLOT_W-1:0] next_slot_r;
  logic [          ROW_W:0] sweeps;
  logic [          ROW_W:0] rows_needed;
  logic                     rows_ready;
  logic                     entry_step;
  logic                     gather_step;
  logic                     sweep_end;
  logic                     sweep_start;

  assign sweeps = nr_r + (ROW_W + 1)'(extent_r);
  assign gather_step = sweep_active_r && sweep_full_r && phase_r != GROUP_W'(PHASE_LAST);
  assign entry_step = sweep_active_r && sweep_real_r &&
      (sweep_full_r ? phase_r == GROUP_W'(PHASE_LAST) : phase_r[0]);
  assign sweep_end = sweep_active_r && sweep_full_r && phase_r == GROUP_W'(PHASE_LAST) &&
      full_step_r == nd_r + (COL_W + 1)'(1);

  assign rows_needed = (next_row_r + (ROW_W + 1)'(1) < nr_r) ? next_row_r + (ROW_W + 1)'(1) : nr_r;
  assign rows_ready = (state_r == ST_SWEEP) && (next_row_r < sweeps) && (rows_in_r >= rows_needed);
  assign sweep_start = rows_ready && phase_r == GROUP_W'(PHASE_LAST) &&
      (!sweep_active_r || sweep_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) phase_r <= '0;
    else phase_r <= phase_r + GROUP_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sweep_active_r <= 1'b0;
      sweep_full_r   <= 1'b0;
      sweep_real_r   <= 1'b0;
      sweep_row_r    <= '0;
      sweep_slot_r   <= '0;
      sweep_exp_r    <= '0;
      lead_left_r    <= '0;
      full_step_r    <= '0;
      entry_col_r    <= '0;
      gather_col_r   <= '0;
      next_row_r     <= '0;
      next_slot_r    <= '0;
    end else if (i_start) begin
      sweep_active_r <= 1'b0;
      next_row_r     <= '0;
      next_slot_r    <= SLOT_W'(SLOTS) - SLOT_W'(cfg.train_r) - SLOT_W'(cfg.guard_r);
    end else if (sweep_start) begin
      sweep_active_r <= 1'b1;
      sweep_real_r   <= next_row_r >= (ROW_W + 1)'(extent_r);
      sweep_full_r   <= next_row_r < (ROW_W + 1)'(extent_r) || span_r == 6'd1;
      sweep_row_r    <= next_row_r;
      sweep_slot_r   <= next_slot_r;
      sweep_exp_r    <= row_exp_r[next_slot_r];
      lead_left_r    <= {span_r[4:0], 1'b0} - 6'd2;
      full_step_r    <= '0;
      entry_col_r    <= COL_W'(nd_r - (COL_W + 1)'(span_r));
      gather_col_r   <= col_mask_r;
      next_row_r     <= next_row_r + (ROW_W + 1)'(1);
      next_slot_r    <= (next_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : next_slot_r + SLOT_W'(1);
    end else if (sweep_end) begin
      sweep_active_r <= 1'b0;
    end else if (sweep_active_r) begin
      if (!sweep_full_r && entry_step) begin
        lead_left_r <= lead_left_r - 6'd1;
        if (lead_left_r == 6'd1) sweep_full_r <= 1'b1;
      end
      if (entry_step) entry_col_r <= (entry_col_r + COL_W'(1)) & col_mask_r;
      if (sweep_full_r && phase_r == GROUP_W'(PHASE_LAST)) begin
        full_step_r  <= full_step_r + (COL_W + 1)'(1);
        gather_col_r <= (gather_col_r + COL_W'(1)) & col_mask_r;
      end
    end
  end

  // Sweep of the oldest row still read, or the next sweep when none runs
  assign guard_sweep = sweep_active_r ? sweep_row_r : next_row_r;

  // ==========================================================================
  // Column reads
  // ==========================================================================

  // Group g of a column read covers the slots at row offsets 9g - 13 to
  // 9g - 5 from the swept row, one in each bank, so each bank reads the row
  // group that holds its slot and the data returns in row order after a
  // rotation by (slot + 14) mod 9. Both are set for the next sweep.
  logic [SLOT_W-1:0]               first_slot;
  logic [BANK_W-1:0]               first_bank;
  logic [ BANKS-1:0][GROUP_W-1:0] first_group;
  logic [BANK_W-1:0]               rotation_r;
  logic [ BANKS-1:0][GROUP_W-1:0] first_group_r;

  assign first_slot = (next_slot_r >= SLOT_W'(SLOTS - 14)) ?
      next_slot_r - SLOT_W'(SLOTS - 14) : next_slot_r + SLOT_W'(14);
  assign first_bank = bank_of(first_slot);

  // The banks from the first one up read the row group of the first slot,
  // and the banks below it read the next row group
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (BANK_W'(b) >= first_bank) first_group[b] = group_of(first_slot);
      else first_group[b] = next_group(group_of(first_slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_start) begin
      rotation_r    <= first_bank;
      first_group_r <= first_group;
    end
  end

  // ==========================================================================
  // Read tags
  // ==========================================================================

  // Each read carries what its data is for to the cycle the data returns, two
  // cycles after the sequencer issues it
  typedef struct packed {
    logic                   gather;
    logic [GROUP_W-1:0]     group;
    logic [COL_W:0]         step;
    logic [ROW_W:0]         sweep;
    logic                   real_row;
    logic [BANK_W-1:0]      rotation;
    logic                   entry;
    logic                   first;
    logic [BANK_W-1:0]      bank;
    logic [POWER_EXP_W-1:0] exp;
    step_t                  target;
  } read_tag_t;

  read_tag_t             read_tag;
  read_tag_t             read_tag_1_r;
  read_tag_t             read_tag_2_r;
  logic                  gather_feed_r;
  logic      [  COL_W:0] gather_step_feed_r;
  logic      [  ROW_W:0] gather_sweep_feed_r;
  logic                  gather_real_feed_r;
  step_t                 range_line_r        [RANGE_TAIL];
  step_t                 cell_line_r         [JOIN_STAGE];

  always_comb begin
    read_tag.gather = gather_step;
    read_tag.group = phase_r;
    read_tag.step = full_step_r;
    read_tag.sweep = sweep_row_r;
    read_tag.real_row = sweep_real_r;
    read_tag.rotation = rotation_r;
    read_tag.entry = entry_step;
    read_tag.first = !sweep_full_r ? lead_left_r == {span_r[4:0], 1'b0} - 6'd2 :
        full_step_r == '0 && span_r == 6'd1;
    read_tag.bank = bank_of(sweep_slot_r);
    read_tag.exp = sweep_exp_r;
    read_tag.target.valid = sweep_real_r && sweep_full_r && full_step_r >= (COL_W + 1)'(2);
    read_tag.target.last = sweep_end && (sweep_row_r == sweeps - (ROW_W + 1)'(1));
    read_tag.target.row = ROW_W'(sweep_row_r - (ROW_W + 1)'(extent_r));
    read_tag.target.col = COL_W'(full_step_r - (COL_W + 1)'(2));
  end

  always_ff @(posedge i_clk) begin
    read_tag_1_r <= read_tag;
    read_tag_2_r <= read_tag_1_r;
    if (!i_rst_n || i_abort) begin
      read_tag_1_r.gather <= 1'b0;
      read_tag_1_r.entry  <= 1'b0;
      read_tag_2_r.gather <= 1'b0;
      read_tag_2_r.entry  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gather_feed_r <= 1'b0;
    end else begin
      gather_feed_r <= read_tag_2_r.gather && read_tag_2_r.group == GROUP_W'(GROUPS - 1);
    end
  end

  // The range test takes each group one cycle after it returns, with the
  // lanes registered in the column
  logic               range_load_r;
  logic [GROUP_W-1:0] range_group_r;
  logic [  ROW_W:0]   range_sweep_r;
  logic [  COL_W:0]   range_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) range_load_r <= 1'b0;
    else range_load_r <= read_tag_2_r.gather;
  end

  always_ff @(posedge i_clk) begin
    range_group_r <= read_tag_2_r.group;
    range_sweep_r <= read_tag_2_r.sweep;
    range_step_r  <= read_tag_2_r.step;
  end

  always_ff @(posedge i_clk) begin
    gather_step_feed_r  <= read_tag_2_r.step;
    gather_sweep_feed_r <= read_tag_2_r.sweep;
    gather_real_feed_r  <= read_tag_2_r.real_row;
  end

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  // Slot s sits in bank s mod 9 at row group s / 9. Every bank reads its slot
  // of the column group of a full step, and the bank of the swept row reads
  // its Doppler word. Both ports are registered per bank, because one address
  // net would otherwise drive every macro of the buffer.
  logic [  GROUP_W-1:0]                write_group;
  logic [   BANK_W-1:0]                write_bank;
  logic [LB_ADDR_W-1:0]                entry_addr;
  logic [    BANKS-1:0]                write_en_r;
  logic [    BANKS-1:0][LB_ADDR_W-1:0] write_addr_r;
  logic [    BANKS-1:0][  POWER_W-1:0] write_data_r;
  logic [    BANKS-1:0]                read_en_r;
  logic [    BANKS-1:0][LB_ADDR_W-1:0] read_addr_r;
  logic [    BANKS-1:0][  POWER_W-1:0] bank_data;

  assign write_group = group_of(slot_in_r);
  assign write_bank  = bank_of(slot_in_r);
  assign entry_addr  = {group_of(sweep_slot_r), entry_col_r};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic               write_here;
    logic               entry_here;
    logic [GROUP_W-1:0] gather_group;

    assign write_here = accept && write_bank == BANK_W'(b);
    assign entry_here = entry_step && read_tag.bank == BANK_W'(b);
    always_comb begin
      unique case (phase_r)
        GROUP_W'(1): gather_group = next_group(first_group_r[b]);
        GROUP_W'(2): gather_group = next_group(next_group(first_group_r[b]));
        default:     gather_group = first_group_r[b];
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_en_r[b] <= 1'b0;
        read_en_r[b]  <= 1'b0;
      end else begin
        write_en_r[b] <= write_here;
        read_en_r[b]  <= gather_step || entry_here;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_here) begin
        write_addr_r[b] <= {write_group, col_in_r};
        write_data_r[b] <= i_pw.power;
      end
      read_addr_r[b] <= entry_here ? entry_addr : {gather_group, gather_col_r};
    end

    kr_ram_1r1w #(
        .DEPTH(GROUPS * ND_MAX),
        .WIDTH(POWER_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (write_en_r[b]),
        .i_wr_addr(write_addr_r[b]),
        .i_wr_data(write_data_r[b]),
        .i_rd_en  (read_en_r[b]),
        .i_rd_addr(read_addr_r[b]),
        .o_rd_data(bank_data[b])
    );
  end

  // ==========================================================================
  // Doppler test inputs
  // ==========================================================================

  logic [      SUM_W-1:0] dop_sum_lag;
  logic [      SUM_W-1:0] dop_sum_lead;
  logic [    ALIGN_W-1:0] dop_ordered;
  logic [    ALIGN_W-1:0] dop_cut;
  logic [POWER_EXP_W-1:0] dop_exp;

  kr_cfar_doppler #(
      .TRAIN_MAX(TRAIN_D_MAX),
      .GUARD_MAX(GUARD_D_MAX),
      .ALIGN_W  (ALIGN_W),
      .SUM_W    (SUM_W)
  ) u_doppler (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_train   (train_d_r),
      .i_guard   (guard_d_r),
      .i_rank    (rank_d_r),
      .i_valid   (read_tag_2_r.entry),
      .i_first   (read_tag_2_r.first),
      .i_cut_step(read_tag_2_r.target.valid),
      .i_word    (bank_data[read_tag_2_r.bank]),
      .i_exp     (read_tag_2_r.exp),
      .o_sum_lag (dop_sum_lag),
      .o_sum_lead(dop_sum_lead),
      .o_ordered (dop_ordered),
      .o_cut     (dop_cut),
      .o_exp     (dop_exp)
  );

  // ==========================================================================
  // Range column
  // ==========================================================================

  // Power words compare as unsigned integers. Exponent and mantissa are
  // compared apart to keep each comparator within one add width.
  function automatic logic word_above(input logic [POWER_W-1:0] word,
                                      input logic [POWER_W-1:0] other, input logic or_equal);
    logic [ POWER_EXP_W-1:0] word_exp;
    logic [ POWER_EXP_W-1:0] other_exp;
    logic [POWER_MANT_W-1:0] word_mant;
    logic [POWER_MANT_W-1:0] other_mant;
    {word_exp, word_mant}   = word;
    {other_exp, other_mant} = other;
    if (word_exp != other_exp) return word_exp > other_exp;
    return (word_mant > other_mant) || (or_equal && word_mant == other_mant);
  endfunction

  step_t                           range_feed;
  logic  [  BANKS-1:0][POWER_W-1:0] lanes;
  logic  [  SLOTS-1:0]              range_present;
  logic  [POWER_W-1:0]              cut_feed;
  logic                             local_max;

  kr_cfar_column #(
      .BANKS (BANKS),
      .GROUPS(GROUPS)
  ) u_column (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (read_tag_2_r.gather),
      .i_load_group  (read_tag_2_r.group),
      .i_bank_data   (bank_data),
      .i_rotate      (read_tag_2_r.rotation),
      .o_lanes       (lanes),
      .i_feed        (gather_feed_r),
      .i_up_present  (range_present[UP_POSITION]),
      .i_down_present(range_present[DOWN_POSITION]),
      .o_cut         (cut_feed),
      .o_local_max   (local_max)
  );

  // Full step j feeds column j - 1 to the range test and completes the
  // neighbourhood of column j - 2
  assign range_feed.valid = gather_feed_r && gather_real_feed_r && gather_step_feed_r != '0 &&
      gather_step_feed_r <= (COL_W + 1)'(nd_r);
  assign range_feed.last = 1'b0;
  assign range_feed.row = ROW_W'(gather_sweep_feed_r - (ROW_W + 1)'(extent_r));
  assign range_feed.col = COL_W'(gather_step_feed_r - (COL_W + 1)'(1));

  // ==========================================================================
  // Range test inputs
  // ==========================================================================

  logic [      SUM_W-1:0] range_sum_lag;
  logic [      SUM_W-1:0] range_sum_lead;
  logic [    COUNT_W-1:0] range_count_lag;
  logic [    COUNT_W-1:0] range_count_lead;
  logic [    ALIGN_W-1:0] range_ordered;
  logic [    ALIGN_W-1:0] range_cut;
  logic [POWER_EXP_W-1:0] range_exp;

  kr_cfar_range #(
      .ND_MAX   (ND_MAX),
      .TRAIN_MAX(TRAIN_R_MAX),
      .GUARD_MAX(GUARD_R_MAX),
      .LANES    (BANKS),
      .ROW_W    (ROW_W),
      .ALIGN_W  (ALIGN_W),
      .SUM_W    (SUM_W),
      .COUNT_W  (COUNT_W)
  ) u_range (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_train     (train_r_r),
      .i_guard     (guard_r_r),
      .i_rank      (rank_r_r),
      .i_extent    (extent_r),
      .i_nr        (nr_r),
      .i_load      (range_load_r),
      .i_load_group(range_group_r),
      .i_lanes     (lanes),
      .i_sweep     (range_sweep_r),
      .i_col       (COL_W'(range_step_r - (COL_W + 1)'(1))),
      .i_update    (range_step_r != '0 && range_step_r <= (COL_W + 1)'(nd_r)),
      .o_present   (range_present),
      .o_sum_lag   (range_sum_lag),
      .o_count_lag (range_count_lag),
      .o_sum_lead  (range_sum_lead),
      .o_count_lead(range_count_lead),
      .o_ordered   (range_ordered),
      .o_cut       (range_cut),
      .o_exp       (range_exp)
  );

  // ==========================================================================
  // Threshold
  // ==========================================================================

  // Both tests share one threshold pipeline. Every sweep starts on a step
  // boundary, so Doppler inputs always arrive in phase 2 of a step and range
  // inputs in phase 1.
  logic                         dop_to_thresh;
  logic                         range_to_thresh;
  cfar_type_e                   thresh_type;
  logic       [           15:0] thresh_scale;
  logic       [      SUM_W-1:0] thresh_sum_lag;
  logic       [    COUNT_W-1:0] thresh_count_lag;
  logic       [      SUM_W-1:0] thresh_sum_lead;
  logic       [    COUNT_W-1:0] thresh_count_lead;
  logic       [    ALIGN_W-1:0] thresh_ordered;
  logic       [    ALIGN_W-1:0] thresh_cut;
  logic       [POWER_EXP_W-1:0] thresh_exp;
  logic                         thresh_pass;
  logic       [    POWER_W-1:0] thresh_noise;

  assign dop_to_thresh   = cell_line_r[DOPPLER_LATENCY-1].valid;
  assign range_to_thresh = range_line_r[RANGE_LATENCY-1].valid;

  always_comb begin
    if (dop_to_thresh) begin
      thresh_type       = type_d_r;
      thresh_scale      = scale_d_r;
      thresh_sum_lag    = dop_sum_lag;
      thresh_count_lag  = COUNT_W'(train_d_r);
      thresh_sum_lead   = dop_sum_lead;
      thresh_count_lead = COUNT_W'(train_d_r);
      thresh_ordered    = dop_ordered;
      thresh_cut        = dop_cut;
      thresh_exp        = dop_exp;
    end else begin
      thresh_type       = type_r_r;
      thresh_scale      = scale_r_r;
      thresh_sum_lag    = range_sum_lag;
      thresh_count_lag  = range_count_lag;
      thresh_sum_lead   = range_sum_lead;
      thresh_count_lead = range_count_lead;
      thresh_ordered    = range_ordered;
      thresh_cut        = range_cut;
      thresh_exp        = range_exp;
    end
  end

  kr_cfar_thresh #(
      .ALIGN_W(ALIGN_W),
      .SUM_W  (SUM_W),
      .COUNT_W(COUNT_W)
  ) u_thresh (
      .i_clk       (i_clk),
      .i_type      (thresh_type),
      .i_scale     (thresh_scale),
      .i_sum_lag   (thresh_sum_lag),
      .i_count_lag (thresh_count_lag),
      .i_sum_lead  (thresh_sum_lead),
      .i_count_lead(thresh_count_lead),
      .i_ordered   (thresh_ordered),
      .i_cut       (thresh_cut),
      .i_exp       (thresh_exp),
      .o_pass      (thresh_pass),
      .o_noise     (thresh_noise)
  );

  // ==========================================================================
  // Range results
  // ==========================================================================

  typedef struct packed {
    step_t              step;
    logic               pass;
    logic               local_max;
    logic [POWER_W-1:0] power;
    logic [POWER_W-1:0] noise;
  } range_result_t;

  logic          [    RANGE_TAIL-1:0][POWER_W-1:0] power_line_r;
  logic          [LOCAL_MAX_WAIT-1:0]              local_max_line_r;
  range_result_t                                   range_result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int i = 0; i < RANGE_TAIL; i++) range_line_r[i] <= '0;
    end else begin
      range_line_r[0] <= range_feed;
      for (int i = 1; i < RANGE_TAIL; i++) range_line_r[i] <= range_line_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    power_line_r     <= {power_line_r[RANGE_TAIL-2:0], cut_feed};
    local_max_line_r <= {local_max_line_r[LOCAL_MAX_WAIT-2:0], local_max};
  end

  assign range_result = '{
          step: range_line_r[RANGE_TAIL-1],
          pass: thresh_pass,
          local_max: local_max_line_r[LOCAL_MAX_WAIT-1],
          power: power_line_r[RANGE_TAIL-1],
          noise: thresh_noise
      };

  range_result_t result_delay_r[RANGE_WAIT];
  range_result_t range_joined;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int i = 0; i < RANGE_WAIT; i++) result_delay_r[i] <= '0;
    end else begin
      result_delay_r[0] <= range_result;
      for (int i = 1; i < RANGE_WAIT; i++) result_delay_r[i] <= result_delay_r[i-1];
    end
  end

  assign range_joined = result_delay_r[RANGE_WAIT-1];

  // ==========================================================================
  // Join
  // ==========================================================================

  step_t cell_join;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int i = 0; i < JOIN_STAGE; i++) cell_line_r[i] <= '0;
    end else begin
      cell_line_r[0] <= read_tag_2_r.entry ? read_tag_2_r.target : '0;
      for (int i = 1; i < JOIN_STAGE; i++) cell_line_r[i] <= cell_line_r[i-1];
    end
  end

  assign cell_join = cell_line_r[JOIN_STAGE-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) done_r <= 1'b0;
    else if (cell_join.valid && cell_join.last) done_r <= 1'b1;
  end

  logic               push_r;
  logic [POWER_W-1:0] push_power_r;
  logic [POWER_W-1:0] push_noise_r;
  logic [  ROW_W-1:0] push_row_r;
  logic [  COL_W-1:0] push_col_r;
  logic               detected;

  assign detected = cell_join.valid && thresh_pass && range_joined.pass && range_joined.local_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) push_r <= 1'b0;
    else push_r <= detected;
  end

  always_ff @(posedge i_clk) begin
    push_power_r <= range_joined.power;
    push_noise_r <= word_above(
        thresh_noise, range_joined.noise, 1'b0
    ) ? thresh_noise : range_joined.noise;
    push_row_r <= cell_join.row;
    push_col_r <= cell_join.col;
  end

  // ==========================================================================
  // Detection list
  // ==========================================================================

  // Both handshakes are closed while reset is asserted, including its first cycle
  logic list_valid;

  assign o_det_valid = i_rst_n && list_valid;

  kr_cfar_list u_list (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_start || i_abort),
      .i_ctx      (ctx_r),
      .i_limit    (limit_r),
      .i_push     (push_r),
      .i_power    (push_power_r),
      .i_noise    (push_noise_r),
      .i_rbin     (11'(push_row_r)),
      .i_dbin     (9'(push_col_r)),
      .i_done     (done_r && state_r == ST_SWEEP),
      .o_det_valid(list_valid),
      .i_det_ready(i_det_ready),
      .o_det      (o_det),
      .o_total    (o_det_total),
      .o_overflow (o_det_overflow),
      .o_finished (list_finished)
  );

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  logic pw_stall;

  assign pw_stall = i_pw_valid && !o_pw_ready && state_r == ST_SWEEP;

  a_pw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pw_stall |=> i_pw_valid);
  a_pw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pw_stall |=> $stable(i_pw));
  a_pw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> 12'(i_pw.rbin) == 12'(rows_in_r) && 9'(i_pw.dbin) == 9'(col_in_r)
                              && i_pw.eor == (col_in_r == col_mask_r)
                              && i_pw.eof == (col_in_r == col_mask_r
                                              && rows_in_r == nr_r - (ROW_W + 1)'(1)));
  a_sweep_rows_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r |-> rows_in_r == nr_r || rows_in_r > sweep_row_r);
  a_sweep_slot_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r && accept
                   |-> rows_in_r > sweep_row_r
                       && rows_in_r + (ROW_W + 1)'({extent_r, 1'b0})
                          < sweep_row_r + (ROW_W + 1)'(SLOTS));
  a_sweep_on_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_start |-> phase_r == GROUP_W'(PHASE_LAST));
  a_config_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != ST_IDLE |-> (COL_W + 1)'({span_r, 1'b0}) < nd_r);
  a_entry_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   entry_step && sweep_full_r
                   |-> entry_col_r == ((gather_col_r + COL_W'(span_r) - COL_W'(1)) & col_mask_r));
  a_lead_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r && !sweep_full_r |-> lead_left_r != '0);
  a_join_same_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cell_join.valid |-> range_joined.step.valid
                                       && range_joined.step.row == cell_join.row
                                       && range_joined.step.col == cell_join.col);
  a_one_test_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dop_to_thresh && range_to_thresh));
  a_no_det_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_det_valid);
`endif

endmodule
