// ============================================================================
// tb_kr_snap.sv : kr_snap testbench with read memory model
// ============================================================================

module tb_kr_snap;
  import kr_pkg::*;
  import kr_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and options
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int                      stall_pct = 30;
  int                      abort_at = 0;
  int                      max_cycles = 400000;
  int                      errors = 0;
  int                      reset_at = 0;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  frame_cfg_t  [ NCTX-1:0] ctx_cfg;
  logic                    start;
  logic        [CTX_W-1:0] start_ctx;
  logic                    abort;
  logic                    idle;
  logic                    ram_wr_valid;
  cfg_ram_wr_t             ram_wr;
  logic                    det_valid;
  logic                    det_ready;
  det_t                    det;
  logic        [     11:0] commit_rbins;
  logic                    rreq_valid;
  logic                    rreq_ready;
  mem_req_t                rreq;
  logic                    rdata_valid;
  logic                    rdata_ready;
  mem_rdata_t              rdata;
  logic                    grid_valid;
  logic                    grid_ready;
  grid_smp_t               grid;

  kr_snap u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (start),
      .i_start_ctx   (start_ctx),
      .i_abort       (abort),
      .o_idle        (idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .i_det_valid   (det_valid),
      .o_det_ready   (det_ready),
      .i_det         (det),
      .i_commit_rbins(commit_rbins),
      .o_rreq_valid  (rreq_valid),
      .i_rreq_ready  (rreq_ready),
      .o_rreq        (rreq),
      .i_rdata_valid (rdata_valid),
      .o_rdata_ready (rdata_ready),
      .i_rdata       (rdata),
      .o_grid_valid  (grid_valid),
      .i_grid_ready  (grid_ready),
      .o_grid        (grid)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    int re;
    int im;
    int lo_re;
    int lo_im;
    int hi_re;
    int hi_im;
    int az;
    int el;
    int zero_row;
    int eor;
    int eod;
    int exp;
    int rbin;
    int dbin;
    int index;
    int eof;
  } item_t;

  int    num_tx;
  int    log2_nd;
  int    avg;
  int    log2_naz;
  int    log2_nel;
  int    use_bank;
  int    cube_page;
  int    dexp_page;
  int    nr_used;
  int    mant_code;
  item_t expected  [$];

  // Read bursts in request order and the detection that issues each
  typedef struct {
    longint addr;
    int     len;
    int     index;
  } burst_t;

  burst_t bursts             [$];
  int     bursts_through     [$];
  int     error_expected = 0;

  task automatic load_vectors();
    int fd;
    int code;
    int v[$];

    fd = $fopen("cfg.txt", "r");
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %h %h %d %d",
        num_tx,
        log2_nd,
        avg,
        log2_naz,
        log2_nel,
        use_bank,
        cube_page,
        dexp_page,
        nr_used,
        mant_code
    );
    $fclose(fd);
    u_src.load("dets.txt", "cal.txt");
    u_mem.load("mem.txt");
    u_mem.load_errors("errs.txt");

    // Requests through the end of each detection, for the prefetch check
    fd = $fopen("reqs.txt", "r");
    while (read_fields(
        fd, "hdd", v
    )) begin
      bursts.push_back('{longint'(v[0]), v[1], v[2]});
      while (bursts_through.size() <= v[2]) bursts_through.push_back(0);
      bursts_through[v[2]] = bursts.size();
      if (u_mem.error_bursts.exists(longint'(v[0]))) error_expected += v[1] + 1;
    end
    $fclose(fd);

    fd = $fopen("expected.txt", "r");
    while (read_fields(
        fd, "dddddddddddddddd", v
    )) begin
      expected.push_back('{v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11],
                         v[12], v[13], v[14], v[15]});
    end
    $fclose(fd);
    $display("loaded %0d beats, %0d detections, %0d items", u_mem.memory.num(), u_src.dets.size(),
             expected.size());
  endtask

  function automatic frame_cfg_t make_cfg(int ctx);
    frame_cfg_t cfg;
    cfg            = '0;
    cfg.log2_nr    = 4'd7;
    cfg.log2_nd    = 4'(log2_nd);
    cfg.num_tx     = 4'(num_tx);
    cfg.dop_avg_en = avg[0];
    cfg.log2_naz   = 3'(log2_naz);
    cfg.log2_nel   = 3'(log2_nel);
    cfg.cal_bank   = use_bank[0];
    cfg.cube_page  = PAGE_W'(cube_page);
    cfg.dexp_page  = PAGE_W'(dexp_page);
    cfg.cube_mant  = cube_mant_e'(mant_code);
    cfg.frame_id   = 16'(ctx);
    return cfg;
  endfunction

  // ==========================================================================
  // Frame control, detections and read memory
  // ==========================================================================

  kr_tb_snap_src u_src (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .i_stall_pct   (stall_pct),
      .i_nr_used     (nr_used),
      .o_start       (start),
      .o_start_ctx   (start_ctx),
      .o_abort       (abort),
      .i_idle        (idle),
      .o_ram_wr_valid(ram_wr_valid),
      .o_ram_wr      (ram_wr),
      .o_det_valid   (det_valid),
      .i_det_ready   (det_ready),
      .o_det         (det),
      .o_commit_rbins(commit_rbins)
  );

  kr_tb_rd_mem u_mem (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .i_stall_pct  (stall_pct),
      .i_rreq_valid (rreq_valid),
      .o_rreq_ready (rreq_ready),
      .i_rreq       (rreq),
      .o_rdata_valid(rdata_valid),
      .i_rdata_ready(rdata_ready),
      .o_rdata      (rdata)
  );

  // ==========================================================================
  // Grid sink and checks
  // ==========================================================================

  int   received = 0;
  logic sink_on = 1'b1;
  int   requests = 0;
  int   prefetched = 0;

  // Every burst against the expected list, and inside one 4 KB page
  always @(posedge clk) begin
    if (rst_n && rreq_valid && rreq_ready) begin
      if (int'(rreq.addr[11:0]) + 32 * (int'(rreq.len) + 1) > 4096) begin
        $display("ERROR burst at %h of %0d beats crosses 4 KB", rreq.addr, int'(rreq.len) + 1);
        errors++;
      end
      if (requests >= bursts.size()) begin
        $display("ERROR extra burst at %h", rreq.addr);
        errors++;
      end else if (longint'(rreq.addr) != bursts[requests].addr ||
                   int'(rreq.len) != bursts[requests].len) begin
        if (errors < 10) begin
          $display("ERROR burst %0d at %h len %0d, expected %h len %0d", requests, rreq.addr,
                   rreq.len, bursts[requests].addr, bursts[requests].len);
        end
        errors++;
      end
      requests++;
    end
  end

  // Requests of the next detection that went out before this one's last item
  function automatic int through(input int index);
    return bursts_through[index];
  endfunction

  always @(posedge clk) begin
    if (rst_n && grid_valid && grid_ready && grid.eod && !grid.det.eof &&
        int'(grid.det.index) < u_src.dets.size() - 2 &&
        requests > through(
            int'(grid.det.index)
        )) begin
      prefetched++;
    end
  end

  always @(posedge clk) grid_ready <= sink_on && ($urandom_range(99) >= stall_pct);

  always @(posedge clk) begin
    if (rst_n && grid_valid && grid_ready) begin
      item_t want;
      if (received >= expected.size()) begin
        $display("ERROR extra grid item at cycle %0d", cycle);
        errors++;
      end else begin
        want = expected[received];
        if (int'(grid.re) != want.re || int'(grid.im) != want.im ||
            int'(grid.lo_re) != want.lo_re || int'(grid.lo_im) != want.lo_im ||
            int'(grid.hi_re) != want.hi_re || int'(grid.hi_im) != want.hi_im ||
            int'(grid.az) != want.az ||
            int'(grid.el) != want.el || int'(grid.zero_row) != want.zero_row ||
            int'(grid.eor) != want.eor || int'(grid.eod) != want.eod ||
            (!want.eof && int'(grid.exp) != want.exp) || int'(grid.det.rbin) != want.rbin ||
            int'(grid.det.dbin) != want.dbin || int'(grid.det.index) != want.index ||
            int'(grid.det.eof) != want.eof) begin
          if (errors < 10) begin
            $display(
                "ERROR item %0d: got re %0d im %0d lo %0d %0d hi %0d %0d az %0d el %0d zr %0d eor %0d eod %0d exp %0d det %0d/%0d/%0d eof %0d",
                received, grid.re, grid.im, grid.lo_re, grid.lo_im, grid.hi_re, grid.hi_im,
                grid.az, grid.el, grid.zero_row, grid.eor, grid.eod, grid.exp, grid.det.rbin,
                grid.det.dbin, grid.det.index, grid.det.eof);
            $display(
                "      expected re %0d im %0d lo %0d %0d hi %0d %0d az %0d el %0d zr %0d eor %0d eod %0d exp %0d det %0d/%0d/%0d eof %0d",
                want.re, want.im, want.lo_re, want.lo_im, want.hi_re, want.hi_im, want.az, want.el,
                want.zero_row, want.eor, want.eod, want.exp, want.rbin, want.dbin, want.index,
                want.eof);
          end
          errors++;
        end
      end
      received++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic start_frame(int ctx);
    requests   = 0;
    prefetched = 0;
    u_src.start_frame(ctx);
  endtask

  initial begin
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    load_vectors();
    for (int ctx = 0; ctx < NCTX; ctx++) ctx_cfg[ctx] = make_cfg(ctx);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    u_src.load_cal();

    if (abort_at > 0) begin
      start_frame(2);
      repeat (abort_at) @(posedge clk);
      $display("abort at cycle %0d after %0d items", cycle, received);
      u_src.abort_frame(20000);
      // Items before the abort were checked as a prefix; the new frame starts over
      received = 0;
      repeat (3000) @(posedge clk);
    end

    if (reset_at > 0) begin
      start_frame(3);
      repeat (reset_at) @(posedge clk);
      $display("reset at cycle %0d after %0d items", cycle, received);
      rst_n           <= 1'b0;
      u_src.source_on <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      received = 0;
      u_src.det_next = 0;
      // A detection offered from the first cycle after reset waits for a frame
      u_src.source_on <= 1'b1;
      stall_pct = 0;
      repeat (4) @(posedge clk);
      if (u_src.det_next != 0) begin
        $display("ERROR detection taken with no frame after reset");
        errors++;
      end
      void'($value$plusargs("stall=%d", stall_pct));
      u_src.load_cal();
      repeat (2100) @(posedge clk);
    end

    start_frame(1);
    while (received < expected.size() && cycle < max_cycles) @(posedge clk);
    u_src.stop_frame(5000);
    repeat (50) @(posedge clk);
    if (received != expected.size()) begin
      $display("ERROR received %0d of %0d items", received, expected.size());
      errors++;
    end
    if (u_mem.unmapped != 0) begin
      $display("ERROR %0d beats read from unmapped addresses", u_mem.unmapped);
      errors++;
    end
    if (abort_at == 0 && reset_at == 0 && u_mem.error_beats != error_expected) begin
      $display("ERROR %0d beats returned SLVERR, expected %0d", u_mem.error_beats, error_expected);
      errors++;
    end
    if (u_mem.outstanding != 0) begin
      $display("ERROR %0d reads still outstanding", u_mem.outstanding);
      errors++;
    end
    $display("requests of the next detection issued early for %0d of %0d detections", prefetched,
             u_src.dets.size() - 2);
    $display("%0d bursts, %0d beats with SLVERR", requests, u_mem.error_beats);
    if (abort_at == 0 && reset_at == 0 && u_src.dets.size() > 3 && prefetched == 0) begin
      $display("ERROR no detection was prefetched");
      errors++;
    end
    errors += u_src.errors;
    if (errors == 0) begin
      $display("PASS kr_snap %0d items in %0d cycles", received, cycle);
    end else begin
      $display("FAIL kr_snap %0d errors", errors);
    end
    $finish;
  end

endmodule
