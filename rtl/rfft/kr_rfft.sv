// ============================================================================
// kr_rfft.sv : two range FFT lanes merged into 16-RX range-bin words
// ============================================================================

module kr_rfft
  import kr_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    // From kr_ingress
    input  logic [NPORT-1:0]      i_smp_valid,
    output logic [NPORT-1:0]      o_smp_ready,
    input  lane_smp_t [NPORT-1:0] i_smp,
    // To kr_cube
    output logic                  o_word_valid,
    input  logic                  i_word_ready,
    output rbin_word_t            o_word
);

endmodule
