// ============================================================================
// kr_snap_pkg.sv : widths and fields local to kr_snap
// ============================================================================

package kr_snap_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int COMMIT_W = RBIN_W + 1;
  localparam int DOPPLER_W = DBIN_W + 1;
  localparam int SHIFT_W = 5;
  localparam int CHAN_W = 19;
  localparam int BANKS = 2;
  localparam int CAL_ADDR_W = 9;
  localparam int CAL_PART_W = 16;
  localparam int CAL_COEF_W = 2 * CAL_PART_W;
  localparam int CAL_MAP_W = 16;

  // Grid bit counts and output shift
  localparam int CELL_BITS_W = 5;
  localparam int OUT_SHIFT_W = 4;

  // ==========================================================================
  // Grid map word fields
  // ==========================================================================

  localparam int MAP_VALID = 15;
  localparam int MAP_EL_LSB = 8;
  localparam int MAP_AZ_LSB = 0;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [LOG2_SIZE_W-1:0] log2_size_t;
  typedef logic [DBIN_W-1:0] dbin_t;
  typedef logic signed [DOPPLER_W-1:0] doppler_t;

endpackage
