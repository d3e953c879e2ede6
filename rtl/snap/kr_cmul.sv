// ============================================================================
// kr_cmul.sv : pipelined complex multiply, convergent rounding
// ============================================================================

module kr_cmul #(
    parameter int A_W   = 18,
    parameter int B_W   = 18,
    parameter int SHIFT = 16,
    parameter int OUT_W = 18
) (
    input  logic                    i_clk,
    input  logic                    i_en,
    input  logic signed [  A_W-1:0] i_a_re,
    input  logic signed [  A_W-1:0] i_a_im,
    input  logic signed [  B_W-1:0] i_b_re,
    input  logic signed [  B_W-1:0] i_b_im,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int PROD_W = A_W + B_W;

  // Both operands split into a signed upper and an unsigned lower half
  localparam int A_SPLIT = A_W / 2;
  localparam int B_SPLIT = B_W / 2;
  localparam int A_UPPER_W = A_W - A_SPLIT;
  localparam int B_UPPER_W = B_W - B_SPLIT;
  localparam int HH_W = A_UPPER_W + B_UPPER_W;
  localparam int HL_W = A_UPPER_W + B_SPLIT + 1;
  localparam int LH_W = A_SPLIT + 1 + B_UPPER_W;
  localparam int LL_W = A_SPLIT + B_SPLIT;

  // Sums are split at the weight of the upper products
  localparam int LOW_W = LL_W;
  localparam int LOW_SUM_W = LOW_W + 3;
  localparam int UPPER_W = PROD_W + 1 - LOW_W;
  localparam int HL_LOW_W = LOW_W - A_SPLIT;
  localparam int LH_LOW_W = LOW_W - B_SPLIT;
  localparam int RND_W = PROD_W + 1 - SHIFT;

  if (SHIFT >= LOW_W) begin : g_shift_check
    $error("kr_cmul: SHIFT must lie below the lower product width");
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  logic signed [A_UPPER_W-1:0] a_re_hi;
  logic signed [A_UPPER_W-1:0] a_im_hi;
  logic signed [B_UPPER_W-1:0] b_re_hi;
  logic signed [B_UPPER_W-1:0] b_im_hi;
  logic signed [A_SPLIT:0] a_re_lo;
  logic signed [A_SPLIT:0] a_im_lo;
  logic signed [B_SPLIT:0] b_re_lo;
  logic signed [B_SPLIT:0] b_im_lo;

  assign a_re_hi = i_a_re[A_W-1:A_SPLIT];
  assign a_im_hi = i_a_im[A_W-1:A_SPLIT];
  assign b_re_hi = i_b_re[B_W-1:B_SPLIT];
  assign b_im_hi = i_b_im[B_W-1:B_SPLIT];
  assign a_re_lo = {1'b0, i_a_re[A_SPLIT-1:0]};
  assign a_im_lo = {1'b0, i_a_im[A_SPLIT-1:0]};
  assign b_re_lo = {1'b0, i_b_re[B_SPLIT-1:0]};
  assign b_im_lo = {1'b0, i_b_im[B_SPLIT-1:0]};

  // Four per product, the first letter naming the half of a and the second
  // the half of b
  logic signed [HH_W-1:0] part_rr_hh_r;
  logic signed [HH_W-1:0] part_ii_hh_r;
  logic signed [HH_W-1:0] part_ri_hh_r;
  logic signed [HH_W-1:0] part_ir_hh_r;
  logic signed [HL_W-1:0] part_rr_hl_r;
  logic signed [HL_W-1:0] part_ii_hl_r;
  logic signed [HL_W-1:0] part_ri_hl_r;
  logic signed [HL_W-1:0] part_ir_hl_r;
  logic signed [LH_W-1:0] part_rr_lh_r;
  logic signed [LH_W-1:0] part_ii_lh_r;
  logic signed [LH_W-1:0] part_ri_lh_r;
  logic signed [LH_W-1:0] part_ir_lh_r;
  logic [LL_W-1:0] part_rr_ll_r;
  logic [LL_W-1:0] part_ii_ll_r;
  logic [LL_W-1:0] part_ri_ll_r;
  logic [LL_W-1:0] part_ir_ll_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      part_rr_hh_r <= a_re_hi * b_re_hi;
      part_ii_hh_r <= a_im_hi * b_im_hi;
      part_ri_hh_r <= a_re_hi * b_im_hi;
      part_ir_hh_r <= a_im_hi * b_re_hi;
      part_rr_hl_r <= a_re_hi * b_re_lo;
      part_ii_hl_r <= a_im_hi * b_im_lo;
      part_ri_hl_r <= a_re_hi * b_im_lo;
      part_ir_hl_r <= a_im_hi * b_re_lo;
      part_rr_lh_r <= a_re_lo * b_re_hi;
      part_ii_lh_r <= a_im_lo * b_im_hi;
      part_ri_lh_r <= a_re_lo * b_im_hi;
      part_ir_lh_r <= a_im_lo * b_re_hi;
      part_rr_ll_r <= i_a_re[A_SPLIT-1:0] * i_b_re[B_SPLIT-1:0];
      part_ii_ll_r <= i_a_im[A_SPLIT-1:0] * i_b_im[B_SPLIT-1:0];
      part_ri_ll_r <= i_a_re[A_SPLIT-1:0] * i_b_im[B_SPLIT-1:0];
      part_ir_ll_r <= i_a_im[A_SPLIT-1:0] * i_b_re[B_SPLIT-1:0];
    end
  end

  // ==========================================================================
  // Partial sums of like terms
  // ==========================================================================

  // The real part is rr - ii and the imaginary part ri + ir. Partial
  // products of equal weight are combined first, so each stage below holds
  // one add of two or three terms of about 20 bits.
  logic signed [  HH_W:0] hh_re_r;
  logic signed [  HH_W:0] hh_im_r;
  logic signed [  HL_W:0] hl_re_r;
  logic signed [  HL_W:0] hl_im_r;
  logic signed [  LH_W:0] lh_re_r;
  logic signed [  LH_W:0] lh_im_r;
  logic signed [LL_W+1:0] ll_re_r;
  logic signed [LL_W+1:0] ll_im_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      hh_re_r <= (HH_W + 1)'(part_rr_hh_r) - (HH_W + 1)'(part_ii_hh_r);
      hh_im_r <= (HH_W + 1)'(part_ri_hh_r) + (HH_W + 1)'(part_ir_hh_r);
      hl_re_r <= (HL_W + 1)'(part_rr_hl_r) - (HL_W + 1)'(part_ii_hl_r);
      hl_im_r <= (HL_W + 1)'(part_ri_hl_r) + (HL_W + 1)'(part_ir_hl_r);
      lh_re_r <= (LH_W + 1)'(part_rr_lh_r) - (LH_W + 1)'(part_ii_lh_r);
      lh_im_r <= (LH_W + 1)'(part_ri_lh_r) + (LH_W + 1)'(part_ir_lh_r);
      ll_re_r <= (LL_W + 2)'(part_rr_ll_r) - (LL_W + 2)'(part_ii_ll_r);
      ll_im_r <= (LL_W + 2)'(part_ri_ll_r) + (LL_W + 2)'(part_ir_ll_r);
    end
  end

  // ==========================================================================
  // Lower and upper sums
  // ==========================================================================

  // The result is upper 2^LOW_W + lower. The cross sums are cut at LOW_W:
  // their low fields join the lower sum and the rest the upper sum.
  function automatic logic signed [LOW_SUM_W-1:0] lower_sum(input logic signed [LL_W+1:0] ll,
                                                            input logic [HL_LOW_W-1:0] hl_low,
                                                            input logic [LH_LOW_W-1:0] lh_low);
    return LOW_SUM_W'(ll) + LOW_SUM_W'({hl_low, A_SPLIT'(0)}) + LOW_SUM_W'({lh_low, B_SPLIT'(0)});
  endfunction

  function automatic logic signed [UPPER_W-1:0] upper_sum(
      input logic signed [HH_W:0] hh, input logic signed [HL_W-HL_LOW_W:0] hl_high,
      input logic signed [LH_W-LH_LOW_W:0] lh_high);
    return UPPER_W'(hh) + UPPER_W'(hl_high) + UPPER_W'(lh_high);
  endfunction

  logic signed [LOW_SUM_W-1:0] lower_re_r;
  logic signed [LOW_SUM_W-1:0] lower_im_r;
  logic signed [  UPPER_W-1:0] upper_re_r;
  logic signed [  UPPER_W-1:0] upper_im_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      lower_re_r <= lower_sum(ll_re_r, hl_re_r[HL_LOW_W-1:0], lh_re_r[LH_LOW_W-1:0]);
      lower_im_r <= lower_sum(ll_im_r, hl_im_r[HL_LOW_W-1:0], lh_im_r[LH_LOW_W-1:0]);
      upper_re_r <= upper_sum(hh_re_r, hl_re_r[HL_W:HL_LOW_W], lh_re_r[LH_W:LH_LOW_W]);
      upper_im_r <= upper_sum(hh_im_r, hl_im_r[HL_W:HL_LOW_W], lh_im_r[LH_W:LH_LOW_W]);
    end
  end

  // ==========================================================================
  // Carry of the lower sum and rounding bits
  // ==========================================================================

  logic signed [UPPER_W-1:0] re_high_r;
  logic signed [UPPER_W-1:0] im_high_r;
  logic [LOW_W-1:SHIFT] re_rest_r;
  logic [LOW_W-1:SHIFT] im_rest_r;
  logic re_up_r;
  logic im_up_r;

  // Convergent rounding increment from the low bits
  function automatic logic round_up(input logic [LOW_W-1:0] low);
    logic [LOW_W-1:0] below_half;
    below_half = low & LOW_W'((64'd1 << (SHIFT - 1)) - 1);
    return low[SHIFT-1] && ((below_half != '0) || low[SHIFT]);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_high_r <= upper_re_r + UPPER_W'(lower_re_r >>> LOW_W);
      im_high_r <= upper_im_r + UPPER_W'(lower_im_r >>> LOW_W);
      re_rest_r <= lower_re_r[LOW_W-1:SHIFT];
      im_rest_r <= lower_im_r[LOW_W-1:SHIFT];
      re_up_r   <= round_up(lower_re_r[LOW_W-1:0]);
      im_up_r   <= round_up(lower_im_r[LOW_W-1:0]);
    end
  end

  // ==========================================================================
  // Rounding and saturation
  // ==========================================================================

  logic signed [RND_W-1:0] re_round;
  logic signed [RND_W-1:0] im_round;

  assign re_round = $signed({re_high_r, re_rest_r}) + RND_W'(re_up_r);
  assign im_round = $signed({im_high_r, im_rest_r}) + RND_W'(im_up_r);

  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [RND_W-1:0] value);
    if (value > RND_W'((64'sd1 <<< (OUT_W - 1)) - 1)) return {1'b0, {(OUT_W - 1) {1'b1}}};
    if (value < -RND_W'(64'sd1 <<< (OUT_W - 1))) return {1'b1, {(OUT_W - 1) {1'b0}}};
    return value[OUT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_re <= saturate(re_round);
      o_im <= saturate(im_round);
    end
  end

endmodule
