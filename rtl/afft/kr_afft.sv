// ============================================================================
// kr_afft.sv : two-dimensional angle FFT and peak interpolation
// ============================================================================

module kr_afft
  import kr_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    input  logic                  i_start,
    input  logic [CTX_W-1:0]      i_start_ctx,
    input  logic                  i_abort,
    output logic                  o_idle,
    // Snapshot from kr_snap
    input  logic                  i_grid_valid,
    output logic                  o_grid_ready,
    input  grid_smp_t             i_grid,
    // Point records to the point-cloud writer
    output logic                  o_pc_valid,
    input  logic                  i_pc_ready,
    output pc_item_t              o_pc
);

endmodule
