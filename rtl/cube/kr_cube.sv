// ============================================================================
// kr_cube.sv : corner-turn cube writer with staging FIFO
// ============================================================================

module kr_cube
  import kr_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    // From kr_rfft
    input  logic                  i_word_valid,
    output logic                  o_word_ready,
    input  rbin_word_t            i_word,
    // Write client
    output logic                  o_wreq_valid,
    input  logic                  i_wreq_ready,
    output mem_req_t              o_wreq,
    output logic                  o_wdata_valid,
    input  logic                  i_wdata_ready,
    output mem_wdata_t            o_wdata,
    input  logic                  i_bresp_valid,
    input  mem_bresp_t            i_bresp,
    // Every write of a frame acknowledged
    output logic                  o_acq_done_valid,
    output logic [CTX_W-1:0]      o_acq_done_ctx,
    output logic [15:0]           o_acq_done_ecc_corr,
    output logic [15:0]           o_acq_done_ecc_uncorr
);

endmodule
