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

  // Doppler shift of a 24-bit value packed to 16 bits
  localparam int DOP_EXP_W = $clog2(FFT_W - PACK_W + 1);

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

  // Jobs of a frame, one per range block and TX slot
  localparam int JOB_INDEX_W = BLOCK_W + NUM_TX_W - 1;

endpackage
