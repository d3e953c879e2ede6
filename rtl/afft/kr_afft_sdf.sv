// ============================================================================
// kr_afft_sdf.sv : radix-2 SDF FFT, natural in, bit-reversed out
// ============================================================================

module kr_afft_sdf
  import kr_afft_pkg::*;
#(
    parameter int LOG2_N_MAX = 7,
    parameter int USER_W     = 1,
    parameter int LOG2_W     = $clog2(LOG2_N_MAX + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_restart,
    input  logic                     i_en,
    input  logic        [LOG2_W-1:0] i_log2_n,
    input  logic                     i_valid,
    input  logic        [USER_W-1:0] i_user,
    input  logic signed [ SMP_W-1:0] i_re,
    input  logic signed [ SMP_W-1:0] i_im,
    output logic                     o_valid,
    output logic        [USER_W-1:0] o_user,
    output logic signed [ SMP_W-1:0] o_re,
    output logic signed [ SMP_W-1:0] o_im
);

  // Stage k has span 2^(LOG2_N_MAX-1-k), and only the last log2_n stages run
  logic                     valid[LOG2_N_MAX+1];
  logic        [USER_W-1:0] user [LOG2_N_MAX+1];
  logic signed [ SMP_W-1:0] re   [LOG2_N_MAX+1];
  logic signed [ SMP_W-1:0] im   [LOG2_N_MAX+1];

  assign valid[0] = i_valid;
  assign user[0]  = i_user;
  assign re[0]    = i_re;
  assign im[0]    = i_im;

  for (genvar stage = 0; stage < LOG2_N_MAX; stage++) begin : g_stage
    localparam int SPAN_LOG2 = LOG2_N_MAX - 1 - stage;

    kr_afft_sdf_stage #(
        .SPAN_LOG2(SPAN_LOG2),
        .USER_W   (USER_W)
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_restart(i_restart),
        .i_en     (i_en),
        .i_active (32'(i_log2_n) > SPAN_LOG2),
        .i_valid  (valid[stage]),
        .i_user   (user[stage]),
        .i_re     (re[stage]),
        .i_im     (im[stage]),
        .o_valid  (valid[stage+1]),
        .o_user   (user[stage+1]),
        .o_re     (re[stage+1]),
        .o_im     (im[stage+1])
    );
  end

  // A sample is taken from the output on the step that moves it on
  assign o_valid = valid[LOG2_N_MAX] && i_en;
  assign o_user  = user[LOG2_N_MAX];
  assign o_re    = re[LOG2_N_MAX];
  assign o_im    = im[LOG2_N_MAX];

endmodule
