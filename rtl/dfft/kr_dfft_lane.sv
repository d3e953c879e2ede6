// ============================================================================
// kr_dfft_lane.sv : one Doppler lane around an SDF core
// ============================================================================

module kr_dfft_lane
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ND_MAX     = kr_pkg::ND_MAX,
    parameter int LANE_DEPTH = 256,
    parameter int BEAT_W     = AXI_DATA_W + 8 * EXP_W + WIN_W + 1,
    parameter int ACC_ADDR_W = $clog2((ND_MAX >= 256) ? 1024 : 4 * ND_MAX)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Frame
    input  logic [         LOG2_SIZE_W-1:0] i_log2_nd,
    input  logic [            LOG2_R_W-1:0] i_log2_r,
    input  logic [            NUM_TX_W-1:0] i_num_tx,
    input  cube_mant_e                      i_mant,
    // Beats and job exponents from the reader
    input  logic                            i_beat_valid,
    input  logic [              BEAT_W-1:0] i_beat,
    output logic [$clog2(LANE_DEPTH+1)-1:0] o_count,
    input  logic                            i_exp_valid,
    input  logic [           JOB_EXP_W-1:0] i_exp,
    output logic                            o_exp_space,
    // Packed beats to the writer
    output logic                            o_beat_valid,
    input  logic                            i_beat_ready,
    output logic [          AXI_DATA_W-1:0] o_beat,
    // Drain side
    input  logic [       BLOCK_COUNT_W-1:0] i_power_blocks_out,
    input  logic [       BLOCK_COUNT_W-1:0] i_exp_blocks_out,
    output logic                            o_power_block_done,
    output logic                            o_exp_block_done,
    input  logic                            i_acc_rd_en,
    input  logic                            i_acc_rd_bank,
    input  logic [          ACC_ADDR_W-1:0] i_acc_rd_addr,
    output logic [             POWER_W-1:0] o_acc_rd_data,
    input  logic                            i_xs_rd_en,
    input  logic [           XS_ADDR_W-1:0] i_xs_rd_addr,
    output logic [                XS_W-1:0] o_xs_rd_data
);

  localparam int LOG2_N_MAX = LOG2_ND_MAX;
  localparam int LOG2_CH_MAX = LANE_CH_W;
  localparam int LOG2_TOTAL = LANE_TOTAL_W;

  logic [LOG2_CH_W-1:0] log2_ch;
  logic [JOB_LEN_W-1:0] flush_len;

  assign log2_ch   = LOG2_CH_W'(i_log2_r) + LOG2_CH_W'(BEAT_SEL_W);
  assign flush_len = JOB_LEN_W'(1) << (LOG2_SIZE_W'(i_log2_nd) + LOG2_SIZE_W'(log2_ch));

  // ==========================================================================
  // Input side
  // ==========================================================================

  logic                    in_valid;
  logic                    in_ready;
  logic signed [FFT_W-1:0] in_re;
  logic signed [FFT_W-1:0] in_im;
  logic                    in_flush;

  kr_dfft_lane_in #(
      .LANE_DEPTH(LANE_DEPTH),
      .BEAT_W    (BEAT_W)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush_len (flush_len),
      .i_beat_valid(i_beat_valid),
      .i_beat      (i_beat),
      .o_count     (o_count),
      .o_valid     (in_valid),
      .i_ready     (in_ready),
      .o_re        (in_re),
      .o_im        (in_im),
      .o_flush     (in_flush)
  );

  // ==========================================================================
  // SDF core
  // ==========================================================================

  logic                          fft_valid;
  logic                          fft_ready;
  logic signed [      FFT_W-1:0] fft_re;
  logic signed [      FFT_W-1:0] fft_im;
  logic        [ LOG2_N_MAX-1:0] fft_bin;
  logic        [LOG2_CH_MAX-1:0] fft_ch;
  logic                          fft_flush;

  kr_fft_sdf #(
      .LOG2_N_MAX (LOG2_N_MAX),
      .LOG2_CH_MAX(LOG2_CH_MAX),
      .LOG2_TOTAL (LOG2_TOTAL),
      .UNSCALED   (1),
      .USER_W     (1)
  ) u_fft (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_log2_n (i_log2_nd),
      .i_log2_ch(log2_ch),
      .i_valid  (in_valid),
      .o_ready  (in_ready),
      .i_re     (in_re),
      .i_im     (in_im),
      .i_user   (in_flush),
      .o_valid  (fft_valid),
      .i_ready  (fft_ready),
      .o_re     (fft_re),
      .o_im     (fft_im),
      .o_bin    (fft_bin),
      .o_ch     (fft_ch),
      .o_user   (fft_flush)
  );

  // ==========================================================================
  // Core output slice
  // ==========================================================================

  // The output buffer's ready compares block and word counters, and the core
  // fans its stall out to every delay RAM. The slice registers the ready
  // between them.
  localparam int CORE_OUT_W = 2 * FFT_W + LOG2_N_MAX + LOG2_CH_MAX + 1;

  logic                          out_valid;
  logic                          out_ready;
  logic signed [      FFT_W-1:0] out_re;
  logic signed [      FFT_W-1:0] out_im;
  logic        [ LOG2_N_MAX-1:0] out_bin;
  logic        [LOG2_CH_MAX-1:0] out_ch;
  logic                          out_flush;

  kr_skid #(
      .WIDTH(CORE_OUT_W)
  ) u_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fft_valid),
      .o_ready(fft_ready),
      .i_data ({fft_re, fft_im, fft_bin, fft_ch, fft_flush}),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data ({out_re, out_im, out_bin, out_ch, out_flush})
  );

  // ==========================================================================
  // Output side and power
  // ==========================================================================

  logic                        pw_valid;
  logic signed [    FFT_W-1:0] pw_re;
  logic signed [    FFT_W-1:0] pw_im;
  logic        [    EXP_W-1:0] pw_exp;
  logic        [LANE_CH_W-1:0] pw_ch;
  logic        [   DBIN_W-1:0] pw_bin;
  logic                        pw_first_tx;
  logic                        pw_last_tx;
  logic                        pw_bank;
  logic                        pw_job_end;

  kr_dfft_lane_out #(
      .ND_MAX(ND_MAX)
  ) u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_log2_nd         (i_log2_nd),
      .i_log2_r          (i_log2_r),
      .i_num_tx          (i_num_tx),
      .i_mant            (i_mant),
      .i_exp_valid       (i_exp_valid),
      .i_exp             (i_exp),
      .o_exp_space       (o_exp_space),
      .i_valid           (out_valid),
      .o_ready           (out_ready),
      .i_re              (out_re),
      .i_im              (out_im),
      .i_bin             (out_bin),
      .i_ch              (out_ch),
      .i_flush           (out_flush),
      .i_power_blocks_out(i_power_blocks_out),
      .o_pw_valid        (pw_valid),
      .o_pw_re           (pw_re),
      .o_pw_im           (pw_im),
      .o_pw_exp          (pw_exp),
      .o_pw_ch           (pw_ch),
      .o_pw_bin          (pw_bin),
      .o_pw_first_tx     (pw_first_tx),
      .o_pw_last_tx      (pw_last_tx),
      .o_pw_bank         (pw_bank),
      .o_pw_job_end      (pw_job_end),
      .o_beat_valid      (o_beat_valid),
      .i_beat_ready      (i_beat_ready),
      .o_beat            (o_beat),
      .i_exp_blocks_out  (i_exp_blocks_out),
      .o_exp_block_done  (o_exp_block_done),
      .i_xs_rd_en        (i_xs_rd_en),
      .i_xs_rd_addr      (i_xs_rd_addr),
      .o_xs_rd_data      (o_xs_rd_data)
  );

  kr_dfft_power #(
      .ND_MAX    (ND_MAX),
      .ACC_ADDR_W(ACC_ADDR_W)
  ) u_power (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_log2_nd    (i_log2_nd),
      .i_log2_r     (i_log2_r),
      .i_valid      (pw_valid),
      .i_re         (pw_re),
      .i_im         (pw_im),
      .i_exp        (pw_exp),
      .i_ch         (pw_ch),
      .i_bin        (pw_bin),
      .i_first_tx   (pw_first_tx),
      .i_last_tx    (pw_last_tx),
      .i_bank       (pw_bank),
      .i_job_end    (pw_job_end),
      .o_block_done (o_power_block_done),
      .i_drain_rd_en(i_acc_rd_en),
      .i_drain_bank (i_acc_rd_bank),
      .i_drain_addr (i_acc_rd_addr),
      .o_drain_data (o_acc_rd_data)
  );

  // Assertions
`ifndef SYNTHESIS
  a_core_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid && !in_ready |=> in_valid);
  a_core_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fft_valid && !fft_ready |=> fft_valid && $stable(
      {fft_re, fft_im, fft_ch}
  ));
`endif

endmodule
