// ============================================================================
// kr_ingress_win.sv : range window of one lane
// ============================================================================

module kr_ingress_win
  import kr_pkg::*;
  import kr_ingress_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_advance,
    input  logic                        i_valid,
    input  logic signed [ DC_OUT_W-1:0] i_re,
    input  logic signed [ DC_OUT_W-1:0] i_im,
    input  smp_tag_t                    i_tag,
    input  logic        [    WIN_W-1:0] i_coef,
    output logic                        o_valid,
    output logic signed [RFFT_IN_W-1:0] o_re,
    output logic signed [RFFT_IN_W-1:0] o_im,
    output smp_tag_t                    o_tag
);

  localparam int NCOMP = 2;
  localparam int COEF_SPLIT = 9;
  localparam int PARTIAL_W = DC_OUT_W + COEF_SPLIT;
  localparam logic [WIN_ROUND-1:0] HALF = {1'b1, {(WIN_ROUND - 1) {1'b0}}};
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 << (RFFT_IN_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(1 << (RFFT_IN_W - 1));

  logic signed [DC_OUT_W-1:0] y_in    [NCOMP];
  logic signed [COEF_SPLIT:0] coef_hi;
  logic signed [COEF_SPLIT:0] coef_lo;

  assign y_in[0] = i_re;
  assign y_in[1] = i_im;
  assign coef_hi = signed'({1'b0, i_coef[WIN_W-1:COEF_SPLIT]});
  assign coef_lo = signed'({1'b0, i_coef[COEF_SPLIT-1:0]});

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================

  // The 17 x 18 product is split on the coefficient, because one multiply of
  // that size plus its final adder does not fit the clock at the slow corner.
  logic                        valid_1_r;
  smp_tag_t                    tag_1_r;
  logic signed [PARTIAL_W-1:0] high_1_r  [NCOMP];
  logic signed [PARTIAL_W-1:0] low_1_r   [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_1_r <= i_tag;
      for (int comp = 0; comp < NCOMP; comp++) begin
        high_1_r[comp] <= y_in[comp] * coef_hi;
        low_1_r[comp]  <= y_in[comp] * coef_lo;
      end
    end
  end

  // ==========================================================================
  // Stage 2: product
  // ==========================================================================

  logic                        valid_2_r;
  smp_tag_t                    tag_2_r;
  logic signed [PRODUCT_W-1:0] product_2_r[NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_2_r <= tag_1_r;
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [PRODUCT_W-COEF_SPLIT-1:0] upper;
        upper = (PRODUCT_W - COEF_SPLIT)'(high_1_r[comp]) +
                (PRODUCT_W - COEF_SPLIT)'(low_1_r[comp] >>> COEF_SPLIT);
        product_2_r[comp] <= {upper, low_1_r[comp][COEF_SPLIT-1:0]};
      end
    end
  end

  // ==========================================================================
  // Stage 3: rounding decision
  // ==========================================================================

  logic                        valid_3_r;
  smp_tag_t                    tag_3_r;
  logic signed [ROUNDED_W-1:0] floor_3_r [NCOMP];
  logic                        up_3_r    [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_3_r <= tag_2_r;
      for (int comp = 0; comp < NCOMP; comp++) begin
        floor_3_r[comp] <= ROUNDED_W'(product_2_r[comp] >>> WIN_ROUND);
        up_3_r[comp] <= (product_2_r[comp][WIN_ROUND-1:0] > HALF) ||
                        ((product_2_r[comp][WIN_ROUND-1:0] == HALF) && product_2_r[comp][WIN_ROUND]);
      end
    end
  end

  // ==========================================================================
  // Stage 4: round and saturate
  // ==========================================================================

  logic                        valid_4_r;
  smp_tag_t                    tag_4_r;
  logic signed [RFFT_IN_W-1:0] out_4_r   [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_4_r <= tag_3_r;
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [ROUNDED_W-1:0] rounded;
        rounded = floor_3_r[comp] + ROUNDED_W'(up_3_r[comp]);
        if (rounded > OUT_MAX) out_4_r[comp] <= RFFT_IN_W'(OUT_MAX);
        else if (rounded < OUT_MIN) out_4_r[comp] <= RFFT_IN_W'(OUT_MIN);
        else out_4_r[comp] <= RFFT_IN_W'(rounded);
      end
    end
  end

  // ==========================================================================
  // Valid chain
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
    end else if (i_advance) begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
    end
  end

  assign o_valid = valid_4_r;
  assign o_re    = out_4_r[0];
  assign o_im    = out_4_r[1];
  assign o_tag   = tag_4_r;

endmodule
