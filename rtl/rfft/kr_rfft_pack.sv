// ============================================================================
// kr_rfft_pack.sv : pair block exponents and 16-bit packing
// ============================================================================

module kr_rfft_pack
  import kr_pkg::*;
#(
    parameter  int BIN_W   = $clog2(NR_MAX),
    localparam int CHIRP_W = $clog2(ND_MAX)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // One range bin of 16 RX, natural order
    input  logic                         i_valid,
    input  logic       [NRX*2*FFT_W-1:0] i_data,
    input  logic       [      BIN_W-1:0] i_bin,
    input  logic       [       TX_W-1:0] i_tx,
    input  logic       [    CHIRP_W-1:0] i_chirp,
    input  logic                         i_eop,
    input  logic                         i_eof,
    input  logic       [      CTX_W-1:0] i_ctx,
    // Packed words, one per cycle at most, no back-pressure
    output logic                         o_valid,
    output rbin_word_t                   o_word
);

  localparam int SMP_W = 2 * FFT_W;
  localparam int MAG_W = FFT_W - 1;
  localparam int SHIFT_W = 4;
  localparam int SUM_W = FFT_W + 1;
  localparam int NVAL = 2 * 2 * NRX;
  localparam int INDEX_W = $clog2(FFT_W);
  localparam int WORD_BIN_W = $clog2(NR_MAX);

  // Value v of a pair: index 4x + 2 x bin + part, part 0 for I and 1 for Q
  function automatic logic signed [FFT_W-1:0] pick(
      input logic [NRX*SMP_W-1:0] even, input logic [NRX*SMP_W-1:0] odd, input int index);
    logic [NRX*SMP_W-1:0] word;
    word = ((index / 2) % 2 == 0) ? even : odd;
    return word[(index/4)*SMP_W+(index%2)*FFT_W+:FFT_W];
  endfunction

  // ==========================================================================
  // Pairing
  // ==========================================================================

  logic [NRX*SMP_W-1:0] even_r;
  logic                 pair_valid;

  assign pair_valid = i_valid && i_bin[0];

  always_ff @(posedge i_clk) begin
    if (i_valid && !i_bin[0]) even_r <= i_data;
  end

  // ==========================================================================
  // Magnitude bits per RX
  // ==========================================================================

  logic                      mag_valid_r;
  logic signed [  FFT_W-1:0] mag_value_r [NVAL];
  logic        [  MAG_W-1:0] mag_r       [ NRX];
  logic        [  BIN_W-1:0] mag_bin_r;
  logic        [   TX_W-1:0] mag_tx_r;
  logic        [CHIRP_W-1:0] mag_chirp_r;
  logic                      mag_eop_r;
  logic                      mag_eof_r;
  logic        [  CTX_W-1:0] mag_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= 1'b0;
    end else begin
      mag_valid_r <= pair_valid;
    end
  end

  // Ones' complement gives the bits a value needs, less its sign bit
  always_ff @(posedge i_clk) begin
    if (pair_valid) begin
      for (int rx = 0; rx < NRX; rx++) begin
        logic [MAG_W-1:0] ones;
        ones = '0;
        for (int part = 0; part < 4; part++) begin
          logic signed [FFT_W-1:0] value;
          value = pick(even_r, i_data, 4 * rx + part);
          mag_value_r[4*rx+part] <= value;
          ones = ones | (value[MAG_W-1:0] ^ {MAG_W{value[FFT_W-1]}});
        end
        mag_r[rx] <= ones;
      end
      mag_bin_r   <= i_bin;
      mag_tx_r    <= i_tx;
      mag_chirp_r <= i_chirp;
      mag_eop_r   <= i_eop;
      mag_eof_r   <= i_eof;
      mag_ctx_r   <= i_ctx;
    end
  end

  // ==========================================================================
  // Exponent
  // ==========================================================================

  logic                      exp_valid_r;
  logic signed [  FFT_W-1:0] exp_value_r [NVAL];
  logic        [SHIFT_W-1:0] exp_r       [ NRX];
  logic        [  BIN_W-1:0] exp_bin_r;
  logic        [   TX_W-1:0] exp_tx_r;
  logic        [CHIRP_W-1:0] exp_chirp_r;
  logic                      exp_eop_r;
  logic                      exp_eof_r;
  logic        [  CTX_W-1:0] exp_ctx_r;

  function automatic logic [SHIFT_W-1:0] exponent_of(input logic [MAG_W-1:0] ones);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int bit_index = PACK_W - 1; bit_index < MAG_W; bit_index++) begin
      if (ones[bit_index]) result = SHIFT_W'(bit_index - PACK_W + 2);
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r <= 1'b0;
    end else begin
      exp_valid_r <= mag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mag_valid_r) begin
      for (int rx = 0; rx < NRX; rx++) begin
        exp_r[rx] <= exponent_of(mag_r[rx]);
      end
      exp_value_r <= mag_value_r;
      exp_bin_r   <= mag_bin_r;
      exp_tx_r    <= mag_tx_r;
      exp_chirp_r <= mag_chirp_r;
      exp_eop_r   <= mag_eop_r;
      exp_eof_r   <= mag_eof_r;
      exp_ctx_r   <= mag_ctx_r;
    end
  end

  // ==========================================================================
  // Rounding bias
  // ==========================================================================

  logic                      sum_valid_r;
  logic signed [  SUM_W-1:0] sum_r       [NVAL];
  logic        [SHIFT_W-1:0] sum_exp_r   [ NRX];
  logic        [  BIN_W-1:0] sum_bin_r;
  logic        [   TX_W-1:0] sum_tx_r;
  logic        [CHIRP_W-1:0] sum_chirp_r;
  logic                      sum_eop_r;
  logic                      sum_eof_r;
  logic        [  CTX_W-1:0] sum_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= exp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exp_valid_r) begin
      for (int index = 0; index < NVAL; index++) begin
        logic [SHIFT_W-1:0] shift;
        logic [  SUM_W-1:0] mask;
        logic               kept_lsb;
        shift = exp_r[index/4];
        if (shift == '0) begin
          mask    = '0;
          kept_lsb = 1'b0;
        end else begin
          mask    = ~({SUM_W{1'b1}} << (shift - SHIFT_W'(1)));
          kept_lsb = exp_value_r[index][INDEX_W'(shift)];
        end
        sum_r[index] <= SUM_W'(exp_value_r[index]) + mask + SUM_W'(kept_lsb);
      end
      sum_exp_r   <= exp_r;
      sum_bin_r   <= exp_bin_r;
      sum_tx_r    <= exp_tx_r;
      sum_chirp_r <= exp_chirp_r;
      sum_eop_r   <= exp_eop_r;
      sum_eof_r   <= exp_eof_r;
      sum_ctx_r   <= exp_ctx_r;
    end
  end

  // ==========================================================================
  // Shift, saturate and serialise the pair
  // ==========================================================================

  function automatic logic [PACK_W-1:0] shrink(input logic signed [SUM_W-1:0] sum,
                                               input logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W-1:0] shifted;
    shifted = sum >>> shift;
    if (shifted > SUM_W'((1 << (PACK_W - 1)) - 1)) return PACK_W'((1 << (PACK_W - 1)) - 1);
    if (shifted < -SUM_W'(1 << (PACK_W - 1))) return PACK_W'(-(1 << (PACK_W - 1)));
    return PACK_W'(shifted);
  endfunction

  rbin_word_t even_word;
  rbin_word_t odd_word;
  rbin_word_t hold_word_r;
  logic       hold_valid_r;
  logic       out_valid_r;

  always_comb begin
    even_word = '0;
    odd_word  = '0;
    for (int rx = 0; rx < NRX; rx++) begin
      even_word.rexp[rx] = EXP_W'(sum_exp_r[rx]);
      odd_word.rexp[rx] = EXP_W'(sum_exp_r[rx]);
      even_word.iq[rx] = {shrink(sum_r[4*rx+1], sum_exp_r[rx]), shrink(sum_r[4*rx], sum_exp_r[rx])};
      odd_word.iq[rx] = {
        shrink(sum_r[4*rx+3], sum_exp_r[rx]), shrink(sum_r[4*rx+2], sum_exp_r[rx])
      };
    end
    even_word.bin   = WORD_BIN_W'({sum_bin_r[BIN_W-1:1], 1'b0});
    even_word.tx    = sum_tx_r;
    even_word.chirp = sum_chirp_r;
    even_word.ctx   = sum_ctx_r;
    odd_word.bin    = WORD_BIN_W'(sum_bin_r);
    odd_word.tx     = sum_tx_r;
    odd_word.chirp  = sum_chirp_r;
    odd_word.eop    = sum_eop_r;
    odd_word.eof    = sum_eof_r;
    odd_word.ctx    = sum_ctx_r;
  end

  // Pairs arrive at most every second cycle, so one hold register suffices
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      out_valid_r  <= sum_valid_r || hold_valid_r;
      hold_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      o_word      <= even_word;
      hold_word_r <= odd_word;
    end else if (hold_valid_r) begin
      o_word <= hold_word_r;
    end
  end

  assign o_valid = out_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pair_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !hold_valid_r);
  a_eop_on_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_eop |-> i_bin[0]);
`endif

endmodule
