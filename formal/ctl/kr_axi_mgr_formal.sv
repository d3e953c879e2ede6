// ============================================================================
// kr_axi_mgr_formal.sv : AXI manager proof harness
// ============================================================================

module kr_axi_mgr_formal
  import kr_pkg::*;
#(
    parameter  int NUM_RD       = 3,
    parameter  int NUM_WR       = 4,
    parameter  int WR_MAX       = 2,
    parameter  int BUF_BEATS    = 4,
    parameter  int WR_LEN_LIMIT = 1,
    parameter  int RD_LEN_LIMIT = 1,
    parameter  int OUT_DEPTH    = 8,
    parameter  int LATENCY      = 2,
    parameter  int STOP_BOUND   = 30,
    parameter  int RD_ID_W      = 2,
    localparam int CLIENT_W     = 2,
    localparam int WAIT_W       = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_track,
    input logic                        i_stop,
    input logic                        i_acquiring,
    input logic       [    NUM_RD-1:0] i_rreq_valid,
    input mem_req_t   [    NUM_RD-1:0] i_rreq,
    input logic       [    NUM_RD-1:0] i_rdata_ready,
    input logic       [    NUM_WR-1:0] i_wreq_valid,
    input mem_req_t   [    NUM_WR-1:0] i_wreq,
    input logic       [    NUM_WR-1:0] i_wdata_valid,
    input mem_wdata_t [    NUM_WR-1:0] i_wdata,
    input logic                        i_axi_awready,
    input logic                        i_axi_wready,
    input logic                        i_axi_bvalid,
    input logic       [  AXI_ID_W-1:0] i_axi_bid,
    input logic       [           1:0] i_axi_bresp,
    input logic                        i_axi_arready,
    input logic                        i_axi_rvalid,
    input logic       [  AXI_ID_W-1:0] i_axi_rid,
    input logic       [AXI_DATA_W-1:0] i_axi_rdata,
    input logic       [           1:0] i_axi_rresp
);

  localparam int NUM_IDS = 1 << RD_ID_W;
  localparam int OWED_W = AXI_LEN_W + 1;
  localparam int BURSTS_W = $clog2(WR_MAX + 1) + 1;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                                    axi_idle;
  logic       [      NCTX-1:0]             ctx_busy;
  logic       [    NUM_RD-1:0]             rreq_ready;
  logic       [    NUM_RD-1:0]             rdata_valid;
  mem_rdata_t [    NUM_RD-1:0]             rdata;
  logic       [    NUM_WR-1:0]             wreq_ready;
  logic       [    NUM_WR-1:0]             wdata_ready;
  logic       [    NUM_WR-1:0]             bresp_valid;
  mem_bresp_t [    NUM_WR-1:0]             bresp;
  logic                                    rd_err_valid;
  logic       [  CLIENT_W-1:0]             rd_err_client;
  logic       [     CTX_W-1:0]             rd_err_ctx;
  logic       [           1:0]             rd_err_resp;
  logic       [AXI_ADDR_W-1:0]             rd_err_addr;
  logic                                    wr_err_valid;
  logic       [  CLIENT_W-1:0]             wr_err_client;
  logic       [     CTX_W-1:0]             wr_err_ctx;
  logic       [           1:0]             wr_err_resp;
  logic       [AXI_ADDR_W-1:0]             wr_err_addr;
  logic                                    awvalid;
  logic       [  AXI_ID_W-1:0]             awid;
  logic       [AXI_ADDR_W-1:0]             awaddr;
  logic       [ AXI_LEN_W-1:0]             awlen;
  logic       [           2:0]             awsize;
  logic       [           1:0]             awburst;
  logic       [           3:0]             awcache;
  logic       [           2:0]             awprot;
  logic                                    wvalid;
  logic       [AXI_DATA_W-1:0]             wdata;
  logic       [AXI_STRB_W-1:0]             wstrb;
  logic                                    wlast;
  logic                                    bready;
  logic                                    arvalid;
  logic       [  AXI_ID_W-1:0]             arid;
  logic       [AXI_ADDR_W-1:0]             araddr;
  logic       [ AXI_LEN_W-1:0]             arlen;
  logic       [           2:0]             arsize;
  logic       [           1:0]             arburst;
  logic       [           3:0]             arcache;
  logic       [           2:0]             arprot;
  logic                                    rready;
  logic                                    rlast;
  logic       [   NUM_IDS-1:0][OWED_W-1:0] owed_r;

  assign rlast = (owed_r[i_axi_rid[RD_ID_W-1:0]] == OWED_W'(1));

  kr_axi_mgr #(
      .NUM_RD      (NUM_RD),
      .NUM_WR      (NUM_WR),
      .RD_LIMIT_0  (1),
      .RD_LIMIT_1  (1),
      .RD_LIMIT_2  (1),
      .WR_RESERVED (1),
      .WR_BUF_BEATS(BUF_BEATS),
      .WR_MAX      (WR_MAX),
      .RD_ID_W     (RD_ID_W)
  ) u_mgr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (i_stop),
      .i_acquiring    (i_acquiring),
      .o_axi_idle     (axi_idle),
      .o_ctx_busy     (ctx_busy),
      .i_rreq_valid   (i_rreq_valid),
      .o_rreq_ready   (rreq_ready),
      .i_rreq         (i_rreq),
      .o_rdata_valid  (rdata_valid),
      .i_rdata_ready  (i_rdata_ready),
      .o_rdata        (rdata),
      .i_wreq_valid   (i_wreq_valid),
      .o_wreq_ready   (wreq_ready),
      .i_wreq         (i_wreq),
      .i_wdata_valid  (i_wdata_valid),
      .o_wdata_ready  (wdata_ready),
      .i_wdata        (i_wdata),
      .o_bresp_valid  (bresp_valid),
      .o_bresp        (bresp),
      .o_rd_err_valid (rd_err_valid),
      .o_rd_err_client(rd_err_client),
      .o_rd_err_ctx   (rd_err_ctx),
      .o_rd_err_resp  (rd_err_resp),
      .o_rd_err_addr  (rd_err_addr),
      .o_wr_err_valid (wr_err_valid),
      .o_wr_err_client(wr_err_client),
      .o_wr_err_ctx   (wr_err_ctx),
      .o_wr_err_resp  (wr_err_resp),
      .o_wr_err_addr  (wr_err_addr),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (rlast)
  );

  // Client buffer depth of the reorder buffer, lowered in the stop tasks
  defparam u_mgr.u_rob.OUT_DEPTH = OUT_DEPTH;

  kr_axi_mgr_props #(
      .STOP_BOUND(STOP_BOUND),
      .COUNT_W   (8)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_track       (i_track),
      .i_stop        (i_stop),
      .i_axi_idle    (axi_idle),
      .i_arvalid     (arvalid),
      .i_arready     (i_axi_arready),
      .i_arid        (arid),
      .i_rvalid      (i_axi_rvalid),
      .i_rready      (rready),
      .i_rid         (i_axi_rid),
      .i_rresp       (i_axi_rresp),
      .i_rlast       (rlast),
      .i_bvalid      (i_axi_bvalid),
      .i_bready      (bready),
      .i_bresp       (i_axi_bresp),
      .i_rd_err_valid(rd_err_valid),
      .i_wr_err_valid(wr_err_valid),
      .i_awvalid     (awvalid),
      .i_awready     (i_axi_awready),
      .i_awlen       (awlen),
      .i_wvalid      (wvalid),
      .i_wready      (i_axi_wready),
      .i_wlast       (wlast)
  );

  // Outputs outside the proved properties
  logic unused_outputs;

  assign unused_outputs = ^{ctx_busy, rreq_ready, rdata_valid, rdata, wreq_ready, wdata_ready,
                            bresp_valid, bresp, rd_err_client, rd_err_ctx, rd_err_resp,
                            rd_err_addr, wr_err_client, wr_err_ctx, wr_err_resp, wr_err_addr,
                            awid, awaddr, awsize, awburst, awcache, awprot, wdata, wstrb, araddr,
                            arsize, arburst, arcache, arprot};

  // ==========================================================================
  // Subordinate model
  // ==========================================================================

  logic                first_r = 1'b1;
  logic                stop_r;
  logic [BURSTS_W-1:0] b_owed_r;
  logic                r_owed;
  logic [  WAIT_W-1:0] ar_wait_r;
  logic [  WAIT_W-1:0] aw_wait_r;
  logic [  WAIT_W-1:0] w_wait_r;
  logic [  WAIT_W-1:0] r_wait_r;
  logic [  WAIT_W-1:0] b_wait_r;

  assign r_owed = (owed_r != '0);

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    stop_r  <= i_stop;
  end

  // Beats owed per read ID and responses owed for completed write bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r   <= '0;
      b_owed_r <= '0;
    end else begin
      if (i_axi_rvalid) owed_r[i_axi_rid[RD_ID_W-1:0]] <= owed_r[i_axi_rid[RD_ID_W-1:0]] - 1'b1;
      if (arvalid && i_axi_arready) owed_r[arid[RD_ID_W-1:0]] <= OWED_W'(arlen) + 1'b1;
      b_owed_r <= b_owed_r + BURSTS_W'(wvalid && i_axi_wready && wlast) - BURSTS_W'(i_axi_bvalid);
    end
  end

  // Consecutive cycles that each channel has kept the other side waiting
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= '0;
      aw_wait_r <= '0;
      w_wait_r  <= '0;
      r_wait_r  <= '0;
      b_wait_r  <= '0;
    end else begin
      ar_wait_r <= (arvalid && !i_axi_arready) ? ar_wait_r + 1'b1 : '0;
      aw_wait_r <= (awvalid && !i_axi_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r  <= (wvalid && !i_axi_wready) ? w_wait_r + 1'b1 : '0;
      r_wait_r  <= (r_owed && !i_axi_rvalid) ? r_wait_r + 1'b1 : '0;
      b_wait_r  <= ((b_owed_r != '0) && !i_axi_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  // Reset in the first cycle, free afterwards
  e_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Burst lengths of the reduced proof
  for (genvar c = 0; c < NUM_RD; c++) begin : g_read_client
    e_read_len :
    assume property (@(posedge i_clk) !i_rreq_valid[c] || (int'(i_rreq[c].len) <= RD_LEN_LIMIT));
  end
  for (genvar c = 0; c < NUM_WR; c++) begin : g_write_client
    e_write_len :
    assume property (@(posedge i_clk) !i_wreq_valid[c] || (int'(i_wreq[c].len) <= WR_LEN_LIMIT));
  end

  // Read beats only for IDs with beats owed, RLAST on the last
  e_read_beat :
  assume property (@(posedge i_clk) !i_axi_rvalid ||
                   ((int'(i_axi_rid) < NUM_IDS) && (owed_r[i_axi_rid[RD_ID_W-1:0]] != '0)));

  // Write responses only for completed bursts, on the single write ID
  e_write_response :
  assume property (@(posedge i_clk) !i_axi_bvalid || ((b_owed_r != '0) && (i_axi_bid == '0)));

  // Once set, stop stays set until reset
  e_stop_held :
  assume property (@(posedge i_clk) first_r || !i_rst_n || !stop_r || i_stop);

  // While stopped, every channel answers within LATENCY cycles. Read data
  // ready of the clients stays free, because a client blocked behind the
  // stopped write path can hold it low for good.
  e_ar_answer :
  assume property (@(posedge i_clk) !i_stop || (ar_wait_r < WAIT_W'(LATENCY)) || i_axi_arready);
  e_aw_answer :
  assume property (@(posedge i_clk) !i_stop || (aw_wait_r < WAIT_W'(LATENCY)) || i_axi_awready);
  e_w_answer :
  assume property (@(posedge i_clk) !i_stop || (w_wait_r < WAIT_W'(LATENCY)) || i_axi_wready);
  e_r_answer :
  assume property (@(posedge i_clk) !i_stop || (r_wait_r < WAIT_W'(LATENCY)) || i_axi_rvalid);
  e_b_answer :
  assume property (@(posedge i_clk) !i_stop || (b_wait_r < WAIT_W'(LATENCY)) || i_axi_bvalid);

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  localparam int QUEUE_PTR_W = $clog2(WR_MAX) + 1;

`ifdef KR_FORMAL_WRITE
  // Bursts in the manager's data queue, the newest of them still without its
  // address handshake while AWVALID is high, and the tracked one among them
  logic [QUEUE_PTR_W-1:0] queued;
  logic [QUEUE_PTR_W-2:0] tracked_slot;
  logic [QUEUE_PTR_W-2:0] newest_slot;
  logic                   write_queue_ok;
  logic                   tracked_burst_ok;

  assign queued = u_mgr.wburst_wr_r - u_mgr.wburst_rd_r;
  assign tracked_slot = u_mgr.wburst_rd_r[QUEUE_PTR_W-2:0] + QUEUE_PTR_W'(u_props.ahead_r);
  assign newest_slot = u_mgr.wburst_wr_r[QUEUE_PTR_W-2:0] - 1'b1;
  assign write_queue_ok = (queued >= QUEUE_PTR_W'(u_mgr.awvalid_r)) &&
      (!u_mgr.awvalid_r || (u_mgr.wburst_len_r[newest_slot] == u_mgr.awlen_r)) &&
      (u_props.open_r == BURSTS_W'(queued - QUEUE_PTR_W'(u_mgr.awvalid_r))) &&
      (u_mgr.wr_out_r <= WR_MAX) &&
      (int'(u_mgr.wr_out_r) == int'(queued) + int'(b_owed_r)) &&
      ((queued == QUEUE_PTR_W'(u_mgr.awvalid_r)) ? (u_mgr.w_beat_r == '0) :
       (u_mgr.w_beat_r <= u_mgr.wburst_len_r[u_mgr.wburst_rd_r[QUEUE_PTR_W-2:0]]));
  assign tracked_burst_ok = !u_props.armed_r ||
      ((u_props.ahead_r < u_props.open_r) &&
       (u_props.len_r == AXI_LEN_W'(u_mgr.wburst_len_r[tracked_slot])) &&
       ((u_props.ahead_r != '0) ? (u_props.beat_r == '0) :
        (u_props.beat_r == AXI_LEN_W'(u_mgr.w_beat_r))));

  f_write_queue :
  assert property (@(posedge i_clk) !i_rst_n || write_queue_ok);
  f_tracked_burst :
  assert property (@(posedge i_clk) !i_rst_n || tracked_burst_ok);
`endif

`ifdef KR_FORMAL_READ
  // Beats of every read ID, counted from its allocation to its release, and
  // every beat arrived for an ID that waits to be freed
  logic [NUM_IDS-1:0] id_ok;
  logic [NUM_IDS-1:0] releasing;

  assign releasing = u_mgr.u_rob.release_r ? (NUM_IDS'(1) << u_mgr.u_rob.release_id_r) : '0;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    logic            pending;
    logic            in_stage;
    logic [OWED_W:0] accounted;

    assign pending = arvalid && (int'(arid) == id);
    assign in_stage = u_mgr.rbeat_valid_r && (int'(u_mgr.rbeat_id_r) == id);
    assign accounted = (OWED_W + 1)'(u_mgr.u_rob.arrived_r[id]) + (OWED_W + 1)'(in_stage) +
        (OWED_W + 1)'(owed_r[id]);
    assign id_ok[id] = (u_mgr.u_rob.free_r[id] ?
        ((owed_r[id] == '0) && !in_stage && (u_mgr.u_rob.arrived_r[id] == '0) && !pending) :
        (pending ? ((owed_r[id] == '0) && !in_stage && (u_mgr.u_rob.arrived_r[id] == '0) &&
                    (arlen == AXI_LEN_W'(u_mgr.u_rob.id_len_r[id]))) :
         (accounted == (OWED_W + 1)'(u_mgr.u_rob.id_len_r[id]) + 1'b1))) &&
        (!releasing[id] || (!u_mgr.u_rob.free_r[id] && (owed_r[id] == '0) && !in_stage));
  end

  // Every allocated ID is in exactly one queue position, of its own client,
  // until its last beat is launched and it waits a cycle to be freed
  localparam int PTR_W = RD_ID_W + 1;

  logic [NUM_IDS-1:0] queued_ok;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_queued
    always_comb begin
      int held_count;
      held_count = 0;
      for (int c = 0; c < NUM_RD; c++) begin
        for (int k = 0; k < NUM_IDS; k++) begin
          logic [  PTR_W-1:0] held;
          logic [RD_ID_W-1:0] slot;
          held = u_mgr.u_rob.queue_wr_r[c] - u_mgr.u_rob.queue_rd_r[c];
          slot = u_mgr.u_rob.queue_rd_r[c][RD_ID_W-1:0] + RD_ID_W'(k);
          if ((PTR_W'(k) < held) && (int'(u_mgr.u_rob.queue_r[c][slot]) == id)) begin
            held_count = held_count + 1;
            if (int'(u_mgr.u_rob.id_client_r[id]) != c) held_count = held_count + 2;
          end
        end
      end
      queued_ok[id] = (held_count == ((u_mgr.u_rob.free_r[id] || releasing[id]) ? 0 : 1));
    end
  end

  // Heads of the client queues, against the ID table
  logic [NUM_RD-1:0] head_ok;

  for (genvar c = 0; c < NUM_RD; c++) begin : g_head
    logic               held;
    logic [RD_ID_W-1:0] head;

    assign held = (u_mgr.u_rob.queue_wr_r[c] != u_mgr.u_rob.queue_rd_r[c]);
    assign head = u_mgr.u_rob.head_id_r[c];
    assign head_ok[c] = (PTR_W'(u_mgr.u_rob.queue_wr_r[c] - u_mgr.u_rob.queue_rd_r[c]) <=
                         PTR_W'(NUM_IDS)) &&
        (u_mgr.u_rob.head_ready_r[c] ==
                         (held && (u_mgr.u_rob.arrived_r[head] > {1'b0, u_mgr.u_rob.beat_r[c]}))) &&
        (held ? (u_mgr.u_rob.beat_r[c] <= u_mgr.u_rob.id_len_r[head]) : (u_mgr.u_rob.beat_r[c] == '0)) &&
        (!held || (!u_mgr.u_rob.free_r[head] &&
                   (head == u_mgr.u_rob.queue_r[c][u_mgr.u_rob.queue_rd_r[c][RD_ID_W-1:0]]) &&
                   (u_mgr.u_rob.head_last_r[c] ==
                    (u_mgr.u_rob.beat_r[c] == u_mgr.u_rob.id_len_r[head])) &&
                   (u_mgr.u_rob.head_arrived_r[c] == u_mgr.u_rob.arrived_r[head]) &&
                   (u_mgr.u_rob.head_len_r[c] == u_mgr.u_rob.id_len_r[head])));
  end

  f_id_accounting :
  assert property (@(posedge i_clk) !i_rst_n || ((id_ok == '1) && (!arvalid || (int'(arid) < NUM_IDS))));
  f_busy_owed :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((int'(u_props.track_id_r) < NUM_IDS) ?
                    (u_props.id_busy_r == (owed_r[u_props.track_id_r[RD_ID_W-1:0]] != '0)) :
                    !u_props.id_busy_r));
  f_queued :
  assert property (@(posedge i_clk) !i_rst_n || (queued_ok == '1));
  f_heads :
  assert property (@(posedge i_clk) !i_rst_n || (head_ok == '1));
  f_beat_sel :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_mgr.rbeat_sel_r == (NUM_IDS'(1) << u_mgr.rbeat_id_r)));

  // Client, context and address of every granted read, and the error report
  // of a beat against the read of its ID
  localparam int ID_INFO_W = CLIENT_W + CTX_W + AXI_ADDR_W;

  logic [NUM_IDS-1:0][ID_INFO_W-1:0] granted_r;
  logic [RD_ID_W-1:0]                beat_id_r;
  logic [NUM_IDS-1:0]                table_ok;
  logic                              report_ok;

  always_ff @(posedge i_clk) begin
    if (u_mgr.rd_grant) begin
      granted_r[u_mgr.free_id] <= {
        u_mgr.rd_pick, i_rreq[u_mgr.rd_pick].ctx, i_rreq[u_mgr.rd_pick].addr
      };
    end
    beat_id_r <= i_axi_rid[RD_ID_W-1:0];
  end

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_table
    assign table_ok[id] = u_mgr.u_rob.free_r[id] || (u_mgr.u_id_info.mem[id] == granted_r[id]);
  end

  assign report_ok = !rd_err_valid ||
      ({rd_err_client, rd_err_ctx, rd_err_addr} == granted_r[beat_id_r]);

  f_id_table :
  assert property (@(posedge i_clk) !i_rst_n || (table_ok == '1));
  f_rd_err_source :
  assert property (@(posedge i_clk) !i_rst_n || report_ok);
`endif

`ifdef KR_FORMAL_STOP
  // A drain that takes 12 cycles after STOP is reachable
  f_stop_draining :
  cover property (@(posedge i_clk) i_rst_n && (u_props.stopped_r == 8'd12) && !axi_idle);
`endif

endmodule
