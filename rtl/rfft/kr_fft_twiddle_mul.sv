// ============================================================================
// kr_fft_twiddle_mul.sv : twiddle lookup and complex multiply
// ============================================================================

module kr_fft_twiddle_mul
  import kr_pkg::*;
#(
    parameter int USER_W     = 1,
    parameter int TW_INDEX_W = 11
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_run,
    input  logic                         i_active,
    input  logic                         i_valid,
    input  logic signed [     FFT_W-1:0] i_re,
    input  logic signed [     FFT_W-1:0] i_im,
    input  logic        [    USER_W-1:0] i_user,
    input  logic        [TW_INDEX_W-1:0] i_tw_index,
    output logic                         o_valid,
    output logic signed [     FFT_W-1:0] o_re,
    output logic signed [     FFT_W-1:0] o_im,
    output logic        [    USER_W-1:0] o_user,
    output logic                         o_busy
);

  localparam int DOT_LATENCY = 6;
  localparam int LATENCY = DOT_LATENCY + 1;
  localparam int ROM_INDEX_W = TW_INDEX_W - 2;

  // ==========================================================================
  // Valid, user and bypass data
  // ==========================================================================

  logic [LATENCY-1:0] valid_r;
  logic signed [FFT_W-1:0] pass_re_r[LATENCY-1];
  logic signed [FFT_W-1:0] pass_im_r[LATENCY-1];
  logic [USER_W-1:0] user_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_run) begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      pass_re_r[0] <= i_re;
      pass_im_r[0] <= i_im;
      user_r[0]    <= i_user;
      for (int i = 1; i < LATENCY - 1; i++) begin
        pass_re_r[i] <= pass_re_r[i-1];
        pass_im_r[i] <= pass_im_r[i-1];
      end
      for (int i = 1; i < LATENCY; i++) begin
        user_r[i] <= user_r[i-1];
      end
    end
  end

  // ==========================================================================
  // Twiddle lookup and quadrant rotation
  // ==========================================================================

  logic signed [TWIDDLE_W-1:0] rom_cos;
  logic signed [TWIDDLE_W-1:0] rom_sin;
  logic signed [TWIDDLE_W-1:0] base_cos_r;
  logic signed [TWIDDLE_W-1:0] base_sin_r;
  logic [1:0] quadrant_r;
  logic signed [TWIDDLE_W-1:0] tw_re_r;
  logic signed [TWIDDLE_W-1:0] tw_im_r;

  // The index arrives a cycle ahead of its sample, so the table output
  // register lines up with the sample's input register.
  kr_fft_twiddle_rom u_rom (
      .i_index(i_tw_index[ROM_INDEX_W-1:0]),
      .o_cos  (rom_cos),
      .o_sin  (rom_sin)
  );

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      base_cos_r <= rom_cos;
      base_sin_r <= rom_sin;
      quadrant_r <= i_tw_index[TW_INDEX_W-1:ROM_INDEX_W];
    end
  end

  // Table entries are within +/-131071, so the negations are exact
  always_ff @(posedge i_clk) begin
    if (i_run) begin
      unique case (quadrant_r)
        2'd0: begin
          tw_re_r <= base_cos_r;
          tw_im_r <= base_sin_r;
        end
        2'd1: begin
          tw_re_r <= base_sin_r;
          tw_im_r <= -base_cos_r;
        end
        2'd2: begin
          tw_re_r <= -base_cos_r;
          tw_im_r <= -base_sin_r;
        end
        default: begin
          tw_re_r <= -base_sin_r;
          tw_im_r <= base_cos_r;
        end
      endcase
    end
  end

  // ==========================================================================
  // Bypass select
  // ==========================================================================

  // The size changes only while the multiplier is empty, so a registered copy
  // of the bypass select is exact. The bypass is taken into the product
  // register, which keeps the select off the next butterfly's add.
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= i_active;
    end
  end

  // ==========================================================================
  // Complex multiply
  // ==========================================================================

  logic signed [FFT_W-1:0] product_re;
  logic signed [FFT_W-1:0] product_im;

  kr_fft_dot2 #(
      .SUBTRACT(1'b1)
  ) u_dot_re (
      .i_clk   (i_clk),
      .i_run   (i_run),
      .i_x1    (pass_re_r[0]),
      .i_y1    (tw_re_r),
      .i_x2    (pass_im_r[0]),
      .i_y2    (tw_im_r),
      .i_bypass(!active_r),
      .i_pass  (pass_re_r[LATENCY-2]),
      .o_result(product_re)
  );

  kr_fft_dot2 #(
      .SUBTRACT(1'b0)
  ) u_dot_im (
      .i_clk   (i_clk),
      .i_run   (i_run),
      .i_x1    (pass_re_r[0]),
      .i_y1    (tw_im_r),
      .i_x2    (pass_im_r[0]),
      .i_y2    (tw_re_r),
      .i_bypass(!active_r),
      .i_pass  (pass_im_r[LATENCY-2]),
      .o_result(product_im)
  );

  assign o_valid = valid_r[LATENCY-1];
  assign o_re    = product_re;
  assign o_im    = product_im;
  assign o_user  = user_r[LATENCY-1];
  assign o_busy  = |valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Exponents stay below three quarters of the circle
  a_active_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |valid_r |-> active_r == i_active);
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_active |-> quadrant_r != 2'd3);
`endif

endmodule
