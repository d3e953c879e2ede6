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

  // ==========================================================================
  // Types
  // ==========================================================================

  // One accepted beat in the lane FIFO
  typedef struct packed {
    logic [IDLE_W-1:0]      idle;
    logic                   timeout_before;
    logic                   group;
    logic [3:0]             tx;
    logic                   soc;
    logic [AXIS_DATA_W-1:0] data;
  } beat_t;

  // Sample fields that pass through the lane pipeline unchanged
  typedef struct packed {
    logic [2:0]       ch;
    logic [3:0]       tx;
    logic [8:0]       chirp;
    logic             sop;
    logic             eop;
    logic             eof;
    logic [CTX_W-1:0] ctx;
  } smp_tag_t;

  // Per-sample controls of DC removal
  typedef struct packed {
    logic       fill;
    logic       first;
    logic [3:0] shift;
  } dc_ctl_t;

endpackage
