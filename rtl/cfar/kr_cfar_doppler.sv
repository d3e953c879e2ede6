// ============================================================================
// kr_cfar_doppler.sv : Doppler test inputs from two alternating windows
// ============================================================================

module kr_cfar_doppler
  import kr_pkg::*;
#(
    parameter  int TRAIN_MAX = 16,
    parameter  int GUARD_MAX = 8,
    parameter  int ALIGN_W   = 23,
    parameter  int SUM_W     = 27,
    localparam int ENGINES   = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Static for the frame
    input  logic [            4:0]                  i_train,
    input  logic [            3:0]                  i_guard,
    input  logic [            5:0]                  i_rank,
    // Row words entering each window, and whether its centre is a cell
    input  logic [    ENGINES-1:0]                  i_valid,
    input  logic [    ENGINES-1:0]                  i_first,
    input  logic [    ENGINES-1:0]                  i_cut_step,
    input  logic [    ENGINES-1:0][    POWER_W-1:0] i_word,
    input  logic [    ENGINES-1:0][POWER_EXP_W-1:0] i_exp,
    // Test inputs of the window holding a cell, six cycles after entry
    output logic [      SUM_W-1:0]                  o_sum_lag,
    output logic [      SUM_W-1:0]                  o_sum_lead,
    output logic [    ALIGN_W-1:0]                  o_ordered,
    output logic [    ALIGN_W-1:0]                  o_cut,
    output logic [POWER_EXP_W-1:0]                  o_exp
);

  localparam int KEY_W = ALIGN_W + 1;
  localparam int CUT_DELAY = 3;

  // ==========================================================================
  // Windows
  // ==========================================================================

  // Consecutive rows go to alternate windows, so the next row fills one
  // window while the other still completes cells
  logic [ENGINES-1:0][  TRAIN_MAX-1:0][KEY_W-1:0] lag_keys;
  logic [ENGINES-1:0][  TRAIN_MAX-1:0][KEY_W-1:0] lead_keys;
  logic [ENGINES-1:0][    ALIGN_W-1:0]            cut_value;
  logic [ENGINES-1:0][POWER_EXP_W-1:0]            exp_value;
  logic [ENGINES-1:0][      SUM_W-1:0]            sum_lag;
  logic [ENGINES-1:0][      SUM_W-1:0]            sum_lead;

  for (genvar e = 0; e < ENGINES; e++) begin : g_window
    kr_cfar_window #(
        .TRAIN_MAX(TRAIN_MAX),
        .GUARD_MAX(GUARD_MAX),
        .ALIGN_W  (ALIGN_W),
        .SUM_W    (SUM_W)
    ) u_window (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_train    (i_train),
        .i_guard    (i_guard),
        .i_valid    (i_valid[e]),
        .i_first    (i_first[e]),
        .i_word     (i_word[e]),
        .i_exp      (i_exp[e]),
        .o_lag_keys (lag_keys[e]),
        .o_lead_keys(lead_keys[e]),
        .o_cut      (cut_value[e]),
        .o_exp      (exp_value[e]),
        .o_sum_lag  (sum_lag[e]),
        .o_sum_lead (sum_lead[e])
    );
  end

  // ==========================================================================
  // Window select
  // ==========================================================================

  // Only one window holds a cell at a time. The flag follows the words to the
  // stage where the sorted windows are read.
  logic [CUT_DELAY-1:0] pick_line_r;
  logic                 pick_4;
  logic                 pick_5_r;
  logic                 valid_4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_line_r <= '0;
    else pick_line_r <= {pick_line_r[CUT_DELAY-2:0], i_valid[1] && i_cut_step[1]};
  end

  assign pick_4 = pick_line_r[CUT_DELAY-1];

  always_ff @(posedge i_clk) begin
    pick_5_r <= pick_4;
  end

  logic [CUT_DELAY-1:0] cut_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cut_line_r <= '0;
    else cut_line_r <= {cut_line_r[CUT_DELAY-2:0], |(i_valid & i_cut_step)};
  end

  assign valid_4 = cut_line_r[CUT_DELAY-1];

  kr_cfar_os_merge #(
      .DEPTH (TRAIN_MAX),
      .KEY_W (KEY_W),
      .RANK_W(6)
  ) u_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_4),
      .i_lag  (lag_keys[pick_4]),
      .i_lead (lead_keys[pick_4]),
      .i_rank (i_rank),
      .o_value(o_ordered)
  );

  // ==========================================================================
  // Output alignment
  // ==========================================================================

  logic [      SUM_W-1:0] sum_lag_6_r;
  logic [      SUM_W-1:0] sum_lead_6_r;
  logic [      SUM_W-1:0] sum_lag_7_r;
  logic [      SUM_W-1:0] sum_lead_7_r;
  logic [    ALIGN_W-1:0] cut_5_r;
  logic [    ALIGN_W-1:0] cut_6_r;
  logic [    ALIGN_W-1:0] cut_7_r;
  logic [POWER_EXP_W-1:0] exp_5_r;
  logic [POWER_EXP_W-1:0] exp_6_r;
  logic [POWER_EXP_W-1:0] exp_7_r;

  always_ff @(posedge i_clk) begin
    sum_lag_6_r  <= sum_lag[pick_5_r];
    sum_lead_6_r <= sum_lead[pick_5_r];
    sum_lag_7_r  <= sum_lag_6_r;
    sum_lead_7_r <= sum_lead_6_r;
    cut_5_r      <= cut_value[pick_4];
    cut_6_r      <= cut_5_r;
    cut_7_r      <= cut_6_r;
    exp_5_r      <= exp_value[pick_4];
    exp_6_r      <= exp_5_r;
    exp_7_r      <= exp_6_r;
  end

  assign o_sum_lag = sum_lag_7_r;
  assign o_sum_lead = sum_lead_7_r;
  assign o_cut = cut_7_r;
  assign o_exp = exp_7_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_window_at_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&(i_valid & i_cut_step)));
  a_rank_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_valid |-> i_rank < {i_train, 1'b0});
`endif

endmodule
