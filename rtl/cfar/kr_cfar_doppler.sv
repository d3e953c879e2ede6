// ============================================================================
// kr_cfar_doppler.sv : Doppler test inputs from the sliding window
// ============================================================================

module kr_cfar_doppler
  import kr_pkg::*;
#(
    parameter int TRAIN_MAX = 16,
    parameter int GUARD_MAX = 8,
    parameter int ALIGN_W   = 23,
    parameter int SUM_W     = 27
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Static for the frame
    input  logic [            4:0] i_train,
    input  logic [            3:0] i_guard,
    input  logic [            5:0] i_rank,
    // Row word entering the window, and whether it completes a cell
    input  logic                   i_valid,
    input  logic                   i_first,
    input  logic                   i_cut_step,
    input  logic [    POWER_W-1:0] i_word,
    input  logic [POWER_EXP_W-1:0] i_exp,
    // Test inputs of the completed cell, ten cycles after entry
    output logic [      SUM_W-1:0] o_sum_lag,
    output logic [      SUM_W-1:0] o_sum_lead,
    output logic [    ALIGN_W-1:0] o_ordered,
    output logic [    ALIGN_W-1:0] o_cut,
    output logic [POWER_EXP_W-1:0] o_exp
);

  localparam int KEY_W = ALIGN_W + 1;
  localparam int CUT_DELAY = 3;
  localparam int MERGE_LATENCY = 7;

  // ==========================================================================
  // Window
  // ==========================================================================

  logic [  TRAIN_MAX-1:0][KEY_W-1:0] lag_keys;
  logic [  TRAIN_MAX-1:0][KEY_W-1:0] lead_keys;
  logic [    ALIGN_W-1:0]            cut_value;
  logic [POWER_EXP_W-1:0]            exp_value;
  logic [      SUM_W-1:0]            sum_lag;
  logic [      SUM_W-1:0]            sum_lead;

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
      .i_valid    (i_valid),
      .i_first    (i_first),
      .i_word     (i_word),
      .i_exp      (i_exp),
      .o_lag_keys (lag_keys),
      .o_lead_keys(lead_keys),
      .o_cut      (cut_value),
      .o_exp      (exp_value),
      .o_sum_lag  (sum_lag),
      .o_sum_lead (sum_lead)
  );

  // ==========================================================================
  // Ordered statistic
  // ==========================================================================

  logic [CUT_DELAY-1:0] cut_line_r;
  logic                 valid_4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cut_line_r <= '0;
    else cut_line_r <= {cut_line_r[CUT_DELAY-2:0], i_valid && i_cut_step};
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
      .i_lag  (lag_keys),
      .i_lead (lead_keys),
      .i_rank (i_rank),
      .o_value(o_ordered)
  );

  // ==========================================================================
  // Output alignment
  // ==========================================================================

  // The sums leave the window one cycle after the centre, and both wait for
  // the ordered statistic
  localparam int SUM_DELAY = MERGE_LATENCY - 1;
  localparam int CUT_LINE = MERGE_LATENCY;

  logic [SUM_DELAY-1:0][      SUM_W-1:0] sum_lag_line_r;
  logic [SUM_DELAY-1:0][      SUM_W-1:0] sum_lead_line_r;
  logic [ CUT_LINE-1:0][    ALIGN_W-1:0] cut_line_value_r;
  logic [ CUT_LINE-1:0][POWER_EXP_W-1:0] exp_line_r;

  always_ff @(posedge i_clk) begin
    sum_lag_line_r   <= {sum_lag_line_r[SUM_DELAY-2:0], sum_lag};
    sum_lead_line_r  <= {sum_lead_line_r[SUM_DELAY-2:0], sum_lead};
    cut_line_value_r <= {cut_line_value_r[CUT_LINE-2:0], cut_value};
    exp_line_r       <= {exp_line_r[CUT_LINE-2:0], exp_value};
  end

  assign o_sum_lag = sum_lag_line_r[SUM_DELAY-1];
  assign o_sum_lead = sum_lead_line_r[SUM_DELAY-1];
  assign o_cut = cut_line_value_r[CUT_LINE-1];
  assign o_exp = exp_line_r[CUT_LINE-1];

  // Assertions
`ifndef SYNTHESIS
  a_rank_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_rank < {i_train, 1'b0});
`endif

endmodule
