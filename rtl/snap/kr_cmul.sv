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
  localparam int SPLIT = B_W / 2;
  localparam int PART_HI_W = PROD_W - SPLIT;
  localparam int PART_LO_W = A_W + SPLIT + 1;
  localparam int LOW_W = 18;
  localparam int HIGH_W = PROD_W - LOW_W;
  localparam int RND_W = PROD_W + 1 - SHIFT;

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // Each product is split by the upper and lower bits of b, so no stage holds
  // a whole 18x18 multiply. The lower part of b is taken unsigned.
  logic signed [PART_HI_W-1:0] part_rr_hi_r;
  logic signed [PART_HI_W-1:0] part_ii_hi_r;
  logic signed [PART_HI_W-1:0] part_ri_hi_r;
  logic signed [PART_HI_W-1:0] part_ir_hi_r;
  logic signed [PART_LO_W-1:0] part_rr_lo_r;
  logic signed [PART_LO_W-1:0] part_ii_lo_r;
  logic signed [PART_LO_W-1:0] part_ri_lo_r;
  logic signed [PART_LO_W-1:0] part_ir_lo_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      part_rr_hi_r <= i_a_re * $signed(i_b_re[B_W-1:SPLIT]);
      part_ii_hi_r <= i_a_im * $signed(i_b_im[B_W-1:SPLIT]);
      part_ri_hi_r <= i_a_re * $signed(i_b_im[B_W-1:SPLIT]);
      part_ir_hi_r <= i_a_im * $signed(i_b_re[B_W-1:SPLIT]);
      part_rr_lo_r <= i_a_re * $signed({1'b0, i_b_re[SPLIT-1:0]});
      part_ii_lo_r <= i_a_im * $signed({1'b0, i_b_im[SPLIT-1:0]});
      part_ri_lo_r <= i_a_re * $signed({1'b0, i_b_im[SPLIT-1:0]});
      part_ir_lo_r <= i_a_im * $signed({1'b0, i_b_re[SPLIT-1:0]});
    end
  end

  // ==========================================================================
  // Products
  // ==========================================================================

  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      prod_rr_r <= {part_rr_hi_r + PART_HI_W'(part_rr_lo_r >>> SPLIT), part_rr_lo_r[SPLIT-1:0]};
      prod_ii_r <= {part_ii_hi_r + PART_HI_W'(part_ii_lo_r >>> SPLIT), part_ii_lo_r[SPLIT-1:0]};
      prod_ri_r <= {part_ri_hi_r + PART_HI_W'(part_ri_lo_r >>> SPLIT), part_ri_lo_r[SPLIT-1:0]};
      prod_ir_r <= {part_ir_hi_r + PART_HI_W'(part_ir_lo_r >>> SPLIT), part_ir_lo_r[SPLIT-1:0]};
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
