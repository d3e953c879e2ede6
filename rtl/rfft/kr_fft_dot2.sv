// ============================================================================
// kr_fft_dot2.sv : rounded two-term product sum from 18x18 multiplies
// ============================================================================

module kr_fft_dot2
  import kr_pkg::*;
#(
    parameter bit SUBTRACT = 1'b0
) (
    input  logic                        i_clk,
    input  logic                        i_run,
    input  logic signed [    FFT_W-1:0] i_x1,
    input  logic signed [TWIDDLE_W-1:0] i_y1,
    input  logic signed [    FFT_W-1:0] i_x2,
    input  logic signed [TWIDDLE_W-1:0] i_y2,
    // Value taken instead of the result when the multiplier is bypassed
    input  logic                        i_bypass,
    input  logic signed [    FFT_W-1:0] i_pass,
    output logic signed [    FFT_W-1:0] o_result
);

  // Each data word is split into an 18-bit signed high part and a 6-bit
  // unsigned low part, and the twiddle into a signed upper and an unsigned
  // lower 9 bits. The high part is split again into 9-bit halves, so that no
  // product is wider than 10x10 bits. The flow maps carry chains as ripples,
  // and an 18x10 product with its chain left too little of the cycle.
  localparam int LOW_W = FFT_W - TWIDDLE_W;
  localparam int Y_LOW_W = TWIDDLE_W / 2;
  localparam int Y_HIGH_W = TWIDDLE_W - Y_LOW_W;
  localparam int X_LOW_W = TWIDDLE_W / 2;
  localparam int X_HIGH_W = TWIDDLE_W - X_LOW_W;
  localparam int HIGH_PART_W = TWIDDLE_W + Y_HIGH_W;
  localparam int LOW_PART_W = TWIDDLE_W + Y_LOW_W + 1;
  localparam int WIDE_W = 2 * TWIDDLE_W;
  localparam int NARROW_W = TWIDDLE_W + LOW_W + 1;
  localparam int SPLIT = 22;
  localparam int HIGH_W = WIDE_W - SPLIT;
  localparam int FRAC = TWIDDLE_W - 1;
  localparam int MID_W = 31;
  localparam int RESULT_W = 27;

  // ==========================================================================
  // Operand split
  // ==========================================================================

  logic signed [TWIDDLE_W-1:0] x1_high;
  logic signed [TWIDDLE_W-1:0] x2_high;
  logic signed [ X_HIGH_W-1:0] x1_hh;
  logic signed [ X_HIGH_W-1:0] x2_hh;
  logic signed [    X_LOW_W:0] x1_hl;
  logic signed [    X_LOW_W:0] x2_hl;
  logic signed [      LOW_W:0] x1_low;
  logic signed [      LOW_W:0] x2_low;
  logic signed [ Y_HIGH_W-1:0] y1_high;
  logic signed [ Y_HIGH_W-1:0] y2_high;
  logic signed [    Y_LOW_W:0] y1_low;
  logic signed [    Y_LOW_W:0] y2_low;

  assign x1_high = TWIDDLE_W'(i_x1 >>> LOW_W);
  assign x2_high = TWIDDLE_W'(i_x2 >>> LOW_W);
  assign x1_hh   = X_HIGH_W'(x1_high >>> X_LOW_W);
  assign x2_hh   = X_HIGH_W'(x2_high >>> X_LOW_W);
  assign x1_hl   = {1'b0, x1_high[X_LOW_W-1:0]};
  assign x2_hl   = {1'b0, x2_high[X_LOW_W-1:0]};
  assign x1_low  = {1'b0, i_x1[LOW_W-1:0]};
  assign x2_low  = {1'b0, i_x2[LOW_W-1:0]};
  assign y1_high = Y_HIGH_W'(i_y1 >>> Y_LOW_W);
  assign y2_high = Y_HIGH_W'(i_y2 >>> Y_LOW_W);
  assign y1_low  = {1'b0, i_y1[Y_LOW_W-1:0]};
  assign y2_low  = {1'b0, i_y2[Y_LOW_W-1:0]};

  // ==========================================================================
  // Small products
  // ==========================================================================

  localparam int SMALL_W = X_LOW_W + Y_LOW_W + 2;

  // Index 0 holds the first term and index 1 the second
  logic signed [SMALL_W-1:0] high_high_r  [2];
  logic signed [SMALL_W-1:0] high_low_r   [2];
  logic signed [SMALL_W-1:0] low_high_r   [2];
  logic signed [SMALL_W-1:0] low_low_r    [2];
  logic signed [SMALL_W-1:0] narrow_high_r[2];
  logic signed [SMALL_W-1:0] narrow_low_r [2];

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      high_high_r[0]   <= SMALL_W'(x1_hh) * SMALL_W'(y1_high);
      high_low_r[0]    <= SMALL_W'(x1_hl) * SMALL_W'(y1_high);
      low_high_r[0]    <= SMALL_W'(x1_hh) * SMALL_W'(y1_low);
      low_low_r[0]     <= SMALL_W'(x1_hl) * SMALL_W'(y1_low);
      narrow_high_r[0] <= SMALL_W'(x1_low) * SMALL_W'(y1_high);
      narrow_low_r[0]  <= SMALL_W'(x1_low) * SMALL_W'(y1_low);
      high_high_r[1]   <= SMALL_W'(x2_hh) * SMALL_W'(y2_high);
      high_low_r[1]    <= SMALL_W'(x2_hl) * SMALL_W'(y2_high);
      low_high_r[1]    <= SMALL_W'(x2_hh) * SMALL_W'(y2_low);
      low_low_r[1]     <= SMALL_W'(x2_hl) * SMALL_W'(y2_low);
      narrow_high_r[1] <= SMALL_W'(x2_low) * SMALL_W'(y2_high);
      narrow_low_r[1]  <= SMALL_W'(x2_low) * SMALL_W'(y2_low);
    end
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  logic signed [HIGH_PART_W-1:0] part1_high_r;
  logic signed [ LOW_PART_W-1:0] part1_low_r;
  logic signed [HIGH_PART_W-1:0] part2_high_r;
  logic signed [ LOW_PART_W-1:0] part2_low_r;
  logic signed [   NARROW_W-1:0] part3_r;
  logic signed [   NARROW_W-1:0] part4_r;

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      part1_high_r <= (HIGH_PART_W'(high_high_r[0]) <<< X_LOW_W) + HIGH_PART_W'(high_low_r[0]);
      part1_low_r <= (LOW_PART_W'(low_high_r[0]) <<< X_LOW_W) + LOW_PART_W'(low_low_r[0]);
      part2_high_r <= (HIGH_PART_W'(high_high_r[1]) <<< X_LOW_W) + HIGH_PART_W'(high_low_r[1]);
      part2_low_r <= (LOW_PART_W'(low_high_r[1]) <<< X_LOW_W) + LOW_PART_W'(low_low_r[1]);
      part3_r <= (NARROW_W'(narrow_high_r[0]) <<< Y_LOW_W) + NARROW_W'(narrow_low_r[0]);
      part4_r <= (NARROW_W'(narrow_high_r[1]) <<< Y_LOW_W) + NARROW_W'(narrow_low_r[1]);
    end
  end

  // ==========================================================================
  // High products from their halves
  // ==========================================================================

  logic signed [  WIDE_W-1:0] product1_r;
  logic signed [  WIDE_W-1:0] product2_r;
  logic signed [NARROW_W-1:0] product3_r;
  logic signed [NARROW_W-1:0] product4_r;

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      product1_r <= {
        (WIDE_W - Y_LOW_W)'(part1_high_r) + (WIDE_W - Y_LOW_W)'(part1_low_r >>> Y_LOW_W),
        part1_low_r[Y_LOW_W-1:0]
      };
      product2_r <= {
        (WIDE_W - Y_LOW_W)'(part2_high_r) + (WIDE_W - Y_LOW_W)'(part2_low_r >>> Y_LOW_W),
        part2_low_r[Y_LOW_W-1:0]
      };
      product3_r <= part3_r;
      product4_r <= part4_r;
    end
  end

  // ==========================================================================
  // Low and split high sums
  // ==========================================================================

  logic signed [NARROW_W:0] low_sum_r;
  logic signed [ SPLIT+1:0] split_sum_r;
  logic signed [HIGH_W-1:0] high1_r;
  logic signed [HIGH_W-1:0] high2_r;
  logic signed [ SPLIT+1:0] split1;
  logic signed [ SPLIT+1:0] split2;

  assign split1 = (SPLIT + 2)'({1'b0, product1_r[SPLIT-1:0]});
  assign split2 = (SPLIT + 2)'({1'b0, product2_r[SPLIT-1:0]});

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      if (SUBTRACT) begin
        low_sum_r   <= (NARROW_W + 1)'(product3_r) - (NARROW_W + 1)'(product4_r);
        split_sum_r <= split1 - split2;
      end else begin
        low_sum_r   <= (NARROW_W + 1)'(product3_r) + (NARROW_W + 1)'(product4_r);
        split_sum_r <= split1 + split2;
      end
      high1_r <= HIGH_W'(product1_r >>> SPLIT);
      high2_r <= HIGH_W'(product2_r >>> SPLIT);
    end
  end

  // ==========================================================================
  // Middle word and high difference
  // ==========================================================================

  logic signed [      MID_W-1:0] mid_r;
  logic signed [       HIGH_W:0] high_sum_r;
  logic signed [MID_W-LOW_W-1:0] mid_upper;

  assign mid_upper = (MID_W - LOW_W)'(split_sum_r) + (MID_W - LOW_W)'(low_sum_r >>> LOW_W);

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      mid_r <= {mid_upper, low_sum_r[LOW_W-1:0]};
      if (SUBTRACT) begin
        high_sum_r <= (HIGH_W + 1)'(high1_r) - (HIGH_W + 1)'(high2_r);
      end else begin
        high_sum_r <= (HIGH_W + 1)'(high1_r) + (HIGH_W + 1)'(high2_r);
      end
    end
  end

  // ==========================================================================
  // Convergent rounding and saturation
  // ==========================================================================

  // The value is high_sum x 2^28 + mid. Bits below 17 only decide the carry
  // of the rounding, half to even.
  logic                       round_up;
  logic signed [RESULT_W-1:0] rounded;

  assign round_up = mid_r[FRAC-1] && (mid_r[FRAC] || (mid_r[FRAC-2:0] != '0));
  assign rounded = (RESULT_W'(high_sum_r) <<< (SPLIT + LOW_W - FRAC)) +
                   RESULT_W'(mid_r >>> FRAC) + RESULT_W'({1'b0, round_up});

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      if (i_bypass) begin
        o_result <= i_pass;
      end else if (rounded > RESULT_W'((1 << (FFT_W - 1)) - 1)) begin
        o_result <= FFT_W'((1 << (FFT_W - 1)) - 1);
      end else if (rounded < -RESULT_W'(1 << (FFT_W - 1))) begin
        o_result <= FFT_W'(-(1 << (FFT_W - 1)));
      end else begin
        o_result <= FFT_W'(rounded);
      end
    end
  end

endmodule
