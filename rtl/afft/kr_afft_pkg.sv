// ============================================================================
// kr_afft_pkg.sv : widths local to kr_afft
// ============================================================================

package kr_afft_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Grid sizes
  // ==========================================================================

  localparam int LOG2_ND_W = $clog2(LOG2_ND_MAX + 1);
  localparam int DOP_SIZE_W = LOG2_ND_MAX + 1;

  // ==========================================================================
  // Samples and twiddles
  // ==========================================================================

  localparam int SMP_W = 18;
  localparam int CPLX_W = 2 * SMP_W;
  localparam int TWIDDLE_INDEX_W = AZ_W - 1;

  // ==========================================================================
  // Transpose and power buffers
  // ==========================================================================

  localparam int NBUF = 2;
  localparam int BUF_DEPTH = NBUF * AZ_MAX * EL_MAX;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int CELL_POWER_W = 2 * SMP_W;
  localparam int HALF_W = SMP_W;

  // ==========================================================================
  // Record and refinement fields
  // ==========================================================================

  localparam int FIELD_W = 16;
  localparam int THRESH_W = 16;

endpackage
