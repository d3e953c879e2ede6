// ============================================================================
// kr_dfft_pkg.sv : Doppler pass widths and sizes
// ============================================================================

package kr_dfft_pkg;
  import kr_pkg::*;

  // ==========================================================================
  // Frame fields
  // ==========================================================================

  localparam int LOG2_R_MAX = 3;
  localparam int LOG2_R_W = $clog2(LOG2_R_MAX + 1);
  localparam int BLOCK_COUNT_W = LOG2_NR_MAX;
  localparam int BLOCK_W = BLOCK_COUNT_W - 1;
  localparam int RBIN_COUNT_W = LOG2_NR_MAX + 1;

  // Nd x R is at most 2,048, so a job never exceeds 2,048 range-bin columns
  localparam int LOG2_ND_R = 11;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // A lane interleaves R / 2 range bins of every RX
  localparam int NLANE = 2;
  localparam int LANE_CH_W = LOG2_R_MAX - 1 + $clog2(NRX);
  localparam int LANE_TOTAL_W = LOG2_ND_R - 1 + $clog2(NRX);
  localparam int JOB_LEN_W = LANE_TOTAL_W + 1;
  localparam int JOB_WORDS_W = LOG2_ND_R + 1;

  // Beats and buffer words of eight samples
  localparam int BEAT_SAMPLES = AXI_DATA_W / (2 * PACK_W);
  localparam int BEAT_SEL_W = $clog2(BEAT_SAMPLES);
  localparam int WORD_IN_BIN_W = LANE_CH_W - BEAT_SEL_W;
  localparam int WORD_SEQ_W = LOG2_ND_R;

  // ==========================================================================
  // Exponents
  // ==========================================================================

  // Range exponents of a job, two range-bin pairs of every RX
  localparam int JOB_PAIRS = 2;
  localparam int PAIR_W = $clog2(2 * JOB_PAIRS);
  localparam int JOB_EXP_W = JOB_PAIRS * NRX * EXP_W;

  // Doppler shift of a 24-bit value packed to the narrowest mantissa
  localparam int MANT_MIN = 8;
  localparam int DOP_EXP_W = $clog2(FFT_W - MANT_MIN + 1);

  // Doppler exponent store, 256 entries per TX slot and a block parity bit
  localparam int XS_TX_LOG2 = 8;
  localparam int XS_LOCAL_W = $clog2(NTX_MAX << XS_TX_LOG2);
  localparam int XS_ADDR_W = XS_LOCAL_W + 1;
  localparam int XS_W = BEAT_SAMPLES * EXP_W;

  // Doppler exponent groups of eight bins
  localparam int DGROUP_LOG2 = 3;
  localparam int DGROUP_W = DBIN_W - DGROUP_LOG2;

  // ==========================================================================
  // Memory side
  // ==========================================================================

  localparam int OUTSTANDING_W = $clog2(AXI_RD_MAX + 1);
  localparam int PAGE_OFFSET_W = AXI_ADDR_W - PAGE_W;
  // Byte offset within a region the size of a full cube
  localparam int REGION_W = $clog2(NR_MAX * ND_MAX * NTX_MAX * NRX * (2 * PACK_W / 8));

  // Bursts of 512 bytes that a full cube holds
  localparam int CUBE_BURST_W = REGION_W - 9;

  // ==========================================================================
  // Compressed elements
  // ==========================================================================

  // Half an element (8 RX of M-bit I and Q) is 2, 3 or 4 words of 64 bits
  localparam int GEAR_WORD_W = 64;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / GEAR_WORD_W;
  localparam int GEAR_PTR_W = $clog2(WORDS_PER_BEAT);
  localparam int HALF_WORDS_W = GEAR_PTR_W + 1;

  function automatic logic [HALF_WORDS_W-1:0] half_words(input cube_mant_e mode);
    return HALF_WORDS_W'(mant_bits(mode) / 4);
  endfunction

  // Tile bursts of one job less one, Nd x R x M / 128 - 1
  function automatic logic [LOG2_ND_R-3:0] job_bursts_last(input logic [LOG2_SIZE_W-1:0] log2_nd,
                                                           input logic [LOG2_R_W-1:0] log2_r,
                                                           input cube_mant_e mode);
    logic [LOG2_SIZE_W:0] log2_cols;
    log2_cols = (LOG2_SIZE_W + 1)'(log2_nd) + (LOG2_SIZE_W + 1)'(log2_r);
    case (mode)
      MANT_12: return (LOG2_ND_R - 2)'((1 << (log2_cols - 4)) + (1 << (log2_cols - 5)) - 1);
      MANT_8:  return (LOG2_ND_R - 2)'((1 << (log2_cols - 4)) - 1);
      default: return (LOG2_ND_R - 2)'((1 << (log2_cols - 3)) - 1);
    endcase
  endfunction

endpackage
