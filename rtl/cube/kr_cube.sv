// ============================================================================
// kr_cube.sv : corner-turn cube writer with staging FIFO
// ============================================================================

module kr_cube
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  frame_cfg_t [       NCTX-1:0] i_ctx_cfg,
    // From kr_rfft
    input  logic                         i_word_valid,
    output logic                         o_word_ready,
    input  rbin_word_t                   i_word,
    // Write client
    output logic                         o_wreq_valid,
    input  logic                         i_wreq_ready,
    output mem_req_t                     o_wreq,
    output logic                         o_wdata_valid,
    input  logic                         i_wdata_ready,
    output mem_wdata_t                   o_wdata,
    input  logic                         i_bresp_valid,
    input  mem_bresp_t                   i_bresp,
    // Every write of a frame acknowledged
    output logic                         o_acq_done_valid,
    output logic       [      CTX_W-1:0] o_acq_done_ctx,
    output logic       [ECC_TOTAL_W-1:0] o_acq_done_ecc_corr,
    output logic       [ECC_TOTAL_W-1:0] o_acq_done_ecc_uncorr
);

  // ==========================================================================
  // Address pipeline
  // ==========================================================================

  logic                       stage_push;
  stage_entry_t               stage_in;
  logic         [AHEAD_W-1:0] stage_ahead;
  logic                       stage_ready;
  logic                       req_push;
  req_entry_t                 req_in;
  logic                       req_ready;
  logic                       req_room;

  kr_cube_pipe u_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_cfg    (i_ctx_cfg),
      .i_word_valid (i_word_valid),
      .o_word_ready (o_word_ready),
      .i_word       (i_word),
      .o_stage_push (stage_push),
      .o_stage_entry(stage_in),
      .o_stage_ahead(stage_ahead),
      .i_stage_ready(stage_ready),
      .o_req_push   (req_push),
      .o_req_entry  (req_in),
      .i_req_ready  (req_ready),
      .i_req_room   (req_room)
  );

  // ==========================================================================
  // Staging and request FIFOs
  // ==========================================================================

  logic                                   stage_valid;
  logic                                   stage_pop;
  stage_entry_t                           stage_out;
  logic         [      STAGE_COUNT_W-1:0] stage_count;
  logic                                   ecc_valid;
  logic         [              CTX_W-1:0] ecc_ctx;
  logic         [        ECC_COUNT_W-1:0] ecc_corr;
  logic         [        ECC_COUNT_W-1:0] ecc_uncorr;
  logic                                   req_valid;
  req_entry_t                             req_out;
  logic         [$clog2(REQ_DEPTH+1)-1:0] req_count;

  kr_cube_stage u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (stage_push),
      .i_entry     (stage_in),
      .i_ahead     (stage_ahead),
      .o_ready     (stage_ready),
      .o_valid     (stage_valid),
      .i_pop       (stage_pop),
      .o_entry     (stage_out),
      .o_count     (stage_count),
      .o_ecc_valid (ecc_valid),
      .o_ecc_ctx   (ecc_ctx),
      .o_ecc_corr  (ecc_corr),
      .o_ecc_uncorr(ecc_uncorr)
  );

  kr_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(req_entry_t))
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_push),
      .o_ready(req_ready),
      .i_data (req_in),
      .o_valid(req_valid),
      .i_ready(i_wreq_ready),
      .o_data (req_out),
      .o_count(req_count)
  );

  // Room for the requests of the words in the address pipeline
  assign req_room = (req_count <= $bits(req_count)'(REQ_DEPTH - REQ_RESERVE));

  // ==========================================================================
  // Write requests and data beats
  // ==========================================================================

  logic              req_fire;
  logic              data_fire;
  logic              beat_hi_r;
  logic [OWED_W-1:0] beats_owed_r;

  assign o_wreq_valid = req_valid;
  assign o_wreq = req_out.req;
  assign req_fire = req_valid && i_wreq_ready;

  // Data waits for its request, so the manager never holds beats it cannot
  // place. Beats are counted against the request lengths rather than the
  // staged last flag, which an uncorrected error may have changed.
  assign o_wdata_valid = stage_valid && (beats_owed_r != '0);
  assign o_wdata.data  = beat_hi_r ? stage_out.data[ENTRY_W-1:AXI_DATA_W] :
                                     stage_out.data[AXI_DATA_W-1:0];
  assign o_wdata.strb = '1;
  assign o_wdata.last = beat_hi_r && stage_out.last;
  assign data_fire = o_wdata_valid && i_wdata_ready;
  assign stage_pop = data_fire && beat_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_hi_r    <= 1'b0;
      beats_owed_r <= '0;
    end else begin
      if (data_fire) beat_hi_r <= !beat_hi_r;
      beats_owed_r <= beats_owed_r + (req_fire ? OWED_W'(req_out.req.len) + 1'b1 : '0) -
                      OWED_W'(data_fire);
    end
  end

  // ==========================================================================
  // Frame completion
  // ==========================================================================

  // Error responses are counted like any other, because kr_ctl records them
  logic unused_bresp_err;

  assign unused_bresp_err = i_bresp.err;

  // The staged context is needed only for the ECC counts
  logic [CTX_W-1:0] unused_stage_ctx;

  assign unused_stage_ctx = stage_out.ctx;

  kr_cube_done u_done (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_fire       (req_fire),
      .i_req_ctx        (req_out.req.ctx),
      .i_req_eof        (req_out.eof),
      .i_bresp_valid    (i_bresp_valid),
      .i_bresp_ctx      (i_bresp.ctx),
      .i_ecc_valid      (ecc_valid),
      .i_ecc_ctx        (ecc_ctx),
      .i_ecc_corr       (ecc_corr),
      .i_ecc_uncorr     (ecc_uncorr),
      .o_done_valid     (o_acq_done_valid),
      .o_done_ctx       (o_acq_done_ctx),
      .o_done_ecc_corr  (o_acq_done_ecc_corr),
      .o_done_ecc_uncorr(o_acq_done_ecc_uncorr)
  );

  // Assertions
`ifndef SYNTHESIS
  logic       word_held_r;
  rbin_word_t word_prev_r;
  logic       wreq_held_r;
  mem_req_t   wreq_prev_r;
  logic       wdata_held_r;
  mem_wdata_t wdata_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_held_r  <= 1'b0;
      wreq_held_r  <= 1'b0;
      wdata_held_r <= 1'b0;
    end else begin
      word_held_r  <= i_word_valid && !o_word_ready;
      wreq_held_r  <= o_wreq_valid && !i_wreq_ready;
      wdata_held_r <= o_wdata_valid && !i_wdata_ready;
    end
    word_prev_r  <= i_word;
    wreq_prev_r  <= o_wreq;
    wdata_prev_r <= o_wdata;
  end

  a_data_after_request :
  assert property (@(posedge i_clk) !i_rst_n || !o_wdata_valid || (beats_owed_r != '0));
  a_owed_in_range :
  assert property (@(posedge i_clk) !i_rst_n || (beats_owed_r <= OWED_W'(2 * STAGE_DEPTH + 8)));
  a_request_data_staged :
  assert property (@(posedge i_clk) !i_rst_n || !o_wreq_valid || (stage_count != '0));
  a_word_hold :
  assert property (@(posedge i_clk) !i_rst_n || !word_held_r ||
                   (i_word_valid && (i_word == word_prev_r)));
  a_wreq_hold :
  assert property (@(posedge i_clk) !i_rst_n || !wreq_held_r ||
                   (o_wreq_valid && (o_wreq == wreq_prev_r)));
  a_wdata_hold :
  assert property (@(posedge i_clk) !i_rst_n || !wdata_held_r ||
                   (o_wdata_valid && (o_wdata == wdata_prev_r)));
  a_queues_sized :
  assert property (@(posedge i_clk) !i_rst_n || ($bits(stage_count)'(req_count) <= stage_count));
`endif

endmodule
