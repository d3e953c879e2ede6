// ============================================================================
// kr_cfar_range.sv : range training cells, sums and ordered statistic
// ============================================================================

module kr_cfar_range
  import kr_pkg::*;
#(
    parameter int TRAIN_MAX = 8,
    parameter int ALIGN_W   = 23,
    parameter int SUM_W     = 27,
    parameter int COUNT_W   = 6
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [            4:0]              i_rank,
    // Column of the centre, lag cells first
    input  logic                                i_valid,
    input  logic [2*TRAIN_MAX-1:0][POWER_W-1:0] i_words,
    input  logic [2*TRAIN_MAX-1:0]              i_present,
    input  logic [    POWER_W-1:0]              i_cut_word,
    // Test inputs, five cycles later
    output logic [      SUM_W-1:0]              o_sum_lag,
    output logic [    COUNT_W-1:0]              o_count_lag,
    output logic [      SUM_W-1:0]              o_sum_lead,
    output logic [    COUNT_W-1:0]              o_count_lead,
    output logic [    ALIGN_W-1:0]              o_ordered,
    output logic [    ALIGN_W-1:0]              o_cut,
    output logic [POWER_EXP_W-1:0]              o_exp
);

  localparam int CELLS = 2 * TRAIN_MAX;
  localparam int KEY_W = ALIGN_W + 1;
  localparam int RANK_W = 5;
  localparam logic [KEY_W-1:0] EMPTY_KEY = '1;

  // ==========================================================================
  // Common exponent
  // ==========================================================================

  logic [POWER_EXP_W-1:0]              exp_max;
  logic                                valid_3_r;
  logic [POWER_EXP_W-1:0]              exp_3_r;
  logic [      CELLS-1:0][POWER_W-1:0] words_3_r;
  logic [      CELLS-1:0]              present_3_r;
  logic [    POWER_W-1:0]              cut_word_3_r;
  logic [    COUNT_W-1:0]              count_lag_3_r;
  logic [    COUNT_W-1:0]              count_lead_3_r;

  // Balanced tree over the CUT and the cells present
  localparam int LEAVES = 2 * CELLS;

  logic [POWER_EXP_W-1:0] exp_node[2*LEAVES];

  always_comb begin
    exp_node[0] = '0;
    for (int i = 0; i < LEAVES; i++) begin
      if (i < CELLS) begin
        exp_node[LEAVES+i] = i_present[i] ? i_words[i][POWER_W-1-:POWER_EXP_W] : '0;
      end else if (i == CELLS) begin
        exp_node[LEAVES+i] = i_cut_word[POWER_W-1-:POWER_EXP_W];
      end else begin
        exp_node[LEAVES+i] = '0;
      end
    end
    for (int i = LEAVES - 1; i >= 1; i--) begin
      exp_node[i] = (exp_node[2*i] > exp_node[2*i+1]) ? exp_node[2*i] : exp_node[2*i+1];
    end
    exp_max = exp_node[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_3_r <= 1'b0;
    else valid_3_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    exp_3_r        <= exp_max;
    words_3_r      <= i_words;
    present_3_r    <= i_present;
    cut_word_3_r   <= i_cut_word;
    count_lag_3_r  <= COUNT_W'($countones(i_present[TRAIN_MAX-1:0]));
    count_lead_3_r <= COUNT_W'($countones(i_present[CELLS-1:TRAIN_MAX]));
  end

  // ==========================================================================
  // Alignment
  // ==========================================================================

  logic [  CELLS-1:0][ALIGN_W-1:0] aligned;
  logic [ALIGN_W-1:0]              cut_aligned;

  for (genvar i = 0; i < CELLS; i++) begin : g_align
    kr_cfar_align #(
        .ALIGN_W(ALIGN_W)
    ) u_align (
        .i_word (words_3_r[i]),
        .i_exp  (exp_3_r),
        .o_value(aligned[i])
    );
  end

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_cut (
      .i_word (cut_word_3_r),
      .i_exp  (exp_3_r),
      .o_value(cut_aligned)
  );

  logic                                valid_4_r;
  logic [      CELLS-1:0][ALIGN_W-1:0] values_4_r;
  logic [      CELLS-1:0][  KEY_W-1:0] keys_4_r;
  logic [     RANK_W-1:0]              rank_4_r;
  logic [    ALIGN_W-1:0]              cut_4_r;
  logic [POWER_EXP_W-1:0]              exp_4_r;
  logic [    COUNT_W-1:0]              count_lag_4_r;
  logic [    COUNT_W-1:0]              count_lead_4_r;
  logic [    COUNT_W-1:0]              count_total;

  // The rank is cut to the cells left after clipping
  assign count_total = count_lag_3_r + count_lead_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_4_r <= 1'b0;
    else valid_4_r <= valid_3_r;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CELLS; i++) begin
      values_4_r[i] <= present_3_r[i] ? aligned[i] : '0;
      keys_4_r[i]   <= present_3_r[i] ? {1'b0, aligned[i]} : EMPTY_KEY;
    end
    if (COUNT_W'(i_rank) < count_total) rank_4_r <= i_rank;
    else rank_4_r <= RANK_W'(count_total - COUNT_W'(1));
    cut_4_r        <= cut_aligned;
    exp_4_r        <= exp_3_r;
    count_lag_4_r  <= count_lag_3_r;
    count_lead_4_r <= count_lead_3_r;
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  localparam int SUM1_W = ALIGN_W + 1;
  localparam int SUM2_W = ALIGN_W + 2;
  localparam int SUM3_W = ALIGN_W + 3;
  localparam int HALF = TRAIN_MAX / 2;
  localparam int QUARTER = TRAIN_MAX / 4;

  logic [   2*HALF-1:0][SUM1_W-1:0] sum1_5_r;
  logic [2*QUARTER-1:0][SUM2_W-1:0] sum2_6_r;
  logic [   SUM3_W-1:0]             sum_lag_7_r;
  logic [   SUM3_W-1:0]             sum_lead_7_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2 * HALF; i++) begin
      sum1_5_r[i] <= SUM1_W'(values_4_r[2*i]) + SUM1_W'(values_4_r[2*i+1]);
    end
    for (int i = 0; i < 2 * QUARTER; i++) begin
      sum2_6_r[i] <= SUM2_W'(sum1_5_r[2*i]) + SUM2_W'(sum1_5_r[2*i+1]);
    end
    sum_lag_7_r  <= SUM3_W'(sum2_6_r[0]) + SUM3_W'(sum2_6_r[1]);
    sum_lead_7_r <= SUM3_W'(sum2_6_r[2]) + SUM3_W'(sum2_6_r[3]);
  end

  // ==========================================================================
  // Ordered statistic
  // ==========================================================================

  logic [ALIGN_W-1:0] ordered_value;

  kr_cfar_os_rank #(
      .COUNT (CELLS),
      .KEY_W (KEY_W),
      .RANK_W(RANK_W)
  ) u_rank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_4_r),
      .i_keys (keys_4_r),
      .i_rank (rank_4_r),
      .o_value(ordered_value)
  );

  // ==========================================================================
  // Output alignment
  // ==========================================================================

  logic [    ALIGN_W-1:0] cut_5_r;
  logic [    ALIGN_W-1:0] cut_6_r;
  logic [    ALIGN_W-1:0] cut_7_r;
  logic [POWER_EXP_W-1:0] exp_5_r;
  logic [POWER_EXP_W-1:0] exp_6_r;
  logic [POWER_EXP_W-1:0] exp_7_r;
  logic [    COUNT_W-1:0] count_lag_5_r;
  logic [    COUNT_W-1:0] count_lag_6_r;
  logic [    COUNT_W-1:0] count_lag_7_r;
  logic [    COUNT_W-1:0] count_lead_5_r;
  logic [    COUNT_W-1:0] count_lead_6_r;
  logic [    COUNT_W-1:0] count_lead_7_r;

  always_ff @(posedge i_clk) begin
    cut_5_r        <= cut_4_r;
    cut_6_r        <= cut_5_r;
    cut_7_r        <= cut_6_r;
    exp_5_r        <= exp_4_r;
    exp_6_r        <= exp_5_r;
    exp_7_r        <= exp_6_r;
    count_lag_5_r  <= count_lag_4_r;
    count_lag_6_r  <= count_lag_5_r;
    count_lag_7_r  <= count_lag_6_r;
    count_lead_5_r <= count_lead_4_r;
    count_lead_6_r <= count_lead_5_r;
    count_lead_7_r <= count_lead_6_r;
  end

  assign o_sum_lag = SUM_W'(sum_lag_7_r);
  assign o_sum_lead = SUM_W'(sum_lead_7_r);
  assign o_count_lag = count_lag_7_r;
  assign o_count_lead = count_lead_7_r;
  assign o_ordered = ordered_value;
  assign o_cut = cut_7_r;
  assign o_exp = exp_7_r;

  // Assertions
`ifndef SYNTHESIS
  a_cells_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_3_r |-> count_total != '0);
`endif

endmodule
