// ============================================================================
// kr_ctl_ring.sv : descriptor fetch and field checks
// ============================================================================

module kr_ctl_ring
  import kr_pkg::*, kr_ctl_pkg::*;
#(
    parameter  int NR_MAX  = kr_pkg::NR_MAX,
    parameter  int ND_MAX  = kr_pkg::ND_MAX,
    localparam int INDEX_W = RING_INDEX_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Ring registers
    input  logic                            i_enable,
    input  logic       [        PAGE_W-1:0] i_ring_page,
    input  logic       [LOG2_ENTRIES_W-1:0] i_log2_entries,
    input  logic       [       INDEX_W-1:0] i_ring_tail,
    input  logic       [       INDEX_W-1:0] i_ring_head,
    input  logic                            i_ring_restart,
    input  logic                            i_ring_halted,
    output logic                            o_fetch_busy,
    // Context for the next descriptor
    input  logic                            i_ctx_free,
    input  logic       [         CTX_W-1:0] i_ctx_next,
    // Read client
    output logic                            o_rreq_valid,
    input  logic                            i_rreq_ready,
    output mem_req_t                        o_rreq,
    input  logic                            i_rdata_valid,
    output logic                            o_rdata_ready,
    input  mem_rdata_t                      i_rdata,
    input  logic                            i_rd_err_valid,
    input  logic       [               1:0] i_rd_err_resp,
    // Checked descriptor
    output logic                            o_desc_valid,
    output logic                            o_desc_ok,
    output logic       [       INDEX_W-1:0] o_desc_index,
    output frame_cfg_t                      o_desc_cfg,
    // Fetch error
    output logic                            o_fetch_err,
    output logic       [      STATUS_W-1:0] o_fetch_err_code,
    output logic       [    AXI_ADDR_W-1:0] o_fetch_err_addr,
    output logic       [       INDEX_W-1:0] o_fetch_err_index
);

  localparam int DESC_WORDS = 16;
  localparam int DESC_WORD_W = 32;
  localparam int BEAT_WORDS = AXI_DATA_W / DESC_WORD_W;
  localparam int SPAN_W = 6;
  localparam int DESC_BYTES_LOG2 = 6;
  localparam logic [BURST_LEN_W-1:0] DESC_LEN = BURST_LEN_W'(1);
  localparam int LOG2_NR_LIMIT = $clog2(NR_MAX);
  localparam int LOG2_ND_LIMIT = $clog2(ND_MAX);

  // Build sizes
  if (NR_MAX != (1 << LOG2_NR_LIMIT) || LOG2_NR_LIMIT < LOG2_NR_MIN ||
      LOG2_NR_LIMIT > LOG2_NR_MAX) begin : g_nr_max_check
    $error("NR_MAX must be a power of two from %0d to %0d", 1 << LOG2_NR_MIN, 1 << LOG2_NR_MAX);
  end
  if (ND_MAX != (1 << LOG2_ND_LIMIT) || LOG2_ND_LIMIT < LOG2_ND_MIN ||
      LOG2_ND_LIMIT > LOG2_ND_MAX) begin : g_nd_max_check
    $error("ND_MAX must be a power of two from %0d to %0d", 1 << LOG2_ND_MIN, 1 << LOG2_ND_MAX);
  end

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQ,
    FETCH_DATA,
    FETCH_CHECK
  } fetch_state_e;

  // ==========================================================================
  // Fetch sequence
  // ==========================================================================

  fetch_state_e                   state_r;
  logic         [    INDEX_W-1:0] fetch_r;
  logic                           restart_r;
  logic                           desc_valid_r;
  logic                           err_done_r;
  logic                           err_report_r;
  logic         [    INDEX_W-1:0] index_mask;
  logic         [    INDEX_W-2:0] slot;
  logic         [ AXI_ADDR_W-1:0] addr_r;
  logic         [      CTX_W-1:0] ctx_r;
  logic                           beat_r;
  logic                           err_r;
  logic         [            1:0] err_resp_r;
  logic                           err_seen_r;
  logic         [DESC_WORD_W-1:0] word_r       [DESC_WORDS];

  assign index_mask = INDEX_W'(((INDEX_W + 1)'(1) << i_log2_entries) - 1'b1);
  assign slot       = (INDEX_W - 1)'(fetch_r & index_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= FETCH_IDLE;
      fetch_r      <= '0;
      restart_r    <= 1'b0;
      err_report_r <= 1'b0;
      beat_r       <= 1'b0;
      err_r        <= 1'b0;
      err_resp_r   <= '0;
      err_seen_r   <= 1'b0;
    end else begin
      restart_r <= i_ring_restart;
      if (restart_r) fetch_r <= i_ring_head;

      // The first error response of a fetch is reported as the manager
      // reports it, not when the fetch ends, so that it reaches the error
      // registers with the same delay as a status write error.
      err_report_r <= i_rd_err_valid && !err_seen_r;
      if (i_rd_err_valid && !err_seen_r) begin
        err_resp_r <= i_rd_err_resp;
        err_seen_r <= 1'b1;
      end

      case (state_r)
        FETCH_IDLE: begin
          if (i_enable && !i_ring_halted && !err_done_r && i_ctx_free && !restart_r &&
              !desc_valid_r && (fetch_r != i_ring_tail)) begin
            state_r <= FETCH_REQ;
          end
        end
        FETCH_REQ: begin
          beat_r     <= 1'b0;
          err_r      <= 1'b0;
          err_seen_r <= 1'b0;
          if (i_rreq_ready) state_r <= FETCH_DATA;
        end
        FETCH_DATA: begin
          if (i_rdata_valid) begin
            beat_r <= 1'b1;
            if (i_rdata.err) err_r <= 1'b1;
            if (i_rdata.last) state_r <= FETCH_CHECK;
          end
        end
        FETCH_CHECK: begin
          state_r <= FETCH_IDLE;
          if (!err_r) fetch_r <= (fetch_r + 1'b1) & {index_mask[INDEX_W-2:0], 1'b1};
        end
        default: state_r <= FETCH_IDLE;
      endcase
    end
  end

  // Descriptor address: ring base plus 64 bytes per slot
  always_ff @(posedge i_clk) begin
    if (state_r == FETCH_IDLE) begin
      addr_r <= {
        i_ring_page + PAGE_W'(slot[INDEX_W-2:12-DESC_BYTES_LOG2]),
        slot[11-DESC_BYTES_LOG2:0],
        DESC_BYTES_LOG2'(0)
      };
      ctx_r <= i_ctx_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FETCH_DATA && i_rdata_valid) begin
      for (int w = 0; w < BEAT_WORDS; w++) begin
        word_r[int'(beat_r)*BEAT_WORDS+w] <= i_rdata.data[DESC_WORD_W*w+:DESC_WORD_W];
      end
    end
  end

  assign o_rreq_valid  = (state_r == FETCH_REQ);
  assign o_rreq.addr   = addr_r;
  assign o_rreq.len    = DESC_LEN;
  assign o_rreq.ctx    = ctx_r;
  assign o_rdata_ready = 1'b1;

  // ==========================================================================
  // Field checks
  // ==========================================================================

  frame_cfg_t               cfg;
  logic                     fields_ok;
  logic                     reserved_ok;
  logic        [SPAN_W-1:0] doppler_span;
  logic                     window_ok;

  desc_word0_t              word0;
  desc_word1_t              word1;
  desc_word2_t              word2;
  desc_word3_t              word3;

  assign word0 = word_r[0][$bits(desc_word0_t)-1:0];
  assign word1 = word_r[1][$bits(desc_word1_t)-1:0];
  assign word2 = word_r[2][$bits(desc_word2_t)-1:0];
  assign word3 = word_r[3][$bits(desc_word3_t)-1:0];

  always_comb begin
    cfg              = '0;
    cfg.frame_id     = word0.frame_id;
    cfg.log2_nr      = word0.log2_nr;
    cfg.log2_nd      = word0.log2_nd;
    cfg.num_tx       = word0.num_tx;
    cfg.pmap_en      = word0.pmap_en;
    cfg.refine_en    = word0.refine_en;
    cfg.dop_avg_en   = word0.dop_avg_en;
    cfg.cfar_type_d  = word1.cfar_type_d;
    cfg.cfar_type_r  = word1.cfar_type_r;
    cfg.train_d      = word1.train_d;
    cfg.guard_d      = word1.guard_d;
    cfg.train_r      = word1.train_r;
    cfg.guard_r      = word1.guard_r;
    cfg.rank_d       = word1.rank_d;
    cfg.rank_r       = word1.rank_r;
    cfg.det_limit    = word2.det_limit;
    cfg.refine_limit = word2.refine_limit;
    cfg.record_limit = word3.record_limit;
    cfg.log2_naz     = word3.log2_naz;
    cfg.log2_nel     = word3.log2_nel;
    cfg.rwin_bank    = word3.rwin_bank;
    cfg.dwin_bank    = word3.dwin_bank;
    cfg.cal_bank     = word3.cal_bank;
    cfg.steer_bank   = word3.steer_bank;
    cfg.ucode_bank   = word3.ucode_bank;
    cfg.cube_mant    = word3.cube_mant;
    cfg.cube_page    = word_r[4][PAGE_W-1:0];
    cfg.rexp_page    = word_r[5][PAGE_W-1:0];
    cfg.dexp_page    = word_r[6][PAGE_W-1:0];
    cfg.pmap_page    = word_r[7][PAGE_W-1:0];
    cfg.pc_page      = word_r[8][PAGE_W-1:0];
    cfg.status_page  = word_r[9][PAGE_W-1:0];
  end

  always_comb begin
    reserved_ok = !word_r[0][31] && !word_r[1][31] && (word_r[2][31:22] == '0) &&
                  (word_r[3][31:24] == '0);
    for (int w = 4; w < 10; w++) begin
      if (word_r[w][31:PAGE_W] != '0) reserved_ok = 1'b0;
    end
    for (int w = 10; w < DESC_WORDS; w++) begin
      if (word_r[w] != '0) reserved_ok = 1'b0;
    end
  end

  assign doppler_span = {cfg.train_d, 1'b1} + {1'b0, cfg.guard_d, 1'b0};
  assign window_ok    = (cfg.log2_nd > 4'd5) || ({1'b0, doppler_span} <= 7'd32);

  always_comb begin
    fields_ok = 1'b1;
    if (cfg.log2_nr < 4'(LOG2_NR_MIN) || cfg.log2_nr > 4'(LOG2_NR_LIMIT)) fields_ok = 1'b0;
    if (cfg.log2_nd < 4'(LOG2_ND_MIN) || cfg.log2_nd > 4'(LOG2_ND_LIMIT)) fields_ok = 1'b0;
    if (cfg.num_tx == '0 || cfg.num_tx > 4'(NTX_MAX)) fields_ok = 1'b0;
    if (cfg.train_d == '0 || cfg.train_d > 5'd16 || cfg.guard_d > 4'd8) fields_ok = 1'b0;
    if (cfg.train_r == '0 || cfg.train_r > 4'd8 || cfg.guard_r > 3'd4) fields_ok = 1'b0;
    if (cfg.rank_d >= {cfg.train_d, 1'b0}) fields_ok = 1'b0;
    if ({1'b0, cfg.rank_r} >= {1'b0, cfg.train_r, 1'b0}) fields_ok = 1'b0;
    if (cfg.det_limit == '0 || cfg.det_limit > DET_W'(DET_MAX)) fields_ok = 1'b0;
    if (cfg.refine_limit > cfg.det_limit) fields_ok = 1'b0;
    if (cfg.record_limit == '0 || cfg.record_limit > DET_W'(DET_MAX)) fields_ok = 1'b0;
    if (cfg.log2_naz < 3'd3) fields_ok = 1'b0;
    if (cfg.log2_nel > 3'd4) fields_ok = 1'b0;
    if (!window_ok) fields_ok = 1'b0;
    if (word3.cube_mant > MANT_8) fields_ok = 1'b0;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic                     desc_ok_r;
  frame_cfg_t               desc_cfg_r;
  logic       [INDEX_W-1:0] desc_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
      err_done_r   <= 1'b0;
    end else begin
      desc_valid_r <= (state_r == FETCH_CHECK) && !err_r;
      err_done_r   <= (state_r == FETCH_CHECK) && err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FETCH_CHECK) begin
      desc_ok_r    <= fields_ok && reserved_ok;
      desc_cfg_r   <= cfg;
      desc_index_r <= fetch_r;
    end
  end

  assign o_desc_valid      = desc_valid_r;
  assign o_desc_ok         = desc_ok_r;
  assign o_desc_cfg        = desc_cfg_r;
  assign o_desc_index      = desc_index_r;
  assign o_fetch_err       = err_report_r;
  assign o_fetch_busy      = (state_r != FETCH_IDLE) || desc_valid_r || err_done_r;
  assign o_fetch_err_code  = (err_resp_r == RESP_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
  assign o_fetch_err_addr  = addr_r;
  assign o_fetch_err_index = fetch_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq
  ));
  a_data_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdata_valid |-> state_r == FETCH_DATA);
  a_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rdata_valid && i_rdata.last |-> beat_r);
  a_halt_stops_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == FETCH_IDLE && (err_done_r || i_ring_halted) |=> state_r == FETCH_IDLE);
  a_restart_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ring_restart |-> state_r == FETCH_IDLE && !desc_valid_r && !err_done_r);
  a_err_report_in_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_err_valid |-> state_r == FETCH_DATA);
  a_err_reported_before_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == FETCH_CHECK && err_r |-> err_seen_r);
  a_one_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_report_r |=> !err_report_r);
  a_fetch_not_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid |-> i_ctx_free);
  a_mode_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_valid && o_desc_ok |-> o_desc_cfg.cube_mant != 2'd3);
  a_size_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_valid && o_desc_ok |-> o_desc_cfg.log2_nr <= 4'(LOG2_NR_LIMIT) &&
                   o_desc_cfg.log2_nd <= 4'(LOG2_ND_LIMIT));

  // A fetch is decided with ENABLE set, even when ENABLE clears in that edge
  a_fetch_start_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FETCH_REQ) && $past(
      state_r == FETCH_IDLE
  ) |-> $past(
      i_enable
  ) && o_fetch_busy);
  c_ctl_enable_clear_at_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FETCH_REQ) && $past(
      state_r == FETCH_IDLE
  ) && !i_enable);
`endif

endmodule
