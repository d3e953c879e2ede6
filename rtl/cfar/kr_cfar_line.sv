// ============================================================================
// kr_cfar_line.sv : line buffer, sweep sequencer and column reads
// ============================================================================

module kr_cfar_line
  import kr_pkg::*;
#(
    parameter  int ND_MAX     = kr_pkg::ND_MAX,
    parameter  int BANKS      = 9,
    parameter  int GROUPS     = 3,
    parameter  int EXTENT_MAX = 12,
    localparam int BANK_W     = $clog2(BANKS),
    localparam int GROUP_W    = $clog2(GROUPS + 1),
    localparam int COL_W      = $clog2(ND_MAX),
    localparam int ROW_W      = $clog2(NR_MAX)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,
    input  logic                                          i_abort,
    input  logic                                          i_sweeping,
    // Range window of the frame being started
    input  logic        [CFAR_TRAIN_R_W-1:0]              i_start_train,
    input  logic        [CFAR_GUARD_R_W-1:0]              i_start_guard,
    // Frame configuration, held from the start
    input  logic        [           ROW_W:0]              i_nr,
    input  logic        [           COL_W:0]              i_nd,
    input  logic        [         COL_W-1:0]              i_col_mask,
    input  logic        [   CFAR_SPAN_W-1:0]              i_span,
    input  logic        [ CFAR_EXTENT_W-1:0]              i_extent,
    // Power rows from kr_dfft
    input  logic                                          i_pw_valid,
    output logic                                          o_pw_ready,
    input  power_word_t                                   i_pw,
    // Bank read data and the tag of its read
    output logic        [         BANKS-1:0][POWER_W-1:0] o_bank_data,
    output logic                                          o_tag_gather,
    output logic        [       GROUP_W-1:0]              o_tag_group,
    output logic        [           COL_W:0]              o_tag_step,
    output logic        [           ROW_W:0]              o_tag_sweep,
    output logic                                          o_tag_real_row,
    output logic        [        BANK_W-1:0]              o_tag_rotation,
    output logic                                          o_tag_entry,
    output logic                                          o_tag_first,
    output logic        [        BANK_W-1:0]              o_tag_bank,
    output logic        [   POWER_EXP_W-1:0]              o_tag_exp,
    // Cell completed by the Doppler word of the read
    output logic                                          o_target_valid,
    output logic                                          o_target_last,
    output logic        [         ROW_W-1:0]              o_target_row,
    output logic        [         COL_W-1:0]              o_target_col
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // One slot beyond the deepest range window and the row being written. The
  // count is a multiple of BANKS, so any column of all slots is read in
  // GROUPS cycles with one read per bank.
  localparam int SLOTS = BANKS * GROUPS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LB_ADDR_W = GROUP_W + COL_W;
  // A full step reads the column in GROUPS cycles and the Doppler word in one
  localparam int PHASE_LAST = GROUPS;

  if (SLOTS < 2 * EXTENT_MAX + 2) begin : g_slots_check
    $error("line buffer needs %0d slots", 2 * EXTENT_MAX + 2);
  end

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
  // Line buffer write
  // ==========================================================================

  logic [   ROW_W:0]                  rows_in_r;
  logic [ COL_W-1:0]                  col_in_r;
  logic [SLOT_W-1:0]                  slot_in_r;
  logic [ SLOTS-1:0][POWER_EXP_W-1:0] row_exp_r;
  logic [   ROW_W:0]                  guard_sweep;
  logic                               accept;
  logic                               slot_free;
  logic                               write_open;

  // Sweep s tests row s - E, so its oldest row is s - 2E. A slot is free once
  // no sweep in progress or to come needs its old row.
  assign slot_free = (rows_in_r + (ROW_W + 1)'({i_extent, 1'b0})) <=
      (guard_sweep + (ROW_W + 1)'(SLOTS - 1));
  assign o_pw_ready = i_sweeping && (rows_in_r < i_nr) && slot_free && write_open;
  assign accept = i_pw_valid && o_pw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      rows_in_r <= '0;
      col_in_r  <= '0;
      slot_in_r <= '0;
    end else if (accept) begin
      if (col_in_r == i_col_mask) begin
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
  logic [    GROUP_W-1:0] phase_r;
  logic                   sweep_active_r;
  logic                   sweep_full_r;
  logic                   sweep_real_r;
  logic [        ROW_W:0] sweep_row_r;
  logic [     SLOT_W-1:0] sweep_slot_r;
  logic [POWER_EXP_W-1:0] sweep_exp_r;
  logic [CFAR_SPAN_W-1:0] lead_left_r;
  logic [        COL_W:0] full_step_r;
  logic [      COL_W-1:0] entry_col_r;
  logic [      COL_W-1:0] gather_col_r;
  logic [        ROW_W:0] next_row_r;
  logic [     SLOT_W-1:0] next_slot_r;
  logic [        ROW_W:0] sweeps;
  logic [        ROW_W:0] rows_needed;
  logic                   rows_ready;
  logic                   entry_step;
  logic                   gather_step;
  logic                   sweep_end;
  logic                   sweep_start;

  assign sweeps = i_nr + (ROW_W + 1)'(i_extent);
  assign gather_step = sweep_active_r && sweep_full_r && phase_r != GROUP_W'(PHASE_LAST);
  assign entry_step = sweep_active_r && sweep_real_r &&
      (sweep_full_r ? phase_r == GROUP_W'(PHASE_LAST) : phase_r[0]);
  assign sweep_end = sweep_active_r && sweep_full_r && phase_r == GROUP_W'(PHASE_LAST) &&
      full_step_r == i_nd + (COL_W + 1)'(1);

  assign rows_needed = (next_row_r + (ROW_W + 1)'(1) < i_nr) ? next_row_r + (ROW_W + 1)'(1) : i_nr;
  assign rows_ready = i_sweeping && (next_row_r < sweeps) && (rows_in_r >= rows_needed);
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
      next_slot_r    <= SLOT_W'(SLOTS) - SLOT_W'(i_start_train) - SLOT_W'(i_start_guard);
    end else if (sweep_start) begin
      sweep_active_r <= 1'b1;
      sweep_real_r   <= next_row_r >= (ROW_W + 1)'(i_extent);
      sweep_full_r   <= next_row_r < (ROW_W + 1)'(i_extent) || i_span == CFAR_SPAN_W'(1);
      sweep_row_r    <= next_row_r;
      sweep_slot_r   <= next_slot_r;
      sweep_exp_r    <= row_exp_r[next_slot_r];
      lead_left_r    <= {i_span[CFAR_SPAN_W-2:0], 1'b0} - CFAR_SPAN_W'(2);
      full_step_r    <= '0;
      entry_col_r    <= COL_W'(i_nd - (COL_W + 1)'(i_span));
      gather_col_r   <= i_col_mask;
      next_row_r     <= next_row_r + (ROW_W + 1)'(1);
      next_slot_r    <= (next_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : next_slot_r + SLOT_W'(1);
    end else if (sweep_end) begin
      sweep_active_r <= 1'b0;
    end else if (sweep_active_r) begin
      if (!sweep_full_r && entry_step) begin
        lead_left_r <= lead_left_r - CFAR_SPAN_W'(1);
        if (lead_left_r == CFAR_SPAN_W'(1)) sweep_full_r <= 1'b1;
      end
      if (entry_step) entry_col_r <= (entry_col_r + COL_W'(1)) & i_col_mask;
      if (sweep_full_r && phase_r == GROUP_W'(PHASE_LAST)) begin
        full_step_r  <= full_step_r + (COL_W + 1)'(1);
        gather_col_r <= (gather_col_r + COL_W'(1)) & i_col_mask;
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
  logic [SLOT_W-1:0]              first_slot;
  logic [BANK_W-1:0]              first_bank;
  logic [ BANKS-1:0][GROUP_W-1:0] first_group;
  logic [BANK_W-1:0]              rotation_r;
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

  read_tag_t read_tag;
  read_tag_t read_tag_1_r;
  read_tag_t read_tag_2_r;

  always_comb begin
    read_tag.gather = gather_step;
    read_tag.group = phase_r;
    read_tag.step = full_step_r;
    read_tag.sweep = sweep_row_r;
    read_tag.real_row = sweep_real_r;
    read_tag.rotation = rotation_r;
    read_tag.entry = entry_step;
    read_tag.first = !sweep_full_r ? lead_left_r == {i_span[CFAR_SPAN_W-2:0], 1'b0} - CFAR_SPAN_W'(2) :
        full_step_r == '0 && i_span == CFAR_SPAN_W'(1);
    read_tag.bank = bank_of(sweep_slot_r);
    read_tag.exp = sweep_exp_r;
    read_tag.target.valid = sweep_real_r && sweep_full_r && full_step_r >= (COL_W + 1)'(2);
    read_tag.target.last = sweep_end && (sweep_row_r == sweeps - (ROW_W + 1)'(1));
    read_tag.target.row = ROW_W'(sweep_row_r - (ROW_W + 1)'(i_extent));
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

  assign o_tag_gather   = read_tag_2_r.gather;
  assign o_tag_group    = read_tag_2_r.group;
  assign o_tag_step     = read_tag_2_r.step;
  assign o_tag_sweep    = read_tag_2_r.sweep;
  assign o_tag_real_row = read_tag_2_r.real_row;
  assign o_tag_rotation = read_tag_2_r.rotation;
  assign o_tag_entry    = read_tag_2_r.entry;
  assign o_tag_first    = read_tag_2_r.first;
  assign o_tag_bank     = read_tag_2_r.bank;
  assign o_tag_exp      = read_tag_2_r.exp;
  assign o_target_valid = read_tag_2_r.target.valid;
  assign o_target_last  = read_tag_2_r.target.last;
  assign o_target_row   = read_tag_2_r.target.row;
  assign o_target_col   = read_tag_2_r.target.col;

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  // Slot s sits in bank s mod 9 at row group s / 9. Every bank reads its slot
  // of the column group of a full step, and the bank of the swept row reads
  // its Doppler word. Each bank is a one-port RAM with its port registered
  // next to it, because one address net would otherwise drive every macro of
  // the buffer.
  //
  // The row being written is newer than every row of the sweep, and its slot
  // held a row older than every row of the sweep, so the column read of that
  // slot is never used. A write takes the port in any cycle without a read
  // and in the column read of its own slot, which gives the writing bank at
  // least one cycle in each full step. Input waits for such a cycle.
  logic [  GROUP_W-1:0]                write_group;
  logic [   BANK_W-1:0]                write_bank;
  logic [LB_ADDR_W-1:0]                entry_addr;
  logic [    BANKS-1:0]                write_free;
  logic [    BANKS-1:0]                port_en_r;
  logic [    BANKS-1:0]                port_write_r;
  logic [    BANKS-1:0][LB_ADDR_W-1:0] port_addr_r;
  logic [    BANKS-1:0][  POWER_W-1:0] port_data_r;

  assign write_group = group_of(slot_in_r);
  assign write_bank  = bank_of(slot_in_r);
  assign entry_addr  = {group_of(sweep_slot_r), entry_col_r};
  assign write_open  = write_free[write_bank];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic               write_here;
    logic               entry_here;
    logic [GROUP_W-1:0] gather_group;

    assign write_here = accept && write_bank == BANK_W'(b);
    assign entry_here = entry_step && read_tag.bank == BANK_W'(b);
    assign write_free[b] = !entry_here && (!gather_step || gather_group == write_group);

    always_comb begin
      unique case (phase_r)
        GROUP_W'(1): gather_group = next_group(first_group_r[b]);
        GROUP_W'(2): gather_group = next_group(next_group(first_group_r[b]));
        default:     gather_group = first_group_r[b];
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_en_r[b]    <= 1'b0;
        port_write_r[b] <= 1'b0;
      end else begin
        port_en_r[b]    <= write_here || gather_step || entry_here;
        port_write_r[b] <= write_here;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_here) begin
        port_addr_r[b] <= {write_group, col_in_r};
        port_data_r[b] <= i_pw.power;
      end else begin
        port_addr_r[b] <= entry_here ? entry_addr : {gather_group, gather_col_r};
      end
    end

    kr_ram_1rw #(
        .DEPTH(GROUPS * ND_MAX),
        .WIDTH(POWER_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_en     (port_en_r[b]),
        .i_wr     (port_write_r[b]),
        .i_addr   (port_addr_r[b]),
        .i_wr_data(port_data_r[b]),
        .o_rd_data(o_bank_data[b])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  logic pw_stall;

  assign pw_stall = i_pw_valid && !o_pw_ready && i_sweeping;

  a_pw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pw_stall |=> i_pw_valid);
  a_pw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pw_stall |=> $stable(i_pw));
  a_pw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (RBIN_W + 1)'(i_pw.rbin) == (RBIN_W + 1)'(rows_in_r)
                              && DBIN_W'(i_pw.dbin) == DBIN_W'(col_in_r)
                              && i_pw.eor == (col_in_r == i_col_mask)
                              && i_pw.eof == (col_in_r == i_col_mask
                                              && rows_in_r == i_nr - (ROW_W + 1)'(1)));
  a_sweep_rows_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r |-> rows_in_r == i_nr || rows_in_r > sweep_row_r);
  a_sweep_slot_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r && accept
                   |-> rows_in_r > sweep_row_r
                       && rows_in_r + (ROW_W + 1)'({i_extent, 1'b0})
                          < sweep_row_r + (ROW_W + 1)'(SLOTS));
  a_sweep_on_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_start |-> phase_r == GROUP_W'(PHASE_LAST));
  a_entry_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   entry_step && sweep_full_r
                   |-> entry_col_r == ((gather_col_r + COL_W'(i_span) - COL_W'(1)) & i_col_mask));
  a_lead_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_active_r && !sweep_full_r |-> lead_left_r != '0);
`endif

endmodule
