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

  // ==========================================================================
  // Stage flags
  // ==========================================================================

  // Stage k has span 2^(LOG2_N_MAX-1-k), and only the last log2_n stages run.
  // The flags are registered from the size, which is held for the frame, so
  // the compares stay off the sample paths.
  logic [LOG2_N_MAX-1:0] active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else begin
      for (int stage = 0; stage < LOG2_N_MAX; stage++) begin
        active_r[stage] <= 32'(i_log2_n) > (LOG2_N_MAX - 1 - stage);
      end
    end
  end

  // ==========================================================================
  // Stages
  // ==========================================================================

  // The running stages are the last ones, so a stage whose predecessor does
  // not run takes the transform input through one multiplexer.
  logic                     in_valid [LOG2_N_MAX];
  logic        [USER_W-1:0] in_user  [LOG2_N_MAX];
  logic signed [ SMP_W-1:0] in_re    [LOG2_N_MAX];
  logic signed [ SMP_W-1:0] in_im    [LOG2_N_MAX];
  logic                     out_valid[LOG2_N_MAX];
  logic        [USER_W-1:0] out_user [LOG2_N_MAX];
  logic signed [ SMP_W-1:0] out_re   [LOG2_N_MAX];
  logic signed [ SMP_W-1:0] out_im   [LOG2_N_MAX];

  for (genvar stage = 0; stage < LOG2_N_MAX; stage++) begin : g_stage
    localparam int SPAN_LOG2 = LOG2_N_MAX - 1 - stage;

    if (stage == 0) begin : g_first
      assign in_valid[stage] = i_valid;
      assign in_user[stage]  = i_user;
      assign in_re[stage]    = i_re;
      assign in_im[stage]    = i_im;
    end else begin : g_next
      assign in_valid[stage] = active_r[stage-1] ? out_valid[stage-1] : i_valid;
      assign in_user[stage]  = active_r[stage-1] ? out_user[stage-1] : i_user;
      assign in_re[stage]    = active_r[stage-1] ? out_re[stage-1] : i_re;
      assign in_im[stage]    = active_r[stage-1] ? out_im[stage-1] : i_im;
    end

    kr_afft_sdf_stage #(
        .SPAN_LOG2(SPAN_LOG2),
        .USER_W   (USER_W)
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_restart(i_restart),
        .i_en     (i_en),
        .i_active (active_r[stage]),
        .i_valid  (in_valid[stage]),
        .i_user   (in_user[stage]),
        .i_re     (in_re[stage]),
        .i_im     (in_im[stage]),
        .o_valid  (out_valid[stage]),
        .o_user   (out_user[stage]),
        .o_re     (out_re[stage]),
        .o_im     (out_im[stage])
    );
  end

  // A sample is taken from the output on the step that moves it on, and a
  // size of one passes the input straight through
  logic last_active;

  assign last_active = active_r[LOG2_N_MAX-1];
  assign o_valid     = (last_active ? out_valid[LOG2_N_MAX-1] : i_valid) && i_en;
  assign o_user      = last_active ? out_user[LOG2_N_MAX-1] : i_user;
  assign o_re        = last_active ? out_re[LOG2_N_MAX-1] : i_re;
  assign o_im        = last_active ? out_im[LOG2_N_MAX-1] : i_im;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Running stages form a suffix, which the input selection relies on
  for (genvar stage = 1; stage < LOG2_N_MAX; stage++) begin : g_suffix_check
    a_active_suffix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r[stage-1] |-> active_r[stage]);
  end
`endif

endmodule
