// ============================================================================
// kr_snap.sv : snapshot gather, phase compensation and calibration
// ============================================================================

module kr_snap
  import kr_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    input  logic                  i_start,
    input  logic [CTX_W-1:0]      i_start_ctx,
    input  logic                  i_abort,
    output logic                  o_idle,
    // Calibration and grid map load
    input  logic                  i_ram_wr_valid,
    input  cfg_ram_wr_t           i_ram_wr,
    // Detections from kr_cfar
    input  logic                  i_det_valid,
    output logic                  o_det_ready,
    input  det_t                  i_det,
    input  logic [11:0]           i_commit_rbins,
    // Read client
    output logic                  o_rreq_valid,
    input  logic                  i_rreq_ready,
    output mem_req_t              o_rreq,
    input  logic                  i_rdata_valid,
    output logic                  o_rdata_ready,
    input  mem_rdata_t            i_rdata,
    // Virtual-grid snapshot to kr_afft
    output logic                  o_grid_valid,
    input  logic                  i_grid_ready,
    output grid_smp_t             o_grid
);

endmodule
