// ============================================================================
// kr_ingress_pkg.sv : types and widths local to kr_ingress
// ============================================================================

package kr_ingress_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int FIFO_DEPTH = 256;
  localparam int IDLE_W = 16;
  localparam int TIMEOUT_W = 24;
  localparam int DC_FRAC = 11;
  localparam int DC_W = SAMPLE_W + DC_FRAC;
  localparam int DIFF_W = DC_W + 1;
  localparam int DC_OUT_W = SAMPLE_W + 1;
  localparam int WIN_ROUND = 13;
  localparam int PRODUCT_W = DC_OUT_W + WIN_W;
  localparam int ROUNDED_W = PRODUCT_W - WIN_ROUND;
  localparam int SAT_INC_W = 4;
  localparam int SAT_CNT_W = 28;
  localparam int CHIRP_W = LOG2_ND_MAX;
  localparam int INDEX_W = $clog2(NTX_MAX * ND_MAX);

  // ==========================================================================
  // Interference blanking
  // ==========================================================================

  localparam int THRESH_W = 16;
  localparam int TAPER_W = 8;
  localparam int ENV_W = DC_OUT_W;
  localparam int SLOTS = 1 << TAPER_W;
  localparam int SLOT_W = TAPER_W;
  localparam int CH_W = 3;
  localparam int DELAY_ADDR_W = SLOT_W + CH_W;
  localparam int DELAY_WORDS = 1 << DELAY_ADDR_W;
  localparam int DIST_W = TAPER_W + 1;
  localparam int STEP_W = 17;
  localparam int GAIN_W = 17;
  localparam int GAIN_FRAC = 17;
  localparam int PHASE_SHIFT = 9;
  localparam int BLANK_CNT_W = 28;

  // ==========================================================================
  // Types
  // ==========================================================================

  // One accepted beat in the lane FIFO
  typedef struct packed {
    logic [IDLE_W-1:0]      idle;
    logic                   timeout_before;
    logic                   group;
    logic [TX_W-1:0]        tx;
    logic                   soc;
    logic [AXIS_DATA_W-1:0] data;
  } beat_t;

  // Sample fields that pass through the lane pipeline unchanged
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [TX_W-1:0]    tx;
    logic [CHIRP_W-1:0] chirp;
    logic               sop;
    logic               eop;
    logic               eof;
    logic [CTX_W-1:0]   ctx;
  } smp_tag_t;

  // Per-sample-time entry of the blanking stage
  typedef struct packed {
    logic                 flag;
    logic                 sop;
    logic                 eop;
    logic                 eof;
    logic [TX_W-1:0]      tx;
    logic [CHIRP_W-1:0]   chirp;
    logic [CTX_W-1:0]     ctx;
    logic [LOG2_NR_MAX:0] addr;
  } slot_info_t;

  // Per-sample controls of DC removal
  typedef struct packed {
    logic                  fill;
    logic                  first;
    logic [DC_SHIFT_W-1:0] shift;
  } dc_ctl_t;

endpackage
