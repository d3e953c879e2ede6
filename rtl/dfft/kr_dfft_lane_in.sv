// ============================================================================
// kr_dfft_lane_in.sv : lane FIFO, exponent alignment and Doppler window
// ============================================================================

module kr_dfft_lane_in
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int LANE_DEPTH = 256,
    parameter int BEAT_W     = AXI_DATA_W + BEAT_SAMPLES * EXP_W + WIN_W + 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Flush length, Nd x lane channels
    input  logic        [           JOB_LEN_W-1:0] i_flush_len,
    // Beats from the reader
    input  logic                                   i_beat_valid,
    input  logic        [              BEAT_W-1:0] i_beat,
    output logic        [$clog2(LANE_DEPTH+1)-1:0] o_count,
    // Samples to the SDF core
    output logic                                   o_valid,
    input  logic                                   i_ready,
    output logic signed [               FFT_W-1:0] o_re,
    output logic signed [               FFT_W-1:0] o_im,
    output logic                                   o_flush
);

  localparam int ALIGN_W = 22;
  localparam int SUM_W = 27;
  localparam int SPLIT_W = ALIGN_W / 2;
  localparam int LOW_W = SPLIT_W + WIN_W;
  localparam int HIGH_W = ALIGN_W - SPLIT_W + WIN_W;
  localparam int LEFT_MAX = 6;
  localparam int WIN_HALF = WIN_W / 2;
  localparam int PART_W = SPLIT_W + WIN_HALF;

  // ==========================================================================
  // Lane FIFO and serializer
  // ==========================================================================

  logic              fifo_valid;
  logic              fifo_ready;
  logic [BEAT_W-1:0] fifo_data;
  logic              fifo_in_ready;

  kr_fifo #(
      .DEPTH(LANE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(fifo_in_ready),
      .i_data (i_beat),
      .o_valid(fifo_valid),
      .i_ready(fifo_ready),
      .o_data (fifo_data),
      .o_count(o_count)
  );

  logic                               advance;
  logic                               out_valid_r;
  logic                               beat_valid_r;
  logic [  AXI_DATA_W-1:0]            beat_data_r;
  logic [BEAT_SAMPLES-1:0][EXP_W-1:0] beat_shift_r;
  logic [       WIN_W-1:0]            beat_win_r;
  logic                               beat_last_r;
  logic [  BEAT_SEL_W-1:0]            sel_r;

  // The whole pipeline moves when its output register can take a sample
  assign advance    = !out_valid_r || i_ready;
  assign fifo_ready = advance && (!beat_valid_r || (sel_r == '1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      sel_r        <= '0;
    end else if (advance) begin
      if (!beat_valid_r || sel_r == '1) begin
        beat_valid_r <= fifo_valid;
        sel_r        <= '0;
      end else begin
        sel_r <= sel_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_ready && fifo_valid) begin
      {beat_data_r, beat_shift_r, beat_win_r, beat_last_r} <= fifo_data;
    end
  end

  logic signed [SAMPLE_W-1:0] in_re;
  logic signed [SAMPLE_W-1:0] in_im;
  logic        [   EXP_W-1:0] in_shift;
  logic                       in_last;

  assign in_re    = beat_data_r[32*sel_r+:SAMPLE_W];
  assign in_im    = beat_data_r[32*sel_r+SAMPLE_W+:SAMPLE_W];
  assign in_shift = beat_shift_r[sel_r];
  assign in_last  = beat_last_r && (sel_r == '1);

  // ==========================================================================
  // Exponent alignment
  // ==========================================================================

  // The select stage picks the sample and forms the rounding bias of a right
  // shift, stage 1 adds the bias and stage 2 shifts
  logic                       s_valid_r;
  logic                       s_last_r;
  logic                       s_left_r;
  logic        [   EXP_W-1:0] s_amount_r;
  logic signed [SAMPLE_W-1:0] s_re_r;
  logic signed [SAMPLE_W-1:0] s_im_r;
  logic signed [   SUM_W-1:0] s_re_bias_r;
  logic signed [   SUM_W-1:0] s_im_bias_r;
  logic        [   WIN_W-1:0] s_win_r;

  // Convergent rounding bias, half an output step less one when the kept
  // bit is even
  function automatic logic signed [SUM_W-1:0] round_bias(input logic signed [SAMPLE_W-1:0] value,
                                                         input logic [EXP_W-1:0] amount);
    logic signed [SUM_W-1:0] wide;
    logic        [SUM_W-1:0] half;
    logic        [SUM_W-1:0] below_half;
    wide       = SUM_W'(value);
    half       = SUM_W'(1) << (amount - 1'b1);
    below_half = ~({SUM_W{1'b1}} << (amount - 1'b1));
    return $signed(wide[amount] ? half : below_half);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (advance) begin
      s_valid_r <= beat_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s_last_r <= in_last;
      s_win_r  <= beat_win_r;
      s_re_r   <= in_re;
      s_im_r   <= in_im;
      if (in_shift <= EXP_W'(LEFT_MAX)) begin
        s_left_r    <= 1'b1;
        s_amount_r  <= EXP_W'(LEFT_MAX) - in_shift;
        s_re_bias_r <= '0;
        s_im_bias_r <= '0;
      end else begin
        s_left_r    <= 1'b0;
        s_amount_r  <= in_shift - EXP_W'(LEFT_MAX);
        s_re_bias_r <= round_bias(in_re, in_shift - EXP_W'(LEFT_MAX));
        s_im_bias_r <= round_bias(in_im, in_shift - EXP_W'(LEFT_MAX));
      end
    end
  end

  logic                    a1_valid_r;
  logic                    a1_last_r;
  logic                    a1_left_r;
  logic        [EXP_W-1:0] a1_amount_r;
  logic signed [SUM_W-1:0] a1_re_r;
  logic signed [SUM_W-1:0] a1_im_r;
  logic        [WIN_W-1:0] a1_win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
    end else if (advance) begin
      a1_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      a1_last_r   <= s_last_r;
      a1_win_r    <= s_win_r;
      a1_left_r   <= s_left_r;
      a1_amount_r <= s_amount_r;
      a1_re_r     <= SUM_W'(s_re_r) + s_re_bias_r;
      a1_im_r     <= SUM_W'(s_im_r) + s_im_bias_r;
    end
  end

  logic                      a2_valid_r;
  logic                      a2_last_r;
  logic signed [ALIGN_W-1:0] a2_re_r;
  logic signed [ALIGN_W-1:0] a2_im_r;
  logic        [  WIN_W-1:0] a2_win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a2_valid_r <= 1'b0;
    end else if (advance) begin
      a2_valid_r <= a1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      a2_last_r <= a1_last_r;
      a2_win_r  <= a1_win_r;
      if (a1_left_r) begin
        a2_re_r <= ALIGN_W'(a1_re_r <<< a1_amount_r);
        a2_im_r <= ALIGN_W'(a1_im_r <<< a1_amount_r);
      end else begin
        a2_re_r <= ALIGN_W'(a1_re_r >>> a1_amount_r);
        a2_im_r <= ALIGN_W'(a1_im_r >>> a1_amount_r);
      end
    end
  end

  // ==========================================================================
  // Window multiply
  // ==========================================================================

  // The 22 x 18 product is formed from four partial products of at most
  // 11 x 9, from the signed upper and unsigned lower half of the sample
  logic        [        SPLIT_W-1:0] a2_re_low;
  logic        [        SPLIT_W-1:0] a2_im_low;
  logic signed [ALIGN_W-SPLIT_W-1:0] a2_re_high;
  logic signed [ALIGN_W-SPLIT_W-1:0] a2_im_high;
  logic        [       WIN_HALF-1:0] a2_win_low;
  logic        [       WIN_HALF-1:0] a2_win_high;

  assign a2_re_low   = a2_re_r[SPLIT_W-1:0];
  assign a2_im_low   = a2_im_r[SPLIT_W-1:0];
  assign a2_re_high  = a2_re_r[ALIGN_W-1:SPLIT_W];
  assign a2_im_high  = a2_im_r[ALIGN_W-1:SPLIT_W];
  assign a2_win_low  = a2_win_r[WIN_HALF-1:0];
  assign a2_win_high = a2_win_r[WIN_W-1:WIN_HALF];

  logic                     w1_valid_r;
  logic                     w1_last_r;
  logic        [PART_W-1:0] w1_re_low_low_r;
  logic        [PART_W-1:0] w1_re_low_high_r;
  logic signed [PART_W-1:0] w1_re_high_low_r;
  logic signed [PART_W-1:0] w1_re_high_high_r;
  logic        [PART_W-1:0] w1_im_low_low_r;
  logic        [PART_W-1:0] w1_im_low_high_r;
  logic signed [PART_W-1:0] w1_im_high_low_r;
  logic signed [PART_W-1:0] w1_im_high_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
    end else if (advance) begin
      w1_valid_r <= a2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      w1_last_r         <= a2_last_r;
      w1_re_low_low_r   <= a2_re_low * a2_win_low;
      w1_re_low_high_r  <= a2_re_low * a2_win_high;
      w1_re_high_low_r  <= a2_re_high * $signed({1'b0, a2_win_low});
      w1_re_high_high_r <= a2_re_high * $signed({1'b0, a2_win_high});
      w1_im_low_low_r   <= a2_im_low * a2_win_low;
      w1_im_low_high_r  <= a2_im_low * a2_win_high;
      w1_im_high_low_r  <= a2_im_high * $signed({1'b0, a2_win_low});
      w1_im_high_high_r <= a2_im_high * $signed({1'b0, a2_win_high});
    end
  end

  // Window products of each sample half
  logic                     w2_valid_r;
  logic                     w2_last_r;
  logic        [ LOW_W-1:0] w2_re_low_r;
  logic        [ LOW_W-1:0] w2_im_low_r;
  logic signed [HIGH_W-1:0] w2_re_high_r;
  logic signed [HIGH_W-1:0] w2_im_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_valid_r <= 1'b0;
    end else if (advance) begin
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      w2_last_r    <= w1_last_r;
      w2_re_low_r  <= LOW_W'(w1_re_low_low_r) + (LOW_W'(w1_re_low_high_r) << WIN_HALF);
      w2_im_low_r  <= LOW_W'(w1_im_low_low_r) + (LOW_W'(w1_im_low_high_r) << WIN_HALF);
      w2_re_high_r <= HIGH_W'(w1_re_high_low_r) + (HIGH_W'(w1_re_high_high_r) <<< WIN_HALF);
      w2_im_high_r <= HIGH_W'(w1_im_high_low_r) + (HIGH_W'(w1_im_high_high_r) <<< WIN_HALF);
    end
  end

  // Fraction bits of high x 2^11 + low, and the floor of the product over
  // 2^17 without the fraction carry
  logic                     w3_valid_r;
  logic                     w3_last_r;
  logic        [WIN_FRAC:0] w3_re_frac_r;
  logic        [WIN_FRAC:0] w3_im_frac_r;
  logic signed [ FFT_W-1:0] w3_re_top_r;
  logic signed [ FFT_W-1:0] w3_im_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w3_valid_r <= 1'b0;
    end else if (advance) begin
      w3_valid_r <= w2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      w3_last_r <= w2_last_r;
      w3_re_frac_r <= (WIN_FRAC + 1)'(w2_re_low_r[WIN_FRAC-1:0]) +
                      {1'b0, w2_re_high_r[WIN_FRAC-SPLIT_W-1:0], SPLIT_W'(0)};
      w3_im_frac_r <= (WIN_FRAC + 1)'(w2_im_low_r[WIN_FRAC-1:0]) +
                      {1'b0, w2_im_high_r[WIN_FRAC-SPLIT_W-1:0], SPLIT_W'(0)};
      w3_re_top_r  <= FFT_W'(w2_re_high_r >>> (WIN_FRAC - SPLIT_W)) + FFT_W'(w2_re_low_r >> WIN_FRAC);
      w3_im_top_r  <= FFT_W'(w2_im_high_r >>> (WIN_FRAC - SPLIT_W)) + FFT_W'(w2_im_low_r >> WIN_FRAC);
    end
  end

  // Fraction carry and convergent rounding in one add, which never leaves
  // 24 bits
  function automatic logic signed [FFT_W-1:0] round_up(input logic signed [FFT_W-1:0] top,
                                                       input logic [WIN_FRAC:0] frac);
    logic [WIN_FRAC-1:0] half;
    logic                carry;
    logic                odd;
    logic                up;
    half  = WIN_FRAC'(1) << (WIN_FRAC - 1);
    carry = frac[WIN_FRAC];
    odd   = top[0] ^ carry;
    up    = (frac[WIN_FRAC-1:0] > half) || (frac[WIN_FRAC-1:0] == half && odd);
    return top + FFT_W'(2'(carry) + 2'(up));
  endfunction

  logic                    out_last_r;
  logic signed [FFT_W-1:0] out_re_r;
  logic signed [FFT_W-1:0] out_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= w3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_last_r <= w3_last_r;
      out_re_r   <= round_up(w3_re_top_r, w3_re_frac_r);
      out_im_r   <= round_up(w3_im_top_r, w3_im_frac_r);
    end
  end

  // ==========================================================================
  // Flush after the frame's last sample
  // ==========================================================================

  logic                 flush_r;
  logic [JOB_LEN_W-1:0] flush_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r       <= 1'b0;
      flush_count_r <= '0;
    end else if (flush_r) begin
      if (i_ready) begin
        flush_count_r <= flush_count_r + 1'b1;
        if (flush_count_r == i_flush_len - 1'b1) flush_r <= 1'b0;
      end
    end else if (out_valid_r && i_ready && out_last_r) begin
      flush_r       <= 1'b1;
      flush_count_r <= '0;
    end
  end

  assign o_valid = out_valid_r || flush_r;
  assign o_re    = flush_r ? '0 : out_re_r;
  assign o_im    = flush_r ? '0 : out_im_r;
  assign o_flush = flush_r;

  // Assertions
`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> fifo_in_ready);
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !out_valid_r);
`endif

endmodule
