// ============================================================================
// kr_cfar.sv : two-dimensional CFAR and detection list
// ============================================================================

module kr_cfar
  import kr_pkg::*;
#(
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  frame_cfg_t  [  NCTX-1:0] i_ctx_cfg,
    input  logic                     i_start,
    input  logic        [ CTX_W-1:0] i_start_ctx,
    input  logic                     i_abort,
    output logic                     o_idle,
    // Power rows from kr_dfft
    input  logic                     i_pw_valid,
    output logic                     o_pw_ready,
    input  power_word_t              i_pw,
    // Detections in range order, closed by an eof entry
    output logic                     o_det_valid,
    input  logic                     i_det_ready,
    output det_t                     o_det,
    // Per-frame counts, valid with the eof entry
    output logic        [STAT_W-1:0] o_det_total,
    output logic                     o_det_overflow
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int TRAIN_D_MAX = 16;
  localparam int GUARD_D_MAX = 8;
  localparam int TRAIN_R_MAX = 8;
  localparam int GUARD_R_MAX = 4;
  localparam int EXTENT_MAX = TRAIN_R_MAX + GUARD_R_MAX;
  localparam int BANKS = 9;
  localparam int GROUPS = 3;
  localparam int SLOTS = BANKS * GROUPS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int GROUP_W = $clog2(GROUPS + 1);
  localparam int COL_W = $clog2(ND_MAX);
  localparam int ROW_W = $clog2(NR_MAX);
  localparam int ALIGN_W = 23;
  localparam int SUM_W = 27;
  localparam int COUNT_W = 6;
  // A full step reads the column in GROUPS cycles and the Doppler word in one
  localparam int PHASE_LAST = GROUPS;
  // Stages from a Doppler word entering the window, and from the range column
  // feed, to the test inputs, and through the threshold
  localparam int DOPPLER_LATENCY = 5;
  localparam int RANGE_LATENCY = 8;
  localparam int THRESH_LATENCY = 12;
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


  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  frame_cfg_t                      cfg;
  state_e                          state_r;
  logic       [           ROW_W:0] nr_r;
  logic       [           COL_W:0] nd_r;
  logic       [         COL_W-1:0] col_mask_r;
  cfar_type_e                      type_d_r;
  cfar_type_e                      type_r_r;
  logic       [CFAR_TRAIN_D_W-1:0] train_d_r;
  logic       [CFAR_GUARD_D_W-1:0] guard_d_r;
  logic       [CFAR_TRAIN_R_W-1:0] train_r_r;
  logic       [CFAR_GUARD_R_W-1:0] guard_r_r;
  logic       [ CFAR_RANK_D_W-1:0] rank_d_r;
  logic       [ CFAR_RANK_R_W-1:0] rank_r_r;
  logic       [  CFAR_SCALE_W-1:0] scale_d_r;
  logic       [  CFAR_SCALE_W-1:0] scale_r_r;
  logic       [         DET_W-1:0] limit_r;
  logic       [         CTX_W-1:0] ctx_r;
  logic       [   CFAR_SPAN_W-1:0] span_r;
  logic       [ CFAR_EXTENT_W-1:0] extent_r;
  logic                            list_finished;
  logic                            done_r;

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
      train_d_r  <= CFAR_TRAIN_D_W'(1);
      guard_d_r  <= '0;
      train_r_r  <= CFAR_TRAIN_R_W'(1);
      guard_r_r  <= '0;
      rank_d_r   <= '0;
      rank_r_r   <= '0;
      scale_d_r  <= '0;
      scale_r_r  <= '0;
      limit_r    <= '0;
      ctx_r      <= '0;
      span_r     <= CFAR_SPAN_W'(1);
      extent_r   <= CFAR_EXTENT_W'(1);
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
      else rank_d_r <= {cfg.train_d, 1'b0} - CFAR_RANK_D_W'(1);
      rank_r_r  <= cfg.rank_r;
      scale_d_r <= cfg.cfar_scale_d;
      scale_r_r <= cfg.cfar_scale_r;
      limit_r   <= cfg.det_limit;
      ctx_r     <= i_start_ctx;
      span_r    <= CFAR_SPAN_W'(cfg.train_d) + CFAR_SPAN_W'(cfg.guard_d);
      extent_r  <= CFAR_EXTENT_W'(cfg.train_r) + CFAR_EXTENT_W'(cfg.guard_r);
    end
  end

  assign o_idle = state_r == ST_IDLE;

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  logic  [      BANKS-1:0][POWER_W-1:0] bank_data;
  logic                                 tag_gather;
  logic  [    GROUP_W-1:0]              tag_group;
  logic  [        COL_W:0]              tag_step;
  logic  [        ROW_W:0]              tag_sweep;
  logic                                 tag_real_row;
  logic  [     BANK_W-1:0]              tag_rotation;
  logic                                 tag_entry;
  logic                                 tag_first;
  logic  [     BANK_W-1:0]              tag_bank;
  logic  [POWER_EXP_W-1:0]              tag_exp;
  step_t                                tag_target;

  kr_cfar_line #(
      .ND_MAX    (ND_MAX),
      .BANKS     (BANKS),
      .GROUPS    (GROUPS),
      .EXTENT_MAX(EXTENT_MAX)
  ) u_line (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_abort       (i_abort),
      .i_sweeping    (state_r == ST_SWEEP),
      .i_start_train (cfg.train_r),
      .i_start_guard (cfg.guard_r),
      .i_nr          (nr_r),
      .i_nd          (nd_r),
      .i_col_mask    (col_mask_r),
      .i_span        (span_r),
      .i_extent      (extent_r),
      .i_pw_valid    (i_pw_valid),
      .o_pw_ready    (o_pw_ready),
      .i_pw          (i_pw),
      .o_bank_data   (bank_data),
      .o_tag_gather  (tag_gather),
      .o_tag_group   (tag_group),
      .o_tag_step    (tag_step),
      .o_tag_sweep   (tag_sweep),
      .o_tag_real_row(tag_real_row),
      .o_tag_rotation(tag_rotation),
      .o_tag_entry   (tag_entry),
      .o_tag_first   (tag_first),
      .o_tag_bank    (tag_bank),
      .o_tag_exp     (tag_exp),
      .o_target_valid(tag_target.valid),
      .o_target_last (tag_target.last),
      .o_target_row  (tag_target.row),
      .o_target_col  (tag_target.col)
  );

  // ==========================================================================
  // Read tags
  // ==========================================================================

  logic            gather_feed_r;
  logic  [COL_W:0] gather_step_feed_r;
  logic  [ROW_W:0] gather_sweep_feed_r;
  logic            gather_real_feed_r;
  step_t           range_line_r        [RANGE_TAIL];
  step_t           cell_line_r         [JOIN_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gather_feed_r <= 1'b0;
    end else begin
      gather_feed_r <= tag_gather && tag_group == GROUP_W'(GROUPS - 1);
    end
  end

  // The range test takes each group one cycle after it returns, with the
  // lanes registered in the column
  logic               range_load_r;
  logic [GROUP_W-1:0] range_group_r;
  logic [ GROUPS-1:0] range_select_r;
  logic [    ROW_W:0] range_sweep_r;
  logic [    COL_W:0] range_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) range_load_r <= 1'b0;
    else range_load_r <= tag_gather;
  end

  always_ff @(posedge i_clk) begin
    range_group_r <= tag_group;
    for (int g = 0; g < GROUPS; g++) range_select_r[g] <= tag_group == GROUP_W'(g);
    range_sweep_r <= tag_sweep;
    range_step_r  <= tag_step;
  end

  always_ff @(posedge i_clk) begin
    gather_step_feed_r  <= tag_step;
    gather_sweep_feed_r <= tag_sweep;
    gather_real_feed_r  <= tag_real_row;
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
      .i_valid   (tag_entry),
      .i_first   (tag_first),
      .i_cut_step(tag_target.valid),
      .i_word    (bank_data[tag_bank]),
      .i_exp     (tag_exp),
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

  step_t                            range_feed;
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
      .i_load        (tag_gather),
      .i_load_group  (tag_group),
      .i_bank_data   (bank_data),
      .i_rotate      (tag_rotation),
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
      .COUNT_W  (COUNT_W),
      .GROUPS   (GROUPS)
  ) u_range (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_train      (train_r_r),
      .i_guard      (guard_r_r),
      .i_rank       (rank_r_r),
      .i_extent     (extent_r),
      .i_nr         (nr_r),
      .i_load       (range_load_r),
      .i_load_group (range_group_r),
      .i_load_select(range_select_r),
      .i_lanes      (lanes),
      .i_sweep      (range_sweep_r),
      .i_col        (COL_W'(range_step_r - (COL_W + 1)'(1))),
      .i_update     (range_step_r != '0 && range_step_r <= (COL_W + 1)'(nd_r)),
      .o_present    (range_present),
      .o_sum_lag    (range_sum_lag),
      .o_count_lag  (range_count_lag),
      .o_sum_lead   (range_sum_lead),
      .o_count_lead (range_count_lead),
      .o_ordered    (range_ordered),
      .o_cut        (range_cut),
      .o_exp        (range_exp)
  );

  // ==========================================================================
  // Threshold
  // ==========================================================================

  // Both tests share one threshold pipeline. Every sweep starts on a step
  // boundary, so Doppler inputs always arrive in phase 2 of a step and range
  // inputs in phase 1.
  logic                          dop_to_thresh;
  logic                          range_to_thresh;
  cfar_type_e                    thresh_type;
  logic       [CFAR_SCALE_W-1:0] thresh_scale;
  logic       [       SUM_W-1:0] thresh_sum_lag;
  logic       [     COUNT_W-1:0] thresh_count_lag;
  logic       [       SUM_W-1:0] thresh_sum_lead;
  logic       [     COUNT_W-1:0] thresh_count_lead;
  logic       [     ALIGN_W-1:0] thresh_ordered;
  logic       [     ALIGN_W-1:0] thresh_cut;
  logic       [ POWER_EXP_W-1:0] thresh_exp;
  logic                          thresh_pass;
  logic       [     POWER_W-1:0] thresh_noise;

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
      .i_rst_n     (i_rst_n),
      .i_valid     (dop_to_thresh || range_to_thresh),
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
      cell_line_r[0] <= tag_entry ? tag_target : '0;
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
      .i_dbin     (DBIN_W'(push_col_r)),
      .i_done     (done_r && state_r == ST_SWEEP),
      .o_det_valid(o_det_valid),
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
  a_config_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != ST_IDLE |-> (COL_W + 1)'({span_r, 1'b0}) < nd_r);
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
