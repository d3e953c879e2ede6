// ============================================================================
// kr_ctl_pcw.sv : point-cloud record writer
// ============================================================================

module kr_ctl_pcw
  import kr_pkg::*, kr_ctl_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Frame
    input  logic                     i_proc_start,
    input  logic       [  CTX_W-1:0] i_proc_ctx,
    input  logic       [ PAGE_W-1:0] i_pc_page,
    input  logic       [  DET_W-1:0] i_record_limit,
    input  logic                     i_abort,
    // Records
    input  logic                     i_pc_valid,
    output logic                     o_pc_ready,
    input  pc_item_t                 i_pc,
    // Write client
    output logic                     o_wreq_valid,
    input  logic                     i_wreq_ready,
    output mem_req_t                 o_wreq,
    output logic                     o_wdata_valid,
    input  logic                     i_wdata_ready,
    output mem_wdata_t               o_wdata,
    input  logic                     i_bresp_valid,
    // Frame closed
    output logic                     o_done,
    output logic       [COUNT_W-1:0] o_records,
    output logic       [COUNT_W-1:0] o_dropped,
    output logic       [COUNT_W-1:0] o_refined
);

  localparam int REC_W = $bits(pc_rec_t);
  localparam int REC_BYTES = REC_W / 8;
  localparam int BURST_RECORDS_W = 5;
  localparam int BURST_INDEX_W = DET_W - BURST_RECORDS_W;
  localparam int BURST_BYTES_LOG2 = 9;
  localparam int OUT_W = $clog2(AXI_WR_MAX + 1) + 1;

  typedef enum logic [2:0] {
    PCW_IDLE,
    PCW_RUN,
    PCW_FLUSH,
    PCW_REQ,
    PCW_DRAIN
  } pcw_state_e;

  // ==========================================================================
  // Record intake
  // ==========================================================================

  pcw_state_e                     state_r;
  logic       [        CTX_W-1:0] ctx_r;
  logic       [       PAGE_W-1:0] page_r;
  logic       [        DET_W-1:0] limit_r;
  logic       [        DET_W-1:0] count_r;
  logic                           even_valid_r;
  pc_rec_t                        even_r;
  logic       [    BURST_LEN_W:0] burst_beats_r;
  logic       [BURST_INDEX_W-1:0] burst_index_r;
  logic                           beat_valid_r;
  mem_wdata_t                     beat_r;
  logic                           req_valid_r;
  mem_req_t                       req_r;
  logic       [        OUT_W-1:0] outstanding_r;
  logic                           done_r;
  logic                           out_free;
  logic                           take;
  logic                           keep;
  logic                           drop;
  logic                           refined;
  logic                           beat_push;
  logic                           burst_full;

  assign out_free = !beat_valid_r && !req_valid_r;
  assign o_pc_ready = (state_r == PCW_IDLE) || ((state_r == PCW_RUN) && out_free);
  assign take = i_pc_valid && o_pc_ready && (state_r == PCW_RUN) && !i_pc.eof;
  assign keep = take && (count_r < limit_r);
  assign drop = take && !keep;
  // Every detection sent to refinement yields one first record, either refined
  // or a fallback that carries REFINE_REQUESTED without REFINE_SKIPPED
  assign refined = take && (i_pc.rec.src_index == '0) &&
                   (i_pc.rec.flags[PC_FLAG_REFINED] ||
                    (i_pc.rec.flags[PC_FLAG_REFINE_REQ] && !i_pc.rec.flags[PC_FLAG_REFINE_SKIP]));
  assign beat_push = (keep && even_valid_r) || ((state_r == PCW_FLUSH) && out_free && even_valid_r);
  assign burst_full = beat_push && (burst_beats_r == (BURST_LEN_W + 1)'(BURST_MAX - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PCW_IDLE;
      ctx_r         <= '0;
      page_r        <= '0;
      limit_r       <= '0;
      count_r       <= '0;
      even_valid_r  <= 1'b0;
      burst_beats_r <= '0;
      burst_index_r <= '0;
      beat_valid_r  <= 1'b0;
      req_valid_r   <= 1'b0;
      outstanding_r <= '0;
      done_r        <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_wdata_ready) beat_valid_r <= 1'b0;
      if (i_wreq_ready) req_valid_r <= 1'b0;
      outstanding_r <= outstanding_r + OUT_W'(o_wreq_valid && i_wreq_ready) - OUT_W'(i_bresp_valid);

      // Records pair up into beats
      if (keep) begin
        count_r <= count_r + 1'b1;
        if (!even_valid_r) begin
          even_valid_r <= 1'b1;
        end
      end
      if (beat_push) begin
        even_valid_r  <= 1'b0;
        beat_valid_r  <= 1'b1;
        burst_beats_r <= burst_beats_r + 1'b1;
      end

      // Full burst
      if (burst_full) begin
        req_valid_r   <= 1'b1;
        burst_beats_r <= '0;
        burst_index_r <= burst_index_r + 1'b1;
      end

      case (state_r)
        PCW_IDLE: begin
          if (i_proc_start) begin
            state_r       <= PCW_RUN;
            ctx_r         <= i_proc_ctx;
            page_r        <= i_pc_page;
            limit_r       <= i_record_limit;
            count_r       <= '0;
            even_valid_r  <= 1'b0;
            burst_beats_r <= '0;
            burst_index_r <= '0;
          end
        end
        PCW_RUN: begin
          if (i_abort || (i_pc_valid && o_pc_ready && i_pc.eof)) state_r <= PCW_FLUSH;
        end
        PCW_FLUSH: begin
          if (out_free && !even_valid_r) state_r <= PCW_REQ;
        end
        PCW_REQ: begin
          if (out_free) begin
            if (burst_beats_r != '0) begin
              req_valid_r   <= 1'b1;
              burst_beats_r <= '0;
            end
            state_r <= PCW_DRAIN;
          end
        end
        PCW_DRAIN: begin
          if (!req_valid_r && (outstanding_r == '0)) begin
            state_r <= PCW_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= PCW_IDLE;
      endcase
    end
  end

  // Beat and request payload
  always_ff @(posedge i_clk) begin
    if (keep && !even_valid_r) even_r <= i_pc.rec;
    if (beat_push) begin
      if (keep) begin
        beat_r.data <= {i_pc.rec, even_r};
        beat_r.strb <= '1;
      end else begin
        beat_r.data <= {REC_W'(0), even_r};
        beat_r.strb <= {{REC_BYTES{1'b0}}, {REC_BYTES{1'b1}}};
      end
      beat_r.last <= 1'b0;
    end
    if (burst_full || ((state_r == PCW_REQ) && out_free)) begin
      req_r.addr <= {
        page_r + PAGE_W'(burst_index_r[BURST_INDEX_W-1:12-BURST_BYTES_LOG2]),
        burst_index_r[11-BURST_BYTES_LOG2:0],
        BURST_BYTES_LOG2'(0)
      };
      req_r.len <= BURST_LEN_W'(burst_beats_r - (burst_full ? (BURST_LEN_W + 1)'(0) : (BURST_LEN_W + 1)'(1)));
      req_r.ctx <= ctx_r;
    end
  end

  assign o_wreq_valid  = req_valid_r;
  assign o_wreq        = req_r;
  assign o_wdata_valid = beat_valid_r;
  assign o_wdata       = beat_r;
  assign o_done        = done_r;
  assign o_records     = COUNT_W'(count_r);

  // ==========================================================================
  // Counters
  // ==========================================================================

  kr_ctl_counter u_dropped (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_proc_start),
      .i_inc  (drop),
      .o_count(o_dropped)
  );

  kr_ctl_counter u_refined (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_proc_start),
      .i_inc  (refined),
      .o_count(o_refined)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wreq_valid && !i_wreq_ready |=> o_wreq_valid && $stable(
      o_wreq
  ));
  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wdata_valid && !i_wdata_ready |=> o_wdata_valid && $stable(
      o_wdata
  ));
  a_burst_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   burst_beats_r <= (BURST_LEN_W + 1)'(BURST_MAX));
  a_no_response_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bresp_valid |-> outstanding_r != '0);
  a_record_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= limit_r);
  a_item_of_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_pc.ctx == ctx_r);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_proc_start |-> state_r == PCW_IDLE);
`endif

endmodule
