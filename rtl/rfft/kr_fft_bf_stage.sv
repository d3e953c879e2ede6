// ============================================================================
// kr_fft_bf_stage.sv : one SDF butterfly stage with its delay memory
// ============================================================================

module kr_fft_bf_stage
  import kr_pkg::*;
#(
    parameter int SPAN_LOG2  = 0,
    parameter int LOG2_TOTAL = 14,
    parameter int UNSCALED   = 3,
    parameter int USER_W     = 1,
    parameter int TW_INDEX_W = 11,
    parameter int WORD_W     = 2 * (FFT_W + 1) + USER_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_run,
    input  logic                          i_restart,
    input  logic        [LOG2_SIZE_W-1:0] i_log2_n,
    input  logic        [  LOG2_CH_W-1:0] i_log2_ch,
    input  logic                          i_valid,
    input  logic signed [      FFT_W-1:0] i_re,
    input  logic signed [      FFT_W-1:0] i_im,
    input  logic        [     USER_W-1:0] i_user,
    output logic                          o_valid,
    output logic signed [      FFT_W-1:0] o_re,
    output logic signed [      FFT_W-1:0] o_im,
    output logic        [     USER_W-1:0] o_user,
    output logic        [ TW_INDEX_W-1:0] o_tw_index,
    output logic                          o_busy,
    // Delay memory, placed in the core
    output logic                          o_mem_en,
    output logic        [ LOG2_TOTAL-1:0] o_mem_wr_addr,
    output logic        [     WORD_W-1:0] o_mem_wr_data,
    output logic                          o_mem_rd_load,
    output logic        [ LOG2_TOTAL-1:0] o_mem_rd_next,
    input  logic        [     WORD_W-1:0] i_mem_rd_data
);

  localparam int RAW_W = FFT_W + 1;
  localparam int POS_W = LOG2_TOTAL;
  localparam bit IS_BF2 = (SPAN_LOG2 % 2) == 0;
  localparam bit HAS_TWIDDLE = IS_BF2 && (SPAN_LOG2 >= 2);
  localparam int Q_W = (SPAN_LOG2 > 0) ? SPAN_LOG2 : 1;
  localparam int EXPONENT_W = SPAN_LOG2 + 2;
  localparam int DELAY_LOG2_W = LOG2_SIZE_W + 1;

  // ==========================================================================
  // Stage mode
  // ==========================================================================

  logic                    active_r;
  logic                    partner_r;
  logic                    scaled_r;
  logic [DELAY_LOG2_W-1:0] delay_log2_r;
  logic [       POS_W-1:0] delay_mask_r;
  logic [       POS_W-1:0] half_bit_r;
  logic [DELAY_LOG2_W-1:0] new_delay_log2;
  logic [       POS_W-1:0] new_delay_mask;
  logic [       POS_W-1:0] new_half_bit;
  logic [       POS_W-1:0] preset;
  logic                    new_partner;

  assign new_delay_log2 = 5'(SPAN_LOG2) + 5'(i_log2_ch);
  assign new_delay_mask = POS_W'((32'd1 << new_delay_log2) - 32'd1);
  assign new_half_bit = POS_W'(32'd1 << new_delay_log2);
  assign new_partner = IS_BF2 && (i_log2_n > 4'(SPAN_LOG2 + 1));

  // The first input after a restart is block position -(N - 2L) x C, so each
  // stage starts its own sub-block on its first input.
  assign preset = POS_W'((32'd1 << (new_delay_log2 + 5'd1)) -
                         (32'd1 << (5'(i_log2_n) + 5'(i_log2_ch))));

  // The sizes hold still between restarts. Each stage keeps its own decoded
  // copy, taken in the restart cycle, to keep the size registers of the core
  // off its address and butterfly paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      partner_r    <= 1'b0;
      scaled_r     <= 1'b0;
      delay_log2_r <= '0;
      delay_mask_r <= '0;
      half_bit_r   <= '0;
    end else if (i_restart) begin
      active_r     <= i_log2_n > 4'(SPAN_LOG2);
      partner_r    <= new_partner;
      scaled_r     <= 5'(i_log2_n) > 5'(SPAN_LOG2 + UNSCALED);
      delay_log2_r <= new_delay_log2;
      delay_mask_r <= new_delay_mask;
      half_bit_r   <= new_half_bit;
    end
  end

  // ==========================================================================
  // Position and delay memory
  // ==========================================================================

  logic                     step;
  logic        [ POS_W-1:0] pos_r;
  logic        [ POS_W-1:0] pos_next;
  logic        [       1:0] pos_shifted_r;
  logic        [       1:0] preset_shifted;
  logic        [       1:0] next_shifted;
  logic                     second_half;
  logic                     rotate_r;
  logic        [WORD_W-1:0] write_word;
  logic        [WORD_W-1:0] read_word;
  logic signed [ RAW_W-1:0] held_re;
  logic signed [ RAW_W-1:0] held_im;
  logic        [USER_W-1:0] held_user;

  assign step           = i_run && i_valid && active_r;
  assign pos_next       = pos_r + POS_W'(1);
  assign second_half    = pos_shifted_r[0];
  assign preset_shifted = {|(preset & (new_half_bit << 1)), |(preset & new_half_bit)};
  assign next_shifted   = {|(pos_next & (half_bit_r << 1)), |(pos_next & half_bit_r)};

  // The two position bits at the delay are taken through a one-hot mask and
  // registered with the position, which keeps both the shifter and the mask
  // off the butterfly add. The -j rotation of the last quarter is decoded
  // from them a step ahead, so the add sees its select straight from a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r         <= '0;
      pos_shifted_r <= '0;
      rotate_r      <= 1'b0;
    end else if (i_restart) begin
      pos_r         <= preset;
      pos_shifted_r <= preset_shifted;
      rotate_r      <= new_partner && (&preset_shifted);
    end else if (step) begin
      pos_r         <= pos_next;
      pos_shifted_r <= next_shifted;
      rotate_r      <= partner_r && (&next_shifted);
    end
  end

  // Read two steps ahead and register the RAM output on the next step, so the
  // RAM read and the butterfly add sit in separate cycles. The core registers
  // both RAM ports, so it is given the read address of the next step, and a
  // word lands a cycle after its own step. A delay of at least four words
  // keeps every read clear of a pending write.
  assign o_mem_en = step;
  assign o_mem_wr_addr = pos_r & delay_mask_r;
  assign o_mem_wr_data = write_word;
  assign o_mem_rd_load = i_restart || step;
  assign o_mem_rd_next = i_restart ? ((preset + POS_W'(2)) & new_delay_mask) :
                                     ((pos_r + POS_W'(3)) & delay_mask_r);

  if (SPAN_LOG2 == 0) begin : g_short
    logic              bypass;
    logic [WORD_W-1:0] write_word_r;

    // A two-word delay cannot go through the RAM, because the read would meet
    // the write of the same word. It runs through two registers instead.
    assign bypass = delay_log2_r == 5'd1;

    always_ff @(posedge i_clk) begin
      if (step) begin
        write_word_r <= write_word;
        read_word    <= bypass ? write_word_r : i_mem_rd_data;
      end
    end
  end else begin : g_long
    always_ff @(posedge i_clk) begin
      if (step) read_word <= i_mem_rd_data;
    end
  end

  assign held_re   = read_word[WORD_W-1-:RAW_W];
  assign held_im   = read_word[WORD_W-1-RAW_W-:RAW_W];
  assign held_user = read_word[USER_W-1:0];

  // ==========================================================================
  // Butterfly
  // ==========================================================================

  logic signed [RAW_W-1:0] in_re;
  logic signed [RAW_W-1:0] in_im;
  logic signed [RAW_W-1:0] sum_re;
  logic signed [RAW_W-1:0] sum_im;
  logic signed [RAW_W-1:0] diff_re;
  logic signed [RAW_W-1:0] diff_im;

  assign in_re = RAW_W'(i_re);
  assign in_im = RAW_W'(i_im);

  // Multiply by -j: (re, im) becomes (im, -re)
  always_comb begin
    if (rotate_r) begin
      sum_re  = held_re + in_im;
      sum_im  = held_im - in_re;
      diff_re = held_re - in_im;
      diff_im = held_im + in_re;
    end else begin
      sum_re  = held_re + in_re;
      sum_im  = held_im + in_im;
      diff_re = held_re - in_re;
      diff_im = held_im - in_im;
    end
  end

  always_comb begin
    if (second_half) begin
      write_word = {diff_re, diff_im, i_user};
    end else begin
      write_word = {in_re, in_im, i_user};
    end
  end

  // ==========================================================================
  // Twiddle index of the output sample
  // ==========================================================================

  logic [TW_INDEX_W-1:0] tw_index;

  if (HAS_TWIDDLE) begin : g_index
    logic [       Q_W-1:0] q;
    logic [           1:0] quarter;
    logic [           1:0] factor;
    logic [EXPONENT_W-1:0] exponent;
    logic [ LOG2_CH_W-1:0] log2_ch_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        log2_ch_r <= '0;
      end else if (i_restart) begin
        log2_ch_r <= i_log2_ch;
      end
    end

    // The output leaves one delay behind the input, so its quarter is one less
    assign q = Q_W'(pos_r >> log2_ch_r);
    assign quarter = pos_shifted_r - 2'd1;
    assign factor = {quarter[0], quarter[1] && partner_r};
    assign exponent = (factor[0] ? EXPONENT_W'(q) : '0) + (factor[1] ? EXPONENT_W'({q, 1'b0}) : '0);

    if (SPAN_LOG2 <= 9) begin : g_up
      assign tw_index = TW_INDEX_W'(exponent) << (9 - SPAN_LOG2);
    end else begin : g_down
      assign tw_index = TW_INDEX_W'(exponent >> 1);
    end
  end else begin : g_no_index
    assign tw_index = '0;
  end

  // ==========================================================================
  // Butterfly register
  // ==========================================================================

  logic                         bf_valid_r;
  logic signed [     RAW_W-1:0] bf_re_r;
  logic signed [     RAW_W-1:0] bf_im_r;
  logic        [    USER_W-1:0] bf_user_r;
  logic        [TW_INDEX_W-1:0] bf_tw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bf_valid_r <= 1'b0;
    end else if (i_run) begin
      bf_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_valid) begin
      if (!active_r) begin
        bf_re_r   <= in_re;
        bf_im_r   <= in_im;
        bf_user_r <= i_user;
      end else if (second_half) begin
        bf_re_r   <= sum_re;
        bf_im_r   <= sum_im;
        bf_user_r <= held_user;
      end else begin
        bf_re_r   <= held_re;
        bf_im_r   <= held_im;
        bf_user_r <= held_user;
      end
      bf_tw_r <= tw_index;
    end
  end

  // ==========================================================================
  // Rounding register
  // ==========================================================================

  function automatic logic signed [FFT_W-1:0] saturate(input logic signed [RAW_W:0] value);
    if (value > (RAW_W + 1)'((1 << (FFT_W - 1)) - 1)) return FFT_W'((1 << (FFT_W - 1)) - 1);
    if (value < -(RAW_W + 1)'(1 << (FFT_W - 1))) return FFT_W'(-(1 << (FFT_W - 1)));
    return FFT_W'(value);
  endfunction

  function automatic logic signed [FFT_W-1:0] reduce(input logic signed [RAW_W-1:0] value,
                                                     input logic halve);
    logic signed [RAW_W:0] rounded;
    rounded = (RAW_W + 1)'(value) + (RAW_W + 1)'({1'b0, value[1]});
    if (halve) return saturate(rounded >>> 1);
    return saturate((RAW_W + 1)'(value));
  endfunction

  logic rnd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rnd_valid_r <= 1'b0;
    end else if (i_run) begin
      rnd_valid_r <= bf_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && bf_valid_r) begin
      o_re   <= reduce(bf_re_r, scaled_r);
      o_im   <= reduce(bf_im_r, scaled_r);
      o_user <= bf_user_r;
    end
  end

  // The twiddle index leaves a cycle ahead of its sample, from the butterfly
  // register, so the multiplier's table lookup overlaps the rounding stage.
  assign o_tw_index = bf_tw_r;
  assign o_valid    = rnd_valid_r;
  assign o_busy     = bf_valid_r || rnd_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_delay_two_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> delay_log2_r >= 5'd1);
  a_no_step_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> !(i_run && i_valid));
  a_position_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pos_shifted_r == {|(pos_r & (half_bit_r << 1)), |(pos_r & half_bit_r)});
  a_rotate_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rotate_r == (partner_r && (&pos_shifted_r)));
`endif

endmodule
