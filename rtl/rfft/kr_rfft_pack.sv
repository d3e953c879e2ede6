// ============================================================================
// kr_rfft_pack.sv : pair block exponents and M-bit packing
// ============================================================================

module kr_rfft_pack
  import kr_pkg::*;
#(
    parameter  int BIN_W   = $clog2(NR_MAX),
    localparam int CHIRP_W = $clog2(ND_MAX)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  frame_cfg_t [       NCTX-1:0] i_ctx_cfg,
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
  localparam int SHIFT_W = EXP_W;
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
  cube_mant_e                mag_mode_r;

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
      mag_mode_r  <= i_ctx_cfg[i_ctx].cube_mant;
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
  cube_mant_e                exp_mode_r;

  // e = max(0, b - width), with b the highest set bit index plus 2
  function automatic logic [SHIFT_W-1:0] exponent_of(input logic [MAG_W-1:0] ones, input int width);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int bit_index = width - 1; bit_index < MAG_W; bit_index++) begin
      if (ones[bit_index]) result = SHIFT_W'(bit_index - width + 2);
    end
    return result;
  endfunction

  // One encoder per mode, so the registered mode only drives the final select
  function automatic logic [SHIFT_W-1:0] mode_exponent(input logic [MAG_W-1:0] ones,
                                                       input cube_mant_e mode);
    logic [SHIFT_W-1:0] exponent_16;
    logic [SHIFT_W-1:0] exponent_12;
    logic [SHIFT_W-1:0] exponent_8;
    exponent_16 = exponent_of(ones, 16);
    exponent_12 = exponent_of(ones, 12);
    exponent_8  = exponent_of(ones, 8);
    case (mode)
      MANT_12: return exponent_12;
      MANT_8:  return exponent_8;
      default: return exponent_16;
    endcase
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
        exp_r[rx] <= mode_exponent(mag_r[rx], mag_mode_r);
      end
      exp_value_r <= mag_value_r;
      exp_bin_r   <= mag_bin_r;
      exp_tx_r    <= mag_tx_r;
      exp_chirp_r <= mag_chirp_r;
      exp_eop_r   <= mag_eop_r;
      exp_eof_r   <= mag_eof_r;
      exp_ctx_r   <= mag_ctx_r;
      exp_mode_r  <= mag_mode_r;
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
  cube_mant_e                sum_mode_r;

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
      sum_mode_r  <= exp_mode_r;
    end
  end

  // ==========================================================================
  // Shift, saturate and serialise the pair
  // ==========================================================================

  // Saturate to width bits, sign-extended to the 16-bit field
  function automatic logic [PACK_W-1:0] clamp(input logic signed [SUM_W-1:0] value,
                                              input int width);
    if (value > SUM_W'((1 << (width - 1)) - 1)) return PACK_W'((1 << (width - 1)) - 1);
    if (value < -SUM_W'(1 << (width - 1))) return PACK_W'(-(1 << (width - 1)));
    return PACK_W'(value);
  endfunction

  function automatic logic [PACK_W-1:0] shrink(
      input logic signed [SUM_W-1:0] sum, input logic [SHIFT_W-1:0] shift, input cube_mant_e mode);
    logic signed [ SUM_W-1:0] shifted;
    logic        [PACK_W-1:0] clamp_16;
    logic        [PACK_W-1:0] clamp_12;
    logic        [PACK_W-1:0] clamp_8;
    shifted  = sum >>> shift;
    clamp_16 = clamp(shifted, 16);
    clamp_12 = clamp(shifted, 12);
    clamp_8  = clamp(shifted, 8);
    case (mode)
      MANT_12: return clamp_12;
      MANT_8:  return clamp_8;
      default: return clamp_16;
    endcase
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
      even_word.iq[rx] = {
        shrink(sum_r[4*rx+1], sum_exp_r[rx], sum_mode_r),
        shrink(sum_r[4*rx], sum_exp_r[rx], sum_mode_r)
      };
      odd_word.iq[rx] = {
        shrink(sum_r[4*rx+3], sum_exp_r[rx], sum_mode_r),
        shrink(sum_r[4*rx+2], sum_exp_r[rx], sum_mode_r)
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
  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mag_valid_r |-> mag_mode_r != 2'd3);
`endif

endmodule
