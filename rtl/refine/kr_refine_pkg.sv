// ============================================================================
// kr_refine_pkg.sv : types of the angle refinement path
// ============================================================================

package kr_refine_pkg;

  import kr_pkg::*;

  localparam int STEER_POINTS = 512;
  localparam int STEER_POINT_W = 9;
  localparam int STEER_ELEMS = 16;
  localparam int GRID_POINTS = 64;
  localparam int GRID_W = 6;
  localparam int MAX_SRC = 3;
  localparam int SEQ_W = 8;

  // Request fields carried over from the kr_afft stream and the detection
  localparam int META_ANGLE_W = 16;
  localparam int META_SNR_W = 16;
  localparam int META_RBIN_W = LOG2_NR_MAX;
  localparam int META_DBIN_W = LOG2_ND_MAX;

  // Request fields carried from kr_cov to the records of kr_music
  typedef struct packed {
    logic [SEQ_W-1:0]               seq;
    logic signed [META_ANGLE_W-1:0] az_fft;
    logic signed [META_ANGLE_W-1:0] el_fft;
    logic signed [META_SNR_W-1:0]   snr;
    logic [META_RBIN_W-1:0]         rbin;
    logic [META_DBIN_W-1:0]         dbin;
    logic [DET_W-1:0]               index;
  } refine_meta_t;

endpackage
