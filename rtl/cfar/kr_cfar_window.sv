// ============================================================================
// kr_cfar_window.sv : Doppler window register, sliding sums, sorted windows
// ============================================================================

module kr_cfar_window
  import kr_pkg::*;
#(
    parameter int TRAIN_MAX = 16,
    parameter int GUARD_MAX = 8,
    parameter int ALIGN_W   = 23,
    parameter int SUM_W     = 27
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Static for the frame
    input  logic [            4:0]            i_train,
    input  logic [            3:0]            i_guard,
    // Row words entering the window
    input  logic                              i_valid,
    input  logic                              i_first,
    input  logic [    POWER_W-1:0]            i_word,
    input  logic [POWER_EXP_W-1:0]            i_exp,
    // Sorted windows and centre, three cycles after entry
    output logic [  TRAIN_MAX-1:0][ALIGN_W:0] o_lag_keys,
    output logic [  TRAIN_MAX-1:0][ALIGN_W:0] o_lead_keys,
    output logic [    ALIGN_W-1:0]            o_cut,
    output logic [POWER_EXP_W-1:0]            o_exp,
    // Sliding sums, four cycles after entry
    output logic [      SUM_W-1:0]            o_sum_lag,
    output logic [      SUM_W-1:0]            o_sum_lead
);

  localparam int SPAN_MAX = TRAIN_MAX + GUARD_MAX;
  localparam int WINDOW_LEN = 2 * SPAN_MAX + 2;
  localparam int TAP_W = $clog2(WINDOW_LEN);
  localparam int KEY_W = ALIGN_W + 1;
  localparam int DIFF_W = ALIGN_W + 1;
  localparam logic [KEY_W-1:0] EMPTY_KEY = '1;

  // ==========================================================================
  // Window register
  // ==========================================================================

  // Word j of the window is the cell span - j bins after the centre, so the
  // entering word sits at 0 and the centre at span.
  logic [ WINDOW_LEN-1:0][POWER_W-1:0] window_r;
  logic [ WINDOW_LEN-1:0]              window_valid_r;
  logic [POWER_EXP_W-1:0]              exp_2_r;
  logic                                valid_2_r;
  logic                                first_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= '0;
      valid_2_r      <= 1'b0;
      first_2_r      <= 1'b0;
    end else begin
      valid_2_r <= i_valid;
      first_2_r <= i_valid && i_first;
      if (i_valid) begin
        window_valid_r <= i_first ? WINDOW_LEN'(1) : {window_valid_r[WINDOW_LEN-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      window_r <= {window_r[WINDOW_LEN-2:0], i_word};
      exp_2_r  <= i_exp;
    end
  end

  // ==========================================================================
  // Taps
  // ==========================================================================

  logic [TAP_W-1:0] span;
  logic [TAP_W-1:0] lead_out_tap;
  logic [TAP_W-1:0] lag_in_tap;
  logic [TAP_W-1:0] lag_out_tap;

  assign span = TAP_W'(i_train) + TAP_W'(i_guard);
  assign lead_out_tap = TAP_W'(i_train);
  assign lag_in_tap = span + TAP_W'(i_guard) + TAP_W'(1);
  assign lag_out_tap = span + span + TAP_W'(1);


  // ==========================================================================
  // Alignment
  // ==========================================================================

  logic [ALIGN_W-1:0] lead_in_value;
  logic [ALIGN_W-1:0] lead_out_value;
  logic [ALIGN_W-1:0] lag_in_value;
  logic [ALIGN_W-1:0] lag_out_value;
  logic [ALIGN_W-1:0] cut_value;

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_lead_in (
      .i_word (window_r[0]),
      .i_exp  (exp_2_r),
      .o_value(lead_in_value)
  );

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_lead_out (
      .i_word (window_r[lead_out_tap]),
      .i_exp  (exp_2_r),
      .o_value(lead_out_value)
  );

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_lag_in (
      .i_word (window_r[lag_in_tap]),
      .i_exp  (exp_2_r),
      .o_value(lag_in_value)
  );

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_lag_out (
      .i_word (window_r[lag_out_tap]),
      .i_exp  (exp_2_r),
      .o_value(lag_out_value)
  );

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_cut (
      .i_word (window_r[span]),
      .i_exp  (exp_2_r),
      .o_value(cut_value)
  );

  // Absent taps become the empty key
  logic                   valid_3_r;
  logic                   first_3_r;
  logic [      KEY_W-1:0] lead_in_key_3_r;
  logic [      KEY_W-1:0] lead_out_key_3_r;
  logic [      KEY_W-1:0] lag_in_key_3_r;
  logic [      KEY_W-1:0] lag_out_key_3_r;
  logic [    ALIGN_W-1:0] cut_3_r;
  logic [POWER_EXP_W-1:0] exp_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
      first_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
      first_3_r <= first_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lead_in_key_3_r  <= window_valid_r[0] ? {1'b0, lead_in_value} : EMPTY_KEY;
    lead_out_key_3_r <= window_valid_r[lead_out_tap] ? {1'b0, lead_out_value} : EMPTY_KEY;
    lag_in_key_3_r   <= window_valid_r[lag_in_tap] ? {1'b0, lag_in_value} : EMPTY_KEY;
    lag_out_key_3_r  <= window_valid_r[lag_out_tap] ? {1'b0, lag_out_value} : EMPTY_KEY;
    cut_3_r          <= cut_value;
    exp_3_r          <= exp_2_r;
  end

  // ==========================================================================
  // Sliding sums
  // ==========================================================================

  function automatic logic signed [DIFF_W:0] key_difference(input logic [KEY_W-1:0] enter,
                                                            input logic [KEY_W-1:0] leave);
    logic [ALIGN_W-1:0] enter_value;
    logic [ALIGN_W-1:0] leave_value;
    enter_value = (enter == EMPTY_KEY) ? '0 : enter[ALIGN_W-1:0];
    leave_value = (leave == EMPTY_KEY) ? '0 : leave[ALIGN_W-1:0];
    return $signed({2'b00, enter_value}) - $signed({2'b00, leave_value});
  endfunction

  logic                          valid_4_r;
  logic                          first_4_r;
  logic signed [       DIFF_W:0] lead_diff_4_r;
  logic signed [       DIFF_W:0] lag_diff_4_r;
  logic        [    ALIGN_W-1:0] cut_4_r;
  logic        [POWER_EXP_W-1:0] exp_4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_4_r <= 1'b0;
      first_4_r <= 1'b0;
    end else begin
      valid_4_r <= valid_3_r;
      first_4_r <= first_3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lead_diff_4_r <= key_difference(lead_in_key_3_r, lead_out_key_3_r);
    lag_diff_4_r  <= key_difference(lag_in_key_3_r, lag_out_key_3_r);
    cut_4_r       <= cut_3_r;
    exp_4_r       <= exp_3_r;
  end

  // The true sums never leave SUM_W bits, so the sums wrap harmlessly
  logic [SUM_W-1:0] sum_lead_5_r;
  logic [SUM_W-1:0] sum_lag_5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_lead_5_r <= '0;
      sum_lag_5_r  <= '0;
    end else if (valid_4_r) begin
      if (first_4_r) begin
        sum_lead_5_r <= SUM_W'(lead_diff_4_r);
        sum_lag_5_r  <= SUM_W'(lag_diff_4_r);
      end else begin
        sum_lead_5_r <= sum_lead_5_r + SUM_W'(lead_diff_4_r);
        sum_lag_5_r  <= sum_lag_5_r + SUM_W'(lag_diff_4_r);
      end
    end
  end

  // ==========================================================================
  // Sorted windows
  // ==========================================================================

  kr_cfar_sorted #(
      .DEPTH(TRAIN_MAX),
      .KEY_W(KEY_W)
  ) u_sorted_lead (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_3_r),
      .i_clear (first_3_r),
      .i_insert(lead_in_key_3_r),
      .i_delete(lead_out_key_3_r),
      .o_keys  (o_lead_keys)
  );

  kr_cfar_sorted #(
      .DEPTH(TRAIN_MAX),
      .KEY_W(KEY_W)
  ) u_sorted_lag (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_3_r),
      .i_clear (first_3_r),
      .i_insert(lag_in_key_3_r),
      .i_delete(lag_out_key_3_r),
      .o_keys  (o_lag_keys)
  );

  assign o_cut = cut_4_r;
  assign o_exp = exp_4_r;
  assign o_sum_lag = sum_lag_5_r;
  assign o_sum_lead = sum_lead_5_r;

  // Assertions
`ifndef SYNTHESIS
  a_span_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_train >= 5'd1 && i_train <= 5'(TRAIN_MAX)
                               && i_guard <= 4'(GUARD_MAX));
  localparam logic [SUM_W:0] SUM_LIMIT = (SUM_W + 1)'(TRAIN_MAX) << ALIGN_W;

  a_sums_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {1'b0, sum_lead_5_r} < SUM_LIMIT && {1'b0, sum_lag_5_r} < SUM_LIMIT);
`endif

endmodule
