// ============================================================================
// kr_ctl_sched_formal.sv : frame context proof harness
// ============================================================================

module kr_ctl_sched_formal
  import kr_pkg::*;
#(
    localparam int INDEX_W  = 13,
    localparam int CLIENT_W = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // Descriptor ring
    input logic                      i_desc_valid,
    input logic                      i_desc_ok,
    input logic       [ INDEX_W-1:0] i_desc_index,
    input frame_cfg_t                i_desc_cfg,
    // Front end
    input logic                      i_frame_start,
    input logic       [   CTX_W-1:0] i_frame_start_ctx,
    input logic                      i_acq_end_valid,
    input logic       [   CTX_W-1:0] i_acq_end_ctx,
    input input_err_e                i_acq_end_err,
    input logic       [        12:0] i_acq_end_chirp,
    input logic                      i_acq_done_valid,
    input logic       [   CTX_W-1:0] i_acq_done_ctx,
    input logic       [        15:0] i_acq_done_ecc_uncorr,
    // Back end
    input logic                      i_proc_idle,
    input logic                      i_det_eof,
    input logic                      i_det_overflow,
    input logic                      i_pcw_done,
    input logic       [    NCTX-1:0] i_mem_ctx_busy,
    input logic                      i_rd_err_valid,
    input logic       [CLIENT_W-1:0] i_rd_err_client,
    input logic       [   CTX_W-1:0] i_rd_err_ctx,
    input logic       [         1:0] i_rd_err_resp,
    input logic                      i_wr_err_valid,
    input logic       [CLIENT_W-1:0] i_wr_err_client,
    input logic       [   CTX_W-1:0] i_wr_err_ctx,
    input logic       [         1:0] i_wr_err_resp,
    // Status record client
    input logic                      i_wreq_ready,
    input logic                      i_wdata_ready,
    input logic                      i_bresp_valid
);

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                             acquiring;
  logic                             processing;
  logic       [      NCTX-1:0]      ctx_busy;
  logic       [      NCTX-1:0]      ctx_started;

  frame_cfg_t [      NCTX-1:0]      ctx_desc;
  logic       [  NCFG_RAM-1:0][1:0] bank_latched;
  logic       [  NCFG_RAM-1:0][1:0] bank_latched_next;

  logic                             retire;
  logic                             retire_overflow;
  logic                             retire_error;
  logic                             status_err;
  logic       [           7:0]      status_err_code;
  logic       [AXI_ADDR_W-1:0]      status_err_addr;
  logic       [   INDEX_W-1:0]      status_err_index;
  logic       [          15:0]      status_err_frame_id;

  logic                             ctx_free;
  logic       [     CTX_W-1:0]      ctx_next;
  logic                             arm_valid;
  logic       [     CTX_W-1:0]      arm_ctx;
  logic                             acq_abort;
  logic       [     CTX_W-1:0]      acq_abort_ctx;
  logic                             proc_start;
  logic       [     CTX_W-1:0]      proc_ctx;
  logic                             proc_abort;
  logic                             wreq_valid;
  mem_req_t                         wreq;
  logic                             wdata_valid;
  mem_wdata_t                       wdata;

  kr_ctl_sched u_sched (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_desc_valid         (i_desc_valid),
      .i_desc_ok            (i_desc_ok),
      .i_desc_index         (i_desc_index),
      .i_desc_cfg           (i_desc_cfg),
      .o_ctx_free           (ctx_free),
      .o_ctx_next           (ctx_next),
      .o_ctx_desc           (ctx_desc),
      .o_ctx_busy           (ctx_busy),
      .o_ctx_started        (ctx_started),
      .o_acquiring          (acquiring),
      .o_processing         (processing),
      .o_bank_latched       (bank_latched),
      .o_bank_latched_next  (bank_latched_next),
      .o_arm_valid          (arm_valid),
      .o_arm_ctx            (arm_ctx),
      .i_frame_start        (i_frame_start),
      .i_frame_start_ctx    (i_frame_start_ctx),
      .o_acq_abort          (acq_abort),
      .o_acq_abort_ctx      (acq_abort_ctx),
      .i_acq_end_valid      (i_acq_end_valid),
      .i_acq_end_ctx        (i_acq_end_ctx),
      .i_acq_end_err        (i_acq_end_err),
      .i_acq_end_chirp      (i_acq_end_chirp),
      .i_acq_end_sat_count  ('0),
      .i_acq_end_blank_count('0),
      .i_acq_done_valid     (i_acq_done_valid),
      .i_acq_done_ctx       (i_acq_done_ctx),
      .i_acq_done_ecc_corr  ('0),
      .i_acq_done_ecc_uncorr(i_acq_done_ecc_uncorr),
      .o_proc_start         (proc_start),
      .o_proc_ctx           (proc_ctx),
      .o_proc_abort         (proc_abort),
      .i_proc_idle          (i_proc_idle),
      .i_det_total          ('0),
      .i_det_overflow       (i_det_overflow),
      .i_det_eof            (i_det_eof),
      .i_pcw_done           (i_pcw_done),
      .i_pcw_records        ('0),
      .i_pcw_dropped        ('0),
      .i_pcw_refined        ('0),
      .i_mem_ctx_busy       (i_mem_ctx_busy),
      .i_rd_err_valid       (i_rd_err_valid),
      .i_rd_err_client      (i_rd_err_client),
      .i_rd_err_ctx         (i_rd_err_ctx),
      .i_rd_err_resp        (i_rd_err_resp),
      .i_rd_err_addr        ('0),
      .i_wr_err_valid       (i_wr_err_valid),
      .i_wr_err_client      (i_wr_err_client),
      .i_wr_err_ctx         (i_wr_err_ctx),
      .i_wr_err_resp        (i_wr_err_resp),
      .i_wr_err_addr        ('0),
      .o_wreq_valid         (wreq_valid),
      .i_wreq_ready         (i_wreq_ready),
      .o_wreq               (wreq),
      .o_wdata_valid        (wdata_valid),
      .i_wdata_ready        (i_wdata_ready),
      .o_wdata              (wdata),
      .i_bresp_valid        (i_bresp_valid),
      .o_retire             (retire),
      .o_retire_overflow    (retire_overflow),
      .o_retire_error       (retire_error),
      .o_status_err         (status_err),
      .o_status_err_code    (status_err_code),
      .o_status_err_addr    (status_err_addr),
      .o_status_err_index   (status_err_index),
      .o_status_err_frame_id(status_err_frame_id)
  );

  // Outputs outside the proved properties
  logic unused_outputs;

  assign unused_outputs = ^{
      acquiring,
      processing,
      ctx_busy,
      ctx_started,
      ctx_desc,
      bank_latched,
      bank_latched_next,
      retire,
      retire_overflow,
      retire_error,
      status_err,
      status_err_code,
      status_err_addr,
      status_err_index,
      status_err_frame_id,
      ctx_next,
      acq_abort,
      acq_abort_ctx,
      proc_start,
      proc_ctx,
      proc_abort,
      wreq,
      wdata
  };

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic       first_r = 1'b1;
  logic [1:0] aw_open_r;
  logic [1:0] w_open_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Status bursts with address and last data beat taken, not yet answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + 2'(wreq_valid && i_wreq_ready) - 2'(i_bresp_valid);
      w_open_r  <= w_open_r + 2'(wdata_valid && i_wdata_ready && wdata.last) - 2'(i_bresp_valid);
    end
  end

  // Reset in the first cycle, free afterwards
  e_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Frame start only for the armed context
  e_start_of_armed :
  assume property (@(posedge i_clk) !i_frame_start || (arm_valid && (i_frame_start_ctx == arm_ctx)));

  // Descriptor only into a free context
  e_desc_has_context :
  assume property (@(posedge i_clk) !i_desc_valid || ctx_free);

  // One write response per complete status burst
  e_bresp_after_burst :
  assume property (@(posedge i_clk) !i_bresp_valid ||
                   ((aw_open_r != '0) && (w_open_r != '0) && i_rst_n));

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // State codes of kr_ctl_sched
  localparam logic [3:0] STATE_FREE = 4'd0;
  localparam logic [3:0] STATE_FETCHED = 4'd1;
  localparam logic [3:0] STATE_ARMED = 4'd2;
  localparam logic [3:0] STATE_ACQUIRING = 4'd3;
  localparam logic [3:0] STATE_PROCESSING = 4'd6;
  localparam logic [3:0] STATE_STATUS = 4'd8;
  localparam int COUNT_W = $clog2(NCTX + 1);

  // Busy contexts form a ring from the retire pointer to the allocation pointer
  logic ring_ok;

  assign ring_ok = (u_sched.count_r <= COUNT_W'(NCTX)) &&
      (u_sched.alloc_r == u_sched.retire_r + CTX_W'(u_sched.count_r));

  logic [NCTX-1:0] context_ok;

  for (genvar x = 0; x < NCTX; x++) begin : g_context
    logic [3:0] state;
    logic [CTX_W-1:0] age;

    assign state = 4'(u_sched.state_r[x]);
    assign age = CTX_W'(x) - u_sched.retire_r;
    assign context_ok[x] = (state <= STATE_STATUS) &&
        (ctx_busy[x] == (COUNT_W'(age) < u_sched.count_r)) &&
        (!ctx_started[x] || (state > STATE_ARMED)) &&
        (ctx_started[x] || (state < STATE_ACQUIRING) || (state > STATE_PROCESSING)) &&
        ((state != STATE_STATUS) || (u_sched.status_busy_r && (u_sched.retire_r == CTX_W'(x))));
  end

  // The status burst of the retiring context against the environment counts
  logic status_ok;

  assign status_ok = u_sched.status_busy_r ?
      ((4'(u_sched.state_r[u_sched.retire_r]) == STATE_STATUS) &&
       (u_sched.status_beats_r <= 2'd2) &&
       (u_sched.status_beat_r == (u_sched.status_beats_r != 2'd2)) &&
       (aw_open_r == {1'b0, !u_sched.status_req_r}) &&
       (w_open_r == {1'b0, u_sched.status_beats_r == '0})) :
      (!u_sched.status_req_r && (u_sched.status_beats_r == '0) &&
       (aw_open_r == '0) && (w_open_r == '0));

  f_ring :
  assert property (@(posedge i_clk) !i_rst_n || ring_ok);
  f_context :
  assert property (@(posedge i_clk) !i_rst_n || (context_ok == '1));
  f_status :
  assert property (@(posedge i_clk) !i_rst_n || status_ok);

endmodule
