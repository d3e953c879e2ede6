// ============================================================================
// kr_ingress.sv : sample ingress, two lanes of eight channels
// ============================================================================

module kr_ingress
  import kr_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // AXI4-Stream sample ports
    input  logic [NPORT-1:0]                    i_axis_tvalid,
    output logic [NPORT-1:0]                    o_axis_tready,
    input  logic [NPORT-1:0][AXIS_DATA_W-1:0]   i_axis_tdata,
    input  logic [NPORT-1:0][AXIS_USER_W-1:0]   i_axis_tuser,
    // Frame contexts and arming
    input  frame_cfg_t [NCTX-1:0]               i_ctx_cfg,
    input  logic                                i_arm_valid,
    input  logic [CTX_W-1:0]                    i_arm_ctx,
    output logic                                o_frame_start,
    output logic [CTX_W-1:0]                    o_frame_start_ctx,
    input  logic                                i_acq_abort,
    input  logic [CTX_W-1:0]                    i_acq_abort_ctx,
    // End of a frame's input, normal or by an input error
    output logic                                o_acq_end_valid,
    output logic [CTX_W-1:0]                    o_acq_end_ctx,
    output input_err_e                          o_acq_end_err,
    output logic [12:0]                         o_acq_end_chirp,
    output logic [31:0]                         o_acq_end_sat_count,
    output logic [31:0]                         o_acq_end_blank_count,
    output logic                                o_discard_chirp,
    // Range window load
    input  logic                                i_ram_wr_valid,
    input  cfg_ram_wr_t                         i_ram_wr,
    // To kr_rfft
    output logic [NPORT-1:0]                    o_smp_valid,
    input  logic [NPORT-1:0]                    i_smp_ready,
    output lane_smp_t [NPORT-1:0]               o_smp
);

endmodule
