// ============================================================================
// kr_axi_mgr.sv : AXI4 manager with read reordering
// ============================================================================

module kr_axi_mgr
  import kr_pkg::*;
#(
    parameter  int NUM_RD       = 3,
    parameter  int NUM_WR       = 4,
    parameter  int RD_LIMIT_0   = 32,
    parameter  int RD_LIMIT_1   = 24,
    parameter  int RD_LIMIT_2   = 32,
    parameter  int WR_RESERVED  = 2,
    parameter  int WR_BUF_BEATS = 32,
    parameter  int WR_MAX       = AXI_WR_MAX,
    parameter  int RD_ID_W      = AXI_ID_W,
    localparam int CLIENT_W     = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_stop,
    input  logic                        i_acquiring,
    output logic                        o_axi_idle,
    output logic       [      NCTX-1:0] o_ctx_busy,
    // Read clients
    input  logic       [    NUM_RD-1:0] i_rreq_valid,
    output logic       [    NUM_RD-1:0] o_rreq_ready,
    input  mem_req_t   [    NUM_RD-1:0] i_rreq,
    output logic       [    NUM_RD-1:0] o_rdata_valid,
    input  logic       [    NUM_RD-1:0] i_rdata_ready,
    output mem_rdata_t [    NUM_RD-1:0] o_rdata,
    // Write clients
    input  logic       [    NUM_WR-1:0] i_wreq_valid,
    output logic       [    NUM_WR-1:0] o_wreq_ready,
    input  mem_req_t   [    NUM_WR-1:0] i_wreq,
    input  logic       [    NUM_WR-1:0] i_wdata_valid,
    output logic       [    NUM_WR-1:0] o_wdata_ready,
    input  mem_wdata_t [    NUM_WR-1:0] i_wdata,
    output logic       [    NUM_WR-1:0] o_bresp_valid,
    output mem_bresp_t [    NUM_WR-1:0] o_bresp,
    // Error responses
    output logic                        o_rd_err_valid,
    output logic       [  CLIENT_W-1:0] o_rd_err_client,
    output logic       [     CTX_W-1:0] o_rd_err_ctx,
    output logic       [           1:0] o_rd_err_resp,
    output logic       [AXI_ADDR_W-1:0] o_rd_err_addr,
    output logic                        o_wr_err_valid,
    output logic       [  CLIENT_W-1:0] o_wr_err_client,
    output logic       [     CTX_W-1:0] o_wr_err_ctx,
    output logic       [           1:0] o_wr_err_resp,
    output logic       [AXI_ADDR_W-1:0] o_wr_err_addr,
    // AXI4 manager
    output logic                        o_axi_awvalid,
    input  logic                        i_axi_awready,
    output logic       [  AXI_ID_W-1:0] o_axi_awid,
    output logic       [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic       [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic       [           2:0] o_axi_awsize,
    output logic       [           1:0] o_axi_awburst,
    output logic       [           3:0] o_axi_awcache,
    output logic       [           2:0] o_axi_awprot,
    output logic                        o_axi_wvalid,
    input  logic                        i_axi_wready,
    output logic       [AXI_DATA_W-1:0] o_axi_wdata,
    output logic       [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                        o_axi_wlast,
    input  logic                        i_axi_bvalid,
    output logic                        o_axi_bready,
    input  logic       [  AXI_ID_W-1:0] i_axi_bid,
    input  logic       [           1:0] i_axi_bresp,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    output logic       [  AXI_ID_W-1:0] o_axi_arid,
    output logic       [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic       [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic       [           2:0] o_axi_arsize,
    output logic       [           1:0] o_axi_arburst,
    output logic       [           3:0] o_axi_arcache,
    output logic       [           2:0] o_axi_arprot,
    input  logic                        i_axi_rvalid,
    output logic                        o_axi_rready,
    input  logic       [  AXI_ID_W-1:0] i_axi_rid,
    input  logic       [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic       [           1:0] i_axi_rresp,
    input  logic                        i_axi_rlast
);

  localparam int SLOT_W = RD_ID_W + 1;
  localparam int NUM_IDS = 1 << RD_ID_W;
  localparam int WOUT_W = $clog2(WR_MAX + 1);
  localparam int QUEUE_PTR_W = $clog2(WR_MAX) + 1;
  localparam int BUF_COUNT_W = $clog2(WR_BUF_BEATS + 1) + 1;
  localparam int WBEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int CTX_COUNT_W = 7;
  localparam int REQ_W = $bits(mem_req_t);
  localparam int ID_INFO_W = CLIENT_W + CTX_W + AXI_ADDR_W;
  localparam logic [2:0] AXSIZE_32B = 3'b101;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_MODIFIABLE = 4'b0011;

  localparam logic [NUM_RD-1:0][SLOT_W-1:0] RD_LIMIT = {
    SLOT_W'(RD_LIMIT_2), SLOT_W'(RD_LIMIT_1), SLOT_W'(RD_LIMIT_0)
  };

  // Ready outputs follow reset directly so that they are high in the first
  // cycle after reset.
  assign o_axi_rready  = i_rst_n;
  assign o_axi_bready  = i_rst_n;

  assign o_axi_arsize  = AXSIZE_32B;
  assign o_axi_arburst = AXBURST_INCR;
  assign o_axi_arcache = AXCACHE_MODIFIABLE;
  assign o_axi_arprot  = '0;
  assign o_axi_awsize  = AXSIZE_32B;
  assign o_axi_awburst = AXBURST_INCR;
  assign o_axi_awcache = AXCACHE_MODIFIABLE;
  assign o_axi_awprot  = '0;
  assign o_axi_awid    = '0;

  // ==========================================================================
  // Read address
  // ==========================================================================

  logic                               free_valid;
  logic [    RD_ID_W-1:0]             free_id;
  logic [     NUM_RD-1:0][SLOT_W-1:0] client_slots;
  logic                               rob_reads_arrived;
  logic                               release_id;
  logic [    RD_ID_W-1:0]             release_id_num;
  logic [     NUM_RD-1:0]             rd_eligible;
  logic                               rd_grant;
  logic [   CLIENT_W-1:0]             rd_pick;
  logic [   CLIENT_W-1:0]             rd_rr_r;
  logic                               ar_free;
  logic                               arvalid_r;
  logic [   AXI_ID_W-1:0]             arid_r;
  logic [ AXI_ADDR_W-1:0]             araddr_r;
  logic [BURST_LEN_W-1:0]             arlen_r;
  logic [      CTX_W-1:0]             id_ctx_r          [NUM_IDS];

  assign ar_free = !arvalid_r || i_axi_arready;

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      rd_eligible[c] = i_rreq_valid[c] && (client_slots[c] < RD_LIMIT[c]);
    end
  end

  // Round robin over eligible read clients
  always_comb begin
    rd_grant = 1'b0;
    rd_pick  = '0;
    for (int k = NUM_RD - 1; k >= 0; k--) begin
      int c;
      c = int'(rd_rr_r) + k;
      if (c >= NUM_RD) c = c - NUM_RD;
      if (rd_eligible[c]) begin
        rd_grant = 1'b1;
        rd_pick  = CLIENT_W'(c);
      end
    end
    rd_grant = rd_grant && free_valid && ar_free && !i_stop;
  end

  always_comb begin
    o_rreq_ready = '0;
    o_rreq_ready[rd_pick] = rd_grant;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      rd_rr_r   <= '0;
    end else begin
      if (rd_grant) begin
        arvalid_r <= 1'b1;
        rd_rr_r   <= (int'(rd_pick) == NUM_RD - 1) ? '0 : rd_pick + 1'b1;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_grant) begin
      arid_r            <= AXI_ID_W'(free_id);
      araddr_r          <= i_rreq[rd_pick].addr;
      arlen_r           <= i_rreq[rd_pick].len;
      id_ctx_r[free_id] <= i_rreq[rd_pick].ctx;
    end
  end

  assign o_axi_arvalid = arvalid_r;
  assign o_axi_arid    = arid_r;
  assign o_axi_araddr  = araddr_r;
  assign o_axi_arlen   = AXI_LEN_W'(arlen_r);

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic                  rbeat_valid_r;
  logic [   RD_ID_W-1:0] rbeat_id_r;
  logic [   NUM_IDS-1:0] rbeat_sel_r;
  logic [AXI_DATA_W-1:0] rbeat_data_r;
  logic [           1:0] rbeat_resp_r;
  logic                  rbeat_last_r;
  logic                  rd_err_valid_r;
  logic [  CLIENT_W-1:0] rd_err_client_r;
  logic [     CTX_W-1:0] rd_err_ctx_r;
  logic [AXI_ADDR_W-1:0] rd_err_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbeat_valid_r  <= 1'b0;
      rd_err_valid_r <= 1'b0;
    end else begin
      rbeat_valid_r  <= i_axi_rvalid;
      rd_err_valid_r <= i_axi_rvalid && i_axi_rresp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    rbeat_id_r   <= i_axi_rid[RD_ID_W-1:0];
    rbeat_sel_r  <= NUM_IDS'(1) << i_axi_rid[RD_ID_W-1:0];
    rbeat_data_r <= i_axi_rdata;
    rbeat_resp_r <= i_axi_rresp;
    rbeat_last_r <= i_axi_rlast;
  end

  // Client, context and address of every read ID, read with the ID on the bus
  // so that a read error is reported one cycle after its beat, as a write
  // error is after its response. The context alone is also kept in flops for
  // the release count.
  kr_ram_1r1w #(
      .DEPTH        (NUM_IDS),
      .WIDTH        (ID_INFO_W),
      .FLOP_MAX_BITS(0)
  ) u_id_info (
      .i_clk    (i_clk),
      .i_wr_en  (rd_grant),
      .i_wr_addr(free_id),
      .i_wr_data({rd_pick, i_rreq[rd_pick].ctx, i_rreq[rd_pick].addr}),
      .i_rd_en  (i_axi_rvalid),
      .i_rd_addr(i_axi_rid[RD_ID_W-1:0]),
      .o_rd_data({rd_err_client_r, rd_err_ctx_r, rd_err_addr_r})
  );

  assign o_rd_err_valid  = rd_err_valid_r;
  assign o_rd_err_client = rd_err_client_r;
  assign o_rd_err_ctx    = rd_err_ctx_r;
  assign o_rd_err_resp   = rbeat_resp_r;
  assign o_rd_err_addr   = rd_err_addr_r;

  logic [NUM_RD-1:0][AXI_DATA_W-1:0] rob_data;
  logic [NUM_RD-1:0]                 rob_last;
  logic [NUM_RD-1:0]                 rob_err;

  kr_axi_rob #(
      .NUM_CLIENTS(NUM_RD),
      .ID_W       (RD_ID_W)
  ) u_rob (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_valid   (free_valid),
      .o_free_id      (free_id),
      .i_alloc        (rd_grant),
      .i_alloc_client (rd_pick),
      .i_alloc_len    (i_rreq[rd_pick].len),
      .o_client_slots (client_slots),
      .o_reads_arrived(rob_reads_arrived),
      .i_beat_valid   (rbeat_valid_r),
      .i_beat_id      (rbeat_id_r),
      .i_beat_sel     (rbeat_sel_r),
      .i_beat_data    (rbeat_data_r),
      .i_beat_err     (rbeat_resp_r[1]),
      .i_beat_last    (rbeat_last_r),
      .o_release      (release_id),
      .o_release_id   (release_id_num),
      .o_rdata_valid  (o_rdata_valid),
      .i_rdata_ready  (i_rdata_ready),
      .o_rdata_data   (rob_data),
      .o_rdata_last   (rob_last),
      .o_rdata_err    (rob_err)
  );

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      o_rdata[c].data = rob_data[c];
      o_rdata[c].last = rob_last[c];
      o_rdata[c].err  = rob_err[c];
    end
  end

  // ==========================================================================
  // Write requests and data buffers
  // ==========================================================================

  localparam int BUF_ADDR_W = $clog2(WR_BUF_BEATS);
  localparam int RAM_COUNT_W = $clog2(WR_BUF_BEATS + 1);

  logic     [NUM_WR-1:0]                  req_valid;
  logic     [NUM_WR-1:0]                  req_pop;
  mem_req_t [NUM_WR-1:0]                  req_head;
  logic     [NUM_WR-1:0]                  buf_push;
  logic     [NUM_WR-1:0]                  buf_fetch;
  logic     [NUM_WR-1:0][    WBEAT_W-1:0] buf_rd_data;
  logic     [NUM_WR-1:0][ BUF_ADDR_W-1:0] buf_wr_r;
  logic     [NUM_WR-1:0][ BUF_ADDR_W-1:0] buf_rd_r;
  logic     [NUM_WR-1:0][RAM_COUNT_W-1:0] buf_count_r;
  logic     [NUM_WR-1:0][BUF_COUNT_W-1:0] pending_r;

  // Each client's beats wait in its own register file. The read stage that
  // feeds the write data channel is shared, see below.
  for (genvar c = 0; c < NUM_WR; c++) begin : g_wbuf
    kr_skid #(
        .WIDTH(REQ_W)
    ) u_req (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_wreq_valid[c]),
        .o_ready(o_wreq_ready[c]),
        .i_data (i_wreq[c]),
        .o_valid(req_valid[c]),
        .i_ready(req_pop[c]),
        .o_data (req_head[c])
    );

    assign o_wdata_ready[c] = (buf_count_r[c] != RAM_COUNT_W'(WR_BUF_BEATS));
    assign buf_push[c]      = i_wdata_valid[c] && o_wdata_ready[c];

    kr_ram_1r1w #(
        .DEPTH(WR_BUF_BEATS),
        .WIDTH(WBEAT_W)
    ) u_data (
        .i_clk    (i_clk),
        .i_wr_en  (buf_push[c]),
        .i_wr_addr(buf_wr_r[c]),
        .i_wr_data({i_wdata[c].strb, i_wdata[c].data}),
        .i_rd_en  (buf_fetch[c]),
        .i_rd_addr(buf_rd_r[c]),
        .o_rd_data(buf_rd_data[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r    <= '0;
      buf_rd_r    <= '0;
      buf_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_WR; c++) begin
        if (buf_push[c]) buf_wr_r[c] <= buf_wr_r[c] + 1'b1;
        if (buf_fetch[c]) buf_rd_r[c] <= buf_rd_r[c] + 1'b1;
        buf_count_r[c] <= buf_count_r[c] + RAM_COUNT_W'(buf_push[c]) - RAM_COUNT_W'(buf_fetch[c]);
      end
    end
  end

  // ==========================================================================
  // Write address
  // ==========================================================================

  logic [     WOUT_W-1:0] wr_out_r;
  logic [     NUM_WR-1:0] wr_eligible;
  logic                   wr_grant;
  logic [   CLIENT_W-1:0] wr_pick;
  logic [   CLIENT_W-1:0] wr_rr_r;
  logic                   aw_free;
  logic                   awvalid_r;
  logic [ AXI_ADDR_W-1:0] awaddr_r;
  logic [BURST_LEN_W-1:0] awlen_r;
  logic                   wburst_pop;
  logic                   resp_pop;

  assign aw_free = !awvalid_r || i_axi_awready;

  always_comb begin
    for (int c = 0; c < NUM_WR; c++) begin
      logic [BUF_COUNT_W-1:0] unclaimed;
      logic                   slot_free;
      unclaimed = BUF_COUNT_W'(buf_count_r[c]) - pending_r[c];
      slot_free = (c == 0) ? (wr_out_r < WOUT_W'(WR_MAX)) :
                  (wr_out_r < WOUT_W'(i_acquiring ? WR_MAX - WR_RESERVED : WR_MAX));
      wr_eligible[c] = req_valid[c] && slot_free && (unclaimed > BUF_COUNT_W'(req_head[c].len));
    end
  end

  // Cube writer first, then round robin over the others
  always_comb begin
    wr_grant = 1'b0;
    wr_pick  = '0;
    for (int k = NUM_WR - 2; k >= 0; k--) begin
      int c;
      c = int'(wr_rr_r) + k;
      if (c >= NUM_WR - 1) c = c - (NUM_WR - 1);
      if (wr_eligible[c+1]) begin
        wr_grant = 1'b1;
        wr_pick  = CLIENT_W'(c + 1);
      end
    end
    if (wr_eligible[0]) begin
      wr_grant = 1'b1;
      wr_pick  = '0;
    end
    wr_grant = wr_grant && aw_free && !i_stop;
  end

  always_comb begin
    req_pop = '0;
    req_pop[wr_pick] = wr_grant;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      wr_rr_r   <= '0;
      wr_out_r  <= '0;
    end else begin
      if (wr_grant) begin
        awvalid_r <= 1'b1;
        if (wr_pick != '0) begin
          wr_rr_r <= (int'(wr_pick) == NUM_WR - 1) ? '0 : wr_pick;
        end
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
      wr_out_r <= wr_out_r + WOUT_W'(wr_grant) - WOUT_W'(resp_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_grant) begin
      awaddr_r <= req_head[wr_pick].addr;
      awlen_r  <= req_head[wr_pick].len;
    end
  end

  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awaddr  = awaddr_r;
  assign o_axi_awlen   = AXI_LEN_W'(awlen_r);

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Bursts enter the queue at their grant, so that their first beats can be
  // read ahead while the address is presented. The newest entry is held back
  // from the data channel while its address is still presented.
  logic [   CLIENT_W-1:0] wburst_client_r[WR_MAX];
  logic [BURST_LEN_W-1:0] wburst_len_r   [WR_MAX];
  logic [QUEUE_PTR_W-1:0] wburst_wr_r;
  logic [QUEUE_PTR_W-1:0] wburst_rd_r;
  logic [QUEUE_PTR_W-1:0] wburst_queued;
  logic                   wburst_valid;
  logic                   w_open;
  logic [BURST_LEN_W-1:0] w_beat_r;
  logic                   w_fire;

  assign wburst_queued = wburst_wr_r - wburst_rd_r;
  assign wburst_valid  = (wburst_queued != '0);
  assign w_open        = wburst_valid && !(awvalid_r && (wburst_queued == QUEUE_PTR_W'(1)));

  always_ff @(posedge i_clk) begin
    if (wr_grant) begin
      wburst_client_r[wburst_wr_r[QUEUE_PTR_W-2:0]] <= wr_pick;
      wburst_len_r[wburst_wr_r[QUEUE_PTR_W-2:0]]    <= req_head[wr_pick].len;
    end
  end

  // Shared read stage
  logic [QUEUE_PTR_W-1:0] fetch_rd_r;
  logic [BURST_LEN_W-1:0] fetch_beat_r;
  logic [   CLIENT_W-1:0] fetch_client;
  logic                   fetch_last;
  logic                   fetch;
  logic                   fetch_r;
  logic [   CLIENT_W-1:0] fetch_client_r;
  logic [    WBEAT_W-1:0] fetch_data;
  logic                   out_valid_r;
  logic [    WBEAT_W-1:0] out_data_r;
  logic                   spare_valid_r;
  logic [    WBEAT_W-1:0] spare_data_r;
  logic [            1:0] held_nxt;

  assign fetch_client = wburst_client_r[fetch_rd_r[QUEUE_PTR_W-2:0]];
  assign fetch_last   = (fetch_beat_r == wburst_len_r[fetch_rd_r[QUEUE_PTR_W-2:0]]);
  assign held_nxt     = 2'(out_valid_r) + 2'(spare_valid_r) + 2'(fetch_r) - 2'(w_fire);
  assign fetch        = (fetch_rd_r != wburst_wr_r) && (held_nxt < 2'd2);
  assign fetch_data   = buf_rd_data[fetch_client_r];

  always_comb begin
    buf_fetch = '0;
    buf_fetch[fetch_client] = fetch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_rd_r    <= '0;
      fetch_beat_r  <= '0;
      fetch_r       <= 1'b0;
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_beat_r <= fetch_last ? '0 : fetch_beat_r + 1'b1;
        if (fetch_last) fetch_rd_r <= fetch_rd_r + 1'b1;
      end
      fetch_r <= fetch;

      // Output register refill order: spare, then returning read
      if (!out_valid_r || w_fire) begin
        if (spare_valid_r) begin
          out_valid_r   <= 1'b1;
          spare_valid_r <= fetch_r;
        end else begin
          out_valid_r <= fetch_r;
        end
      end else if (fetch_r) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_client_r <= fetch_client;
    if (!out_valid_r || w_fire) begin
      out_data_r <= spare_valid_r ? spare_data_r : fetch_data;
      if (spare_valid_r && fetch_r) spare_data_r <= fetch_data;
    end else if (fetch_r) begin
      spare_data_r <= fetch_data;
    end
  end

  // Data channel
  assign o_axi_wvalid = w_open && out_valid_r;
  assign o_axi_wdata  = out_data_r[AXI_DATA_W-1:0];
  assign o_axi_wstrb  = out_data_r[WBEAT_W-1:AXI_DATA_W];
  assign o_axi_wlast  = (w_beat_r == wburst_len_r[wburst_rd_r[QUEUE_PTR_W-2:0]]);
  assign w_fire       = o_axi_wvalid && i_axi_wready;
  assign wburst_pop   = w_fire && o_axi_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wburst_wr_r <= '0;
      wburst_rd_r <= '0;
      w_beat_r    <= '0;
      pending_r   <= '0;
    end else begin
      if (wr_grant) wburst_wr_r <= wburst_wr_r + 1'b1;
      if (wburst_pop) wburst_rd_r <= wburst_rd_r + 1'b1;
      if (w_fire) w_beat_r <= o_axi_wlast ? '0 : w_beat_r + 1'b1;
      for (int c = 0; c < NUM_WR; c++) begin
        pending_r[c] <= pending_r[c] +
                        ((wr_grant && int'(wr_pick) == c) ?
                         BUF_COUNT_W'(req_head[c].len) + 1'b1 : '0) -
                        BUF_COUNT_W'(buf_fetch[c]);
      end
    end
  end

  // ==========================================================================
  // Write response
  // ==========================================================================

  logic       [   CLIENT_W-1:0] resp_client_r   [WR_MAX];
  logic       [      CTX_W-1:0] resp_ctx_r      [WR_MAX];
  logic       [ AXI_ADDR_W-1:0] resp_addr_r     [WR_MAX];
  logic       [QUEUE_PTR_W-1:0] resp_wr_r;
  logic       [QUEUE_PTR_W-1:0] resp_rd_r;
  logic       [   CLIENT_W-1:0] b_client;
  logic       [     NUM_WR-1:0] bresp_valid_r;
  mem_bresp_t                   bresp_r;
  logic                         wr_err_valid_r;
  logic       [   CLIENT_W-1:0] wr_err_client_r;
  logic       [      CTX_W-1:0] wr_err_ctx_r;
  logic       [            1:0] wr_err_resp_r;
  logic       [ AXI_ADDR_W-1:0] wr_err_addr_r;

  assign resp_pop = i_axi_bvalid;
  assign b_client = resp_client_r[resp_rd_r[QUEUE_PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_wr_r      <= '0;
      resp_rd_r      <= '0;
      bresp_valid_r  <= '0;
      wr_err_valid_r <= 1'b0;
    end else begin
      if (wr_grant) resp_wr_r <= resp_wr_r + 1'b1;
      if (resp_pop) resp_rd_r <= resp_rd_r + 1'b1;
      bresp_valid_r <= '0;
      if (resp_pop) bresp_valid_r[b_client] <= 1'b1;
      wr_err_valid_r <= resp_pop && i_axi_bresp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_grant) begin
      resp_client_r[resp_wr_r[QUEUE_PTR_W-2:0]] <= wr_pick;
      resp_ctx_r[resp_wr_r[QUEUE_PTR_W-2:0]]    <= req_head[wr_pick].ctx;
      resp_addr_r[resp_wr_r[QUEUE_PTR_W-2:0]]   <= req_head[wr_pick].addr;
    end
    bresp_r.err     <= i_axi_bresp[1];
    bresp_r.ctx     <= resp_ctx_r[resp_rd_r[QUEUE_PTR_W-2:0]];
    wr_err_client_r <= b_client;
    wr_err_ctx_r    <= resp_ctx_r[resp_rd_r[QUEUE_PTR_W-2:0]];
    wr_err_resp_r   <= i_axi_bresp;
    wr_err_addr_r   <= resp_addr_r[resp_rd_r[QUEUE_PTR_W-2:0]];
  end

  assign o_bresp_valid   = bresp_valid_r;
  assign o_wr_err_valid  = wr_err_valid_r;
  assign o_wr_err_client = wr_err_client_r;
  assign o_wr_err_ctx    = wr_err_ctx_r;
  assign o_wr_err_resp   = wr_err_resp_r;
  assign o_wr_err_addr   = wr_err_addr_r;

  always_comb begin
    for (int c = 0; c < NUM_WR; c++) begin
      o_bresp[c] = bresp_r;
    end
  end

  // ==========================================================================
  // Transactions per context
  // ==========================================================================

  localparam int EVENT_W = 3;

  logic [   NCTX-1:0][CTX_COUNT_W-1:0] ctx_count_r;
  logic [   NCTX-1:0][    EVENT_W-1:0] added_r;
  logic [   NCTX-1:0][    EVENT_W-1:0] removed_r;
  logic                                release_r;
  logic [RD_ID_W-1:0]                  release_num_r;

  // Events are counted one stage late to keep the ID table lookup off the
  // arbitration path. A pending addition already marks its context busy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_count_r   <= '0;
      added_r       <= '0;
      removed_r     <= '0;
      release_r     <= 1'b0;
      release_num_r <= '0;
    end else begin
      release_r     <= release_id;
      release_num_r <= release_id_num;
      for (int x = 0; x < NCTX; x++) begin
        logic [EVENT_W-1:0] added;
        logic [EVENT_W-1:0] removed;
        added   = '0;
        removed = '0;
        if (rd_grant && int'(i_rreq[rd_pick].ctx) == x) added = added + 1'b1;
        for (int c = 0; c < NUM_WR; c++) begin
          if (i_wreq_valid[c] && o_wreq_ready[c] && int'(i_wreq[c].ctx) == x) begin
            added = added + 1'b1;
          end
        end
        if (release_r && int'(id_ctx_r[release_num_r]) == x) removed = removed + 1'b1;
        if (resp_pop && int'(resp_ctx_r[resp_rd_r[QUEUE_PTR_W-2:0]]) == x) begin
          removed = removed + 1'b1;
        end
        added_r[x]     <= added;
        removed_r[x]   <= removed;
        ctx_count_r[x] <= ctx_count_r[x] + CTX_COUNT_W'(added_r[x]) - CTX_COUNT_W'(removed_r[x]);
      end
    end
  end

  always_comb begin
    for (int x = 0; x < NCTX; x++) begin
      o_ctx_busy[x] = (ctx_count_r[x] != '0) || (added_r[x] != '0);
    end
  end

  // Read data still held for a client is not outstanding on the bus, so a
  // client stalled behind a stopped write path cannot hold AXI_IDLE low
  assign o_axi_idle = rob_reads_arrived && (wr_out_r == '0) && !wburst_valid && !arvalid_r && !awvalid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_arlen
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  a_w_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire && !o_axi_wlast |=> o_axi_wvalid);
  a_wr_out_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_out_r <= WOUT_W'(WR_MAX));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_bvalid |-> resp_wr_r != resp_rd_r && i_axi_bid == '0);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |=> rbeat_valid_r);
  a_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch |-> buf_count_r[fetch_client] != '0);
  a_fetch_behind_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   QUEUE_PTR_W'(fetch_rd_r - wburst_rd_r) <= wburst_queued);
  for (genvar c = 0; c < NUM_WR; c++) begin : g_claim_check
    a_claimed_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     pending_r[c] <= BUF_COUNT_W'(buf_count_r[c]));
  end
  a_no_address_on_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> !rd_grant && !wr_grant);
  a_ctx_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_count_r[0] <= CTX_COUNT_W'(AXI_RD_MAX + WR_MAX + 2 * NUM_WR));

  // Error reports one cycle after their receive edge
  a_rd_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_rvalid && o_axi_rready && i_axi_rresp[1] |=> o_rd_err_valid);
  a_rd_err_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_err_valid |-> $past(
      i_axi_rvalid && o_axi_rready && i_axi_rresp[1]
  ));
  a_wr_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_bvalid && o_axi_bready && i_axi_bresp[1] |=> o_wr_err_valid);
  a_wr_err_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_err_valid |-> $past(
      i_axi_bvalid && o_axi_bready && i_axi_bresp[1]
  ));
`endif

endmodule
