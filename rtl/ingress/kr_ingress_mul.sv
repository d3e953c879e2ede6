// ============================================================================
// kr_ingress_mul.sv : sliced multiply with convergent rounding decision
// ============================================================================

module kr_ingress_mul #(
    parameter int NCOMP     = 2,
    parameter int Y_W       = 17,
    parameter int COEF_W    = 18,
    parameter int ROUND     = 13,
    parameter int PRODUCT_W = Y_W + COEF_W,
    parameter int FLOOR_W   = PRODUCT_W - ROUND
) (
    input  logic                      i_clk,
    input  logic                      i_advance,
    input  logic signed [    Y_W-1:0] i_y      [NCOMP],
    input  logic        [ COEF_W-1:0] i_coef,
    output logic signed [FLOOR_W-1:0] o_floor  [NCOMP],
    output logic                      o_up     [NCOMP]
);

  localparam int SLICE_W = 6;
  localparam int LOW_W = 2 * SLICE_W;
  localparam int PARTIAL_W = Y_W + SLICE_W;
  localparam int LOW_SUM_W = PARTIAL_W + SLICE_W;
  localparam int UPPER_W = PRODUCT_W - LOW_W;
  localparam int ROUND_LSB = ROUND - LOW_W;
  localparam logic [ROUND-1:0] HALF = {1'b1, {(ROUND - 1) {1'b0}}};

  if ((COEF_W <= LOW_W) || (COEF_W > 3 * SLICE_W) || (ROUND <= LOW_W)) begin : g_size_check
    $error("kr_ingress_mul: COEF_W must take three slices and ROUND must pass the low sum");
  end

  // Coefficient slices
  logic signed [SLICE_W:0] coef_hi;
  logic signed [SLICE_W:0] coef_mid;
  logic signed [SLICE_W:0] coef_lo;

  assign coef_hi  = signed'((SLICE_W + 1)'(i_coef[COEF_W-1:LOW_W]));
  assign coef_mid = signed'({1'b0, i_coef[LOW_W-1:SLICE_W]});
  assign coef_lo  = signed'({1'b0, i_coef[SLICE_W-1:0]});

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================

  // The product is formed from 6-bit slices of the coefficient, because a
  // 9-bit slice left too little setup slack at the slow corner.
  logic signed [PARTIAL_W-1:0] high_1_r[NCOMP];
  logic signed [PARTIAL_W-1:0] mid_1_r [NCOMP];
  logic signed [PARTIAL_W-1:0] low_1_r [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int comp = 0; comp < NCOMP; comp++) begin
        high_1_r[comp] <= i_y[comp] * coef_hi;
        mid_1_r[comp]  <= i_y[comp] * coef_mid;
        low_1_r[comp]  <= i_y[comp] * coef_lo;
      end
    end
  end

  // ==========================================================================
  // Stage 2: low sum
  // ==========================================================================

  logic signed [PARTIAL_W-1:0] high_2_r[NCOMP];
  logic signed [LOW_SUM_W-1:0] low_2_r [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [PARTIAL_W-1:0] upper;
        upper = mid_1_r[comp] + (low_1_r[comp] >>> SLICE_W);
        high_2_r[comp] <= high_1_r[comp];
        low_2_r[comp]  <= {upper, low_1_r[comp][SLICE_W-1:0]};
      end
    end
  end

  // ==========================================================================
  // Stage 3: product and rounding decision
  // ==========================================================================

  // The low LOW_W bits of the product are those of the low sum, so the
  // decision waits only for the lowest bits of the final add.
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [UPPER_W-1:0] upper;
        logic        [  ROUND-1:0] remainder;
        upper = UPPER_W'(high_2_r[comp]) + UPPER_W'(low_2_r[comp] >>> LOW_W);
        remainder = {upper[ROUND_LSB-1:0], low_2_r[comp][LOW_W-1:0]};
        o_floor[comp] <= FLOOR_W'(upper >>> ROUND_LSB);
        o_up[comp] <= (remainder > HALF) || ((remainder == HALF) && upper[ROUND_LSB]);
      end
    end
  end

endmodule
