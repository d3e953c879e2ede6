// ============================================================================
// kr_cfar.sv : two-dimensional CFAR and detection list
// ============================================================================

module kr_cfar
  import kr_pkg::*;
#(
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    input  logic                  i_start,
    input  logic [CTX_W-1:0]      i_start_ctx,
    input  logic                  i_abort,
    output logic                  o_idle,
    // Power rows from kr_dfft
    input  logic                  i_pw_valid,
    output logic                  o_pw_ready,
    input  power_word_t           i_pw,
    // Detections in range order, closed by an eof entry
    output logic                  o_det_valid,
    input  logic                  i_det_ready,
    output det_t                  o_det,
    // Per-frame counts, valid with the eof entry
    output logic [31:0]           o_det_total,
    output logic                  o_det_overflow
);

endmodule
