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
  localparam int LOW_W = 18;
  localparam int HIGH_W = PROD_W - LOW_W;
  localparam int RND_W = PROD_W + 1 - SHIFT;

  // Both operands split into a signed upper and an unsigned lower half
  localparam int A_SPLIT = A_W / 2;
  localparam int B_SPLIT = B_W / 2;
  localparam int A_UPPER_W = A_W - A_SPLIT;
  localparam int B_UPPER_W = B_W - B_SPLIT;
  localparam int HH_W = A_UPPER_W + B_UPPER_W;
  localparam int HL_W = A_UPPER_W + B_SPLIT + 1;
  localparam int LH_W = A_SPLIT + 1 + B_UPPER_W;
  localparam int LL_W = A_SPLIT + B_SPLIT;
  localparam int BASE = (A_SPLIT < B_SPLIT) ? A_SPLIT : B_SPLIT;
  localparam int UPPER_PROD_W = PROD_W - BASE;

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
  // Products
  // ==========================================================================

  // The upper and lower products do not overlap, so they are placed side by
  // side and only the cross products are added, from bit BASE up
  function automatic logic [UPPER_PROD_W-1:0] upper_sum(
      input logic signed [HH_W-1:0] hh, input logic signed [HL_W-1:0] hl,
      input logic signed [LH_W-1:0] lh, input logic [LL_W-BASE-1:0] ll_upper);
    return {hh, ll_upper} + (UPPER_PROD_W'(hl) << (A_SPLIT - BASE)) +
        (UPPER_PROD_W'(lh) << (B_SPLIT - BASE));
  endfunction

  logic [UPPER_PROD_W-1:0] upper_rr;
  logic [UPPER_PROD_W-1:0] upper_ii;
  logic [UPPER_PROD_W-1:0] upper_ri;
  logic [UPPER_PROD_W-1:0] upper_ir;

  assign upper_rr = upper_sum(part_rr_hh_r, part_rr_hl_r, part_rr_lh_r, part_rr_ll_r[LL_W-1:BASE]);
  assign upper_ii = upper_sum(part_ii_hh_r, part_ii_hl_r, part_ii_lh_r, part_ii_ll_r[LL_W-1:BASE]);
  assign upper_ri = upper_sum(part_ri_hh_r, part_ri_hl_r, part_ri_lh_r, part_ri_ll_r[LL_W-1:BASE]);
  assign upper_ir = upper_sum(part_ir_hh_r, part_ir_hl_r, part_ir_lh_r, part_ir_ll_r[LL_W-1:BASE]);

  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      prod_rr_r <= {upper_rr, part_rr_ll_r[BASE-1:0]};
      prod_ii_r <= {upper_ii, part_ii_ll_r[BASE-1:0]};
      prod_ri_r <= {upper_ri, part_ri_ll_r[BASE-1:0]};
      prod_ir_r <= {upper_ir, part_ir_ll_r[BASE-1:0]};
    end
  end

  // ==========================================================================
  // Sums, low half then high half
  // ==========================================================================

  // The real part is rr - ii, taken as rr + ~ii + 1 so both halves are adds.
  logic [LOW_W:0] re_low_r;
  logic [LOW_W:0] im_low_r;
  logic signed [HIGH_W-1:0] rr_high_r;
  logic signed [HIGH_W-1:0] ii_high_r;
  logic signed [HIGH_W-1:0] ri_high_r;
  logic signed [HIGH_W-1:0] ir_high_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_low_r  <= {1'b0, prod_rr_r[LOW_W-1:0]} + {1'b0, ~prod_ii_r[LOW_W-1:0]} + (LOW_W + 1)'(1);
      im_low_r  <= {1'b0, prod_ri_r[LOW_W-1:0]} + {1'b0, prod_ir_r[LOW_W-1:0]};
      rr_high_r <= prod_rr_r[PROD_W-1:LOW_W];
      ii_high_r <= prod_ii_r[PROD_W-1:LOW_W];
      ri_high_r <= prod_ri_r[PROD_W-1:LOW_W];
      ir_high_r <= prod_ir_r[PROD_W-1:LOW_W];
    end
  end

  logic signed [HIGH_W:0] re_high_r;
  logic signed [HIGH_W:0] im_high_r;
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
      re_high_r <= (HIGH_W + 1)'(rr_high_r) + (HIGH_W + 1)'(~ii_high_r) +
                   (HIGH_W + 1)'(re_low_r[LOW_W]);
      im_high_r <= (HIGH_W + 1)'(ri_high_r) + (HIGH_W + 1)'(ir_high_r) +
                   (HIGH_W + 1)'(im_low_r[LOW_W]);
      re_rest_r <= re_low_r[LOW_W-1:SHIFT];
      im_rest_r <= im_low_r[LOW_W-1:SHIFT];
      re_up_r <= round_up(re_low_r[LOW_W-1:0]);
      im_up_r <= round_up(im_low_r[LOW_W-1:0]);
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
