// ============================================================================
// kr_dfft.sv : Doppler pass, two lanes, write-back and power
// ============================================================================

module kr_dfft
  import kr_pkg::*;
#(
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    // Processing control
    input  logic                  i_start,
    input  logic [CTX_W-1:0]      i_start_ctx,
    input  logic                  i_abort,
    output logic                  o_idle,
    // Doppler window load
    input  logic                  i_ram_wr_valid,
    input  cfg_ram_wr_t           i_ram_wr,
    // Read client
    output logic                  o_rreq_valid,
    input  logic                  i_rreq_ready,
    output mem_req_t              o_rreq,
    input  logic                  i_rdata_valid,
    output logic                  o_rdata_ready,
    input  mem_rdata_t            i_rdata,
    // Write client
    output logic                  o_wreq_valid,
    input  logic                  i_wreq_ready,
    output mem_req_t              o_wreq,
    output logic                  o_wdata_valid,
    input  logic                  i_wdata_ready,
    output mem_wdata_t            o_wdata,
    input  logic                  i_bresp_valid,
    input  mem_bresp_t            i_bresp,
    // Range bins whose every write is acknowledged
    output logic [11:0]           o_commit_rbins,
    // Power rows to kr_cfar
    output logic                  o_pw_valid,
    input  logic                  i_pw_ready,
    output power_word_t           o_pw
);

endmodule
