// ============================================================================
// kr_fft_sdf.sv : channel-interleaved radix-2^2 SDF FFT core
// ============================================================================

module kr_fft_sdf
  import kr_pkg::*;
#(
    parameter int LOG2_N_MAX  = 11,
    parameter int LOG2_CH_MAX = 3,
    parameter int LOG2_TOTAL  = 14,
    parameter int UNSCALED    = 3,
    parameter int USER_W      = 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Size, changed only while the core is empty
    input  logic [3:0]               i_log2_n,
    input  logic [2:0]               i_log2_ch,
    // Input in natural order, channel fastest
    input  logic                     i_valid,
    output logic                     o_ready,
    input  logic signed [FFT_W-1:0]  i_re,
    input  logic signed [FFT_W-1:0]  i_im,
    input  logic [USER_W-1:0]        i_user,
    // Output in bit-reversed bin order, channel fastest
    output logic                     o_valid,
    input  logic                     i_ready,
    output logic signed [FFT_W-1:0]  o_re,
    output logic signed [FFT_W-1:0]  o_im,
    output logic [LOG2_N_MAX-1:0]    o_bin,
    output logic [LOG2_CH_MAX-1:0]   o_ch,
    output logic [USER_W-1:0]        o_user
);

endmodule
