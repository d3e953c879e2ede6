// ============================================================================
// tb_axi_mgr.sv : AXI manager bandwidth, ordering and error testbench
// ============================================================================

module tb_axi_mgr;
  import kr_pkg::*;

  localparam int NUM_RD = 3;
  localparam int NUM_WR = 4;
  localparam int CLK_HALF_PS = 938;
  localparam real CLOCK_GHZ = 0.533;
  localparam real TARGET_GBS = 12.8;
  localparam int BW_WARMUP = 4000;
  localparam int BW_WINDOW = 20000;

  // The bandwidth run gives the Doppler reader all 32 slots
  parameter int DFFT_LIMIT = 24;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #(CLK_HALF_PS) i_clk = !i_clk;

  longint cycle_count = 0;
  always @(posedge i_clk) cycle_count++;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                        stop = 1'b0;
  logic                        acquiring = 1'b0;
  logic                        axi_idle;
  logic       [      NCTX-1:0] ctx_busy;
  logic       [    NUM_RD-1:0] rreq_valid;
  logic       [    NUM_RD-1:0] rreq_ready;
  mem_req_t   [    NUM_RD-1:0] rreq;
  logic       [    NUM_RD-1:0] rdata_valid;
  logic       [    NUM_RD-1:0] rdata_ready;
  mem_rdata_t [    NUM_RD-1:0] rdata;
  logic       [    NUM_WR-1:0] wreq_valid;
  logic       [    NUM_WR-1:0] wreq_ready;
  mem_req_t   [    NUM_WR-1:0] wreq;
  logic       [    NUM_WR-1:0] wdata_valid;
  logic       [    NUM_WR-1:0] wdata_ready;
  mem_wdata_t [    NUM_WR-1:0] wdata;
  logic       [    NUM_WR-1:0] bresp_valid;
  mem_bresp_t [    NUM_WR-1:0] bresp;
  logic                        rd_err_valid;
  logic       [           1:0] rd_err_client;
  logic       [     CTX_W-1:0] rd_err_ctx;
  logic       [           1:0] rd_err_resp;
  logic       [AXI_ADDR_W-1:0] rd_err_addr;
  logic                        wr_err_valid;
  logic       [           1:0] wr_err_client;
  logic       [     CTX_W-1:0] wr_err_ctx;
  logic       [           1:0] wr_err_resp;
  logic       [AXI_ADDR_W-1:0] wr_err_addr;

  kr_tb_axi_if axi (
      .clk  (i_clk),
      .rst_n(i_rst_n)
  );

  kr_axi_mgr #(
      .RD_LIMIT_1(DFFT_LIMIT)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (stop),
      .i_acquiring    (acquiring),
      .o_axi_idle     (axi_idle),
      .o_ctx_busy     (ctx_busy),
      .i_rreq_valid   (rreq_valid),
      .o_rreq_ready   (rreq_ready),
      .i_rreq         (rreq),
      .o_rdata_valid  (rdata_valid),
      .i_rdata_ready  (rdata_ready),
      .o_rdata        (rdata),
      .i_wreq_valid   (wreq_valid),
      .o_wreq_ready   (wreq_ready),
      .i_wreq         (wreq),
      .i_wdata_valid  (wdata_valid),
      .o_wdata_ready  (wdata_ready),
      .i_wdata        (wdata),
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
      .o_axi_awvalid  (axi.awvalid),
      .i_axi_awready  (axi.awready),
      .o_axi_awid     (axi.awid),
      .o_axi_awaddr   (axi.awaddr),
      .o_axi_awlen    (axi.awlen),
      .o_axi_awsize   (axi.awsize),
      .o_axi_awburst  (axi.awburst),
      .o_axi_awcache  (axi.awcache),
      .o_axi_awprot   (axi.awprot),
      .o_axi_wvalid   (axi.wvalid),
      .i_axi_wready   (axi.wready),
      .o_axi_wdata    (axi.wdata),
      .o_axi_wstrb    (axi.wstrb),
      .o_axi_wlast    (axi.wlast),
      .i_axi_bvalid   (axi.bvalid),
      .o_axi_bready   (axi.bready),
      .i_axi_bid      (axi.bid),
      .i_axi_bresp    (axi.bresp),
      .o_axi_arvalid  (axi.arvalid),
      .i_axi_arready  (axi.arready),
      .o_axi_arid     (axi.arid),
      .o_axi_araddr   (axi.araddr),
      .o_axi_arlen    (axi.arlen),
      .o_axi_arsize   (axi.arsize),
      .o_axi_arburst  (axi.arburst),
      .o_axi_arcache  (axi.arcache),
      .o_axi_arprot   (axi.arprot),
      .i_axi_rvalid   (axi.rvalid),
      .o_axi_rready   (axi.rready),
      .i_axi_rid      (axi.rid),
      .i_axi_rdata    (axi.rdata),
      .i_axi_rresp    (axi.rresp),
      .i_axi_rlast    (axi.rlast)
  );

  kr_tb_axi_mem #(
      .READ_LATENCY (533),
      .WRITE_LATENCY(120)
  ) mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .axi    (axi)
  );

  // ==========================================================================
  // Client models
  // ==========================================================================

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    logic [CTX_W-1:0]      ctx;
    bit                    err;
  } req_t;

  int                      errors = 0;
  bit                      rd_enable          [NUM_RD];
  bit                      wr_enable          [NUM_WR];
  int unsigned             rd_ready_pct = 100;
  int unsigned             wr_gap_pct = 0;
  bit                      full_bursts = 0;
  int                      rd_slot            [NUM_RD];
  int                      wr_slot            [NUM_WR];
  req_t                    rd_expect          [NUM_RD]                    [$];
  int                      rd_beat            [NUM_RD];
  req_t                    wr_pending         [NUM_WR]                    [$];
  int                      wr_beat            [NUM_WR];
  req_t                    wr_expect          [NUM_WR]                    [$];
  req_t                    wr_done            [     $];
  longint                  rd_beats           [NUM_RD];
  int                      rd_bursts_done = 0;
  int                      wr_bursts_done = 0;
  int                      rd_err_seen = 0;
  int                      wr_err_seen = 0;
  logic        [CTX_W-1:0] err_owner_ctx      [logic    [AXI_ADDR_W-1:0]];
  int                      err_owner_client   [logic    [AXI_ADDR_W-1:0]];

  function automatic logic [AXI_ADDR_W-1:0] rd_addr(input int c, input int slot);
    return (AXI_ADDR_W'(c + 1) << 32) + AXI_ADDR_W'(slot) * 512;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] wr_addr(input int c, input int slot);
    return (AXI_ADDR_W'(c + 1) << 36) + AXI_ADDR_W'(slot) * 512;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] wr_pattern(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] word;
    for (int k = 0; k < AXI_DATA_W / 32; k++) word[32*k+:32] = ~addr[31:0] + 32'(k * 7919);
    return word;
  endfunction

  // Error windows on every eleventh slot of each client
  task automatic setup_errors();
    mem.clear_errors();
    for (int c = 0; c < NUM_RD; c++) begin
      for (int s = 5; s < 4096; s += 11) begin
        mem.rd_err_lo.push_back(rd_addr(c, s));
        mem.rd_err_hi.push_back(rd_addr(c, s) + 512);
        mem.rd_err_resp.push_back((s % 2 == 0) ? RESP_DECERR : RESP_SLVERR);
      end
    end
    for (int c = 0; c < NUM_WR; c++) begin
      for (int s = 7; s < 4096; s += 11) begin
        mem.wr_err_lo.push_back(wr_addr(c, s));
        mem.wr_err_hi.push_back(wr_addr(c, s) + 512);
        mem.wr_err_resp.push_back((s % 2 == 0) ? RESP_DECERR : RESP_SLVERR);
      end
    end
  endtask

  function automatic void clear_clients();
    for (int c = 0; c < NUM_RD; c++) begin
      rd_expect[c].delete();
      rd_beat[c] = 0;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      wr_pending[c].delete();
      wr_expect[c].delete();
      wr_beat[c] = 0;
    end
    wr_done.delete();
  endfunction

  // Read clients
  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd
    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        rreq_valid[c]  <= 1'b0;
        rdata_ready[c] <= 1'b0;
      end else begin
        // Request
        if (rreq_valid[c] && rreq_ready[c]) begin
          req_t r;
          r.addr = rreq[c].addr;
          r.len  = int'(rreq[c].len);
          r.ctx  = rreq[c].ctx;
          r.err  = (mem.lookup(rreq[c].addr, 1'b1) != RESP_OKAY);
          if (r.err) begin
            err_owner_ctx[r.addr]    = r.ctx;
            err_owner_client[r.addr] = c;
          end
          rd_expect[c].push_back(r);
          rreq_valid[c] <= 1'b0;
        end
        if ((!rreq_valid[c] || rreq_ready[c]) && rd_enable[c] && ($urandom_range(99) < 90)) begin
          rreq_valid[c] <= 1'b1;
          rreq[c].addr  <= rd_addr(c, rd_slot[c]);
          rreq[c].len   <= full_bursts ? 4'd15 : 4'($urandom_range(15));
          rreq[c].ctx   <= CTX_W'($urandom_range(NCTX - 1));
          rd_slot[c]    <= (rd_slot[c] + 1) % 4096;
        end

        // Data
        if (rdata_valid[c] && rdata_ready[c]) begin
          if (rd_expect[c].size() == 0) begin
            $display("ERROR: client %0d read data with nothing outstanding", c);
            errors++;
          end else begin
            req_t r;
            logic [AXI_ADDR_W-1:0] addr;
            r = rd_expect[c][0];
            addr = r.addr + 32 * rd_beat[c];
            if (rdata[c].data != mem.peek(
                    addr
                ) || rdata[c].err != r.err || rdata[c].last != (rd_beat[c] == r.len)) begin
              $display("ERROR: client %0d read %h beat %0d data/err/last mismatch", c, r.addr,
                       rd_beat[c]);
              errors++;
            end
            rd_beats[c]++;
            if (rd_beat[c] == r.len) begin
              void'(rd_expect[c].pop_front());
              rd_beat[c] = 0;
              rd_bursts_done++;
            end else begin
              rd_beat[c]++;
            end
          end
        end
        rdata_ready[c] <= ($urandom_range(99) < rd_ready_pct);
      end
    end
  end

  // Write clients: requests and data run independently
  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr
    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        wreq_valid[c]  <= 1'b0;
        wdata_valid[c] <= 1'b0;
      end else begin
        if (wreq_valid[c] && wreq_ready[c]) wreq_valid[c] <= 1'b0;
        if ((!wreq_valid[c] || wreq_ready[c]) && wr_enable[c] && (wr_pending[c].size() < 4) &&
            ($urandom_range(
                99
            ) < 50)) begin
          req_t r;
          r.addr = wr_addr(c, wr_slot[c]);
          r.len  = full_bursts ? 15 : $urandom_range(15);
          r.ctx  = CTX_W'($urandom_range(NCTX - 1));
          r.err  = (mem.lookup(r.addr, 1'b0) != RESP_OKAY);
          if (r.err) begin
            err_owner_ctx[r.addr]    = r.ctx;
            err_owner_client[r.addr] = c;
          end
          wr_slot[c] <= (wr_slot[c] + 1) % 4096;
          wr_pending[c].push_back(r);
          wr_expect[c].push_back(r);
          wreq_valid[c] <= 1'b1;
          wreq[c].addr  <= r.addr;
          wreq[c].len   <= 4'(r.len);
          wreq[c].ctx   <= r.ctx;
        end

        // Data beats of requested bursts, with random gaps
        if (wdata_valid[c] && wdata_ready[c]) begin
          if (wr_beat[c] == wr_pending[c][0].len) begin
            wr_done.push_back(wr_pending[c][0]);
            void'(wr_pending[c].pop_front());
            wr_beat[c] = 0;
          end else begin
            wr_beat[c]++;
          end
          wdata_valid[c] <= 1'b0;
        end
        if ((!wdata_valid[c] || wdata_ready[c]) && (wr_pending[c].size() != 0) && ($urandom_range(
                99
            ) >= wr_gap_pct)) begin
          wdata_valid[c] <= 1'b1;
          wdata[c].data  <= wr_pattern(wr_pending[c][0].addr + 32 * wr_beat[c]);
          wdata[c].strb  <= '1;
          wdata[c].last  <= (wr_beat[c] == wr_pending[c][0].len);
        end

        // Responses, in request order
        if (bresp_valid[c]) begin
          if (wr_expect[c].size() == 0) begin
            $display("ERROR: client %0d response with nothing outstanding", c);
            errors++;
          end else begin
            if (bresp[c].err != wr_expect[c][0].err || bresp[c].ctx != wr_expect[c][0].ctx) begin
              $display("ERROR: client %0d response err/ctx mismatch at %h", c,
                       wr_expect[c][0].addr);
              errors++;
            end
            void'(wr_expect[c].pop_front());
            wr_bursts_done++;
          end
        end
      end
    end
  end

  // Write data beats on the AXI port
  longint w_beats = 0;
  always @(posedge i_clk) if (axi.wvalid && axi.wready) w_beats++;

  // Reads in flight per client, seen on the AXI port
  int id_client[AXI_RD_MAX];
  int rd_in_flight[NUM_RD];
  int rd_in_flight_max[NUM_RD];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_RD; c++) rd_in_flight[c] = 0;
    end else begin
      if (axi.rvalid && axi.rready && axi.rlast) rd_in_flight[id_client[axi.rid]]--;
      if (axi.arvalid && axi.arready) begin
        id_client[axi.arid] = int'(axi.araddr[33:32]) - 1;
        rd_in_flight[id_client[axi.arid]]++;
        if (rd_in_flight[id_client[axi.arid]] > rd_in_flight_max[id_client[axi.arid]]) begin
          rd_in_flight_max[id_client[axi.arid]] = rd_in_flight[id_client[axi.arid]];
        end
      end
    end
  end

  // Error attribution
  always @(posedge i_clk) begin
    if (i_rst_n && rd_err_valid) begin
      rd_err_seen++;
      if (!err_owner_client.exists(
              rd_err_addr
          ) || err_owner_client[rd_err_addr] != rd_err_client ||
              err_owner_ctx[rd_err_addr] != rd_err_ctx || rd_err_resp == RESP_OKAY) begin
        $display("ERROR: read error report %h client %0d ctx %0d", rd_err_addr, rd_err_client,
                 rd_err_ctx);
        errors++;
      end
    end
    if (i_rst_n && wr_err_valid) begin
      wr_err_seen++;
      if (!err_owner_client.exists(
              wr_err_addr
          ) || err_owner_client[wr_err_addr] != wr_err_client ||
              err_owner_ctx[wr_err_addr] != wr_err_ctx || wr_err_resp == RESP_OKAY) begin
        $display("ERROR: write error report %h client %0d ctx %0d", wr_err_addr, wr_err_client,
                 wr_err_ctx);
        errors++;
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  // Stimulus changes at the falling edge, away from the flops
  task automatic cycles(input int n);
    repeat (n) @(posedge i_clk);
    @(negedge i_clk);
  endtask

  task automatic stop_all();
    for (int c = 0; c < NUM_RD; c++) rd_enable[c] = 0;
    for (int c = 0; c < NUM_WR; c++) wr_enable[c] = 0;
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    stop_all();
    while (waited < limit && !(axi_idle && ctx_busy == '0 && rd_expect[0].size() == 0 &&
           rd_expect[1].size() == 0 && rd_expect[2].size() == 0 && wr_expect[0].size() == 0 &&
           wr_expect[1].size() == 0 && wr_expect[2].size() == 0 && wr_expect[3].size() == 0)) begin
      cycles(1);
      waited++;
    end
    cycles(4);
    if (!axi_idle || ctx_busy != '0) begin
      $display("ERROR: manager not idle after drain (idle %0b, ctx busy %b)", axi_idle, ctx_busy);
      errors++;
    end
  endtask

  task automatic check_written();
    foreach (wr_done[k]) begin
      for (int b = 0; b <= wr_done[k].len; b++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = wr_done[k].addr + 32 * b;
        if (mem.peek(addr) != wr_pattern(addr)) begin
          $display("ERROR: memory at %h does not hold the written data", addr);
          errors++;
        end
      end
    end
  endtask

  task automatic apply_reset(input int n);
    i_rst_n = 1'b0;
    cycles(n);
    clear_clients();
    #1;
    i_rst_n = 1'b1;
    // First cycle after reset: no address may be presented
    @(negedge i_clk);
    if (axi.arvalid || axi.awvalid || axi.wvalid || !axi.rready || !axi.bready) begin
      $display("ERROR: valid or ready wrong in the first cycle after reset");
      errors++;
    end
  endtask

  task automatic run_bandwidth();
    longint start_beats;
    real gbs;
    full_bursts  = 1;
    mem.jitter   = 64;
    rd_enable[1] = 1;
    cycles(BW_WARMUP);
    start_beats = rd_beats[1];
    cycles(BW_WINDOW);
    gbs = real'(rd_beats[1] - start_beats) * 32.0 * CLOCK_GHZ / real'(BW_WINDOW);
    $display("read bandwidth %0.2f GB/s at 533 MHz (target %0.1f), %0d reads in flight at most",
             gbs, TARGET_GBS, mem.max_reads);
    if (gbs < TARGET_GBS) begin
      $display("ERROR: read bandwidth below target");
      errors++;
    end
    if (mem.max_reads > AXI_RD_MAX) begin
      $display("ERROR: more than %0d reads outstanding", AXI_RD_MAX);
      errors++;
    end
    drain(4000);
  endtask

  // Two write clients with full bursts and no data gaps, so the write data
  // channel is the limit
  task automatic run_write_bandwidth();
    longint start_beats;
    real gbs;
    full_bursts  = 1;
    wr_enable[0] = 1;
    wr_enable[1] = 1;
    cycles(BW_WARMUP);
    start_beats = w_beats;
    cycles(BW_WINDOW);
    gbs = real'(w_beats - start_beats) * 32.0 * CLOCK_GHZ / real'(BW_WINDOW);
    $display("write bandwidth %0.2f GB/s at 533 MHz (target %0.1f)", gbs, TARGET_GBS);
    if (gbs < TARGET_GBS) begin
      $display("ERROR: write bandwidth below target");
      errors++;
    end
    drain(4000);
    check_written();
  endtask

  task automatic run_order();
    int max_before;
    int max_after;
    setup_errors();
    mem.jitter     = 400;
    mem.interleave = 1;
    mem.stall_pct  = 20;
    rd_ready_pct   = 70;
    wr_gap_pct     = 30;

    // Mixed traffic
    for (int c = 0; c < NUM_RD; c++) rd_enable[c] = 1;
    for (int c = 0; c < NUM_WR; c++) wr_enable[c] = 1;
    cycles(6000);

    // Reset in mid-traffic, then traffic again
    apply_reset(5);
    mem.max_writes = 0;
    setup_errors();
    for (int c = 0; c < NUM_RD; c++) rd_enable[c] = 1;
    for (int c = 0; c < NUM_WR; c++) wr_enable[c] = 1;
    cycles(6000);
    drain(20000);
    check_written();

    // Cube reservation: other writers stay below 14 outstanding
    clear_clients();
    mem.max_writes    = 0;
    mem.stall_pct     = 0;
    wr_gap_pct        = 0;
    full_bursts       = 1;
    mem.jitter        = 0;
    mem.write_latency = 800;
    acquiring         = 1'b1;
    for (int c = 1; c < NUM_WR; c++) wr_enable[c] = 1;
    cycles(4000);
    max_before = mem.max_writes;
    drain(20000);
    acquiring = 1'b0;
    mem.max_writes = 0;
    for (int c = 1; c < NUM_WR; c++) wr_enable[c] = 1;
    cycles(4000);
    drain(20000);
    max_after = mem.max_writes;
    acquiring = 1'b1;
    mem.max_writes = 0;
    wr_enable[0] = 1;
    cycles(4000);
    drain(20000);
    acquiring = 1'b0;
    $display(
        "writes outstanding at most: %0d others while acquiring, %0d others otherwise, %0d cube",
        max_before, max_after, mem.max_writes);
    if (max_before > AXI_WR_MAX - 2 || max_after != AXI_WR_MAX || mem.max_writes != AXI_WR_MAX) begin
      $display("ERROR: write slot reservation");
      errors++;
    end

    // Doppler reader limit, with slots left for the snapshot reader
    for (int c = 0; c < NUM_RD; c++) rd_in_flight_max[c] = 0;
    full_bursts  = 1;
    rd_ready_pct = 100;
    rd_enable[1] = 1;
    cycles(3000);
    rd_enable[2] = 1;
    cycles(3000);
    drain(20000);
    $display("reads in flight at most: Doppler %0d, snapshot %0d", rd_in_flight_max[1],
             rd_in_flight_max[2]);
    if (rd_in_flight_max[1] != DFFT_LIMIT || rd_in_flight_max[2] < AXI_RD_MAX - DFFT_LIMIT) begin
      $display("ERROR: Doppler reader slot limit");
      errors++;
    end
    rd_ready_pct = 70;
    full_bursts  = 0;

    // Stop holds back new addresses
    rd_enable[2] = 1;
    wr_enable[2] = 1;
    cycles(300);
    stop = 1'b1;
    cycles(2000);
    if (!axi_idle) begin
      $display("ERROR: AXI_IDLE not set while stopped");
      errors++;
    end
    stop = 1'b0;
    drain(20000);
    check_written();

    $display("read bursts %0d, write bursts %0d, read error beats %0d, write errors %0d",
             rd_bursts_done, wr_bursts_done, rd_err_seen, wr_err_seen);
    if (rd_err_seen == 0 || wr_err_seen == 0 || rd_bursts_done < 300 || wr_bursts_done < 300) begin
      $display("ERROR: too little traffic or no error response seen");
      errors++;
    end
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "order";
    for (int c = 0; c < NUM_RD; c++) begin
      rd_in_flight_max[c] = 0;
      rd_enable[c] = 0;
      rd_slot[c] = 0;
      rd_beats[c] = 0;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      wr_enable[c] = 0;
      wr_slot[c]   = 0;
    end
    clear_clients();
    cycles(5);
    i_rst_n = 1'b1;
    cycles(5);
    if (mode == "bw") run_bandwidth();
    else if (mode == "wbw") run_write_bandwidth();
    else run_order();
    if (errors == 0 && mem.errors == 0) $display("PASS tb_axi_mgr %s", mode);
    else
      $fatal(
          1, "FAIL tb_axi_mgr %s: %0d errors, %0d memory model errors", mode, errors, mem.errors
      );
    $display("%0d cycles", cycle_count);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "FAIL tb_axi_mgr: timeout");
  end

endmodule
