// ============================================================================
// tb_kr_chain.sv : kr_snap and kr_afft on a radar scene
// ============================================================================

module tb_kr_chain;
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
  logic                    afft_idle;
  logic                    pc_valid;
  logic                    pc_ready;
  pc_item_t                pc;
  logic                    ref_valid;
  logic                    ref_ready;
  refine_smp_t             ref_beat;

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

  kr_afft u_afft (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ctx_cfg   (ctx_cfg),
      .i_start     (start),
      .i_start_ctx (start_ctx),
      .i_abort     (abort),
      .o_idle      (afft_idle),
      .i_grid_valid(grid_valid),
      .o_grid_ready(grid_ready),
      .i_grid      (grid),
      .o_pc_valid  (pc_valid),
      .i_pc_ready  (pc_ready),
      .o_pc        (pc),
      .o_ref_valid (ref_valid),
      .i_ref_ready (ref_ready),
      .o_ref       (ref_beat)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================

  int      num_tx;
  int      log2_nd;
  int      avg;
  int      log2_naz;
  int      log2_nel;
  int      use_bank;
  int      cube_page;
  int      dexp_page;
  int      nr_used;
  int      refine_en;
  int      refine_limit;
  beat_t   requests     [$];
  record_t expected     [$];
  int      got_file;

  task automatic load_vectors();
    int fd;
    int code;
    record_t record;
    beat_t beat;

    fd = $fopen("cfg.txt", "r");
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %h %h %d %d %d",
        num_tx,
        log2_nd,
        avg,
        log2_naz,
        log2_nel,
        use_bank,
        cube_page,
        dexp_page,
        nr_used,
        refine_en,
        refine_limit
    );
    $fclose(fd);
    u_src.load("dets.txt", "cal.txt");
    u_mem.load("mem.txt");

    fd = $fopen("expected.txt", "r");
    while (read_record(fd, record)) expected.push_back(record);
    $fclose(fd);
    fd = $fopen("requests.txt", "r");
    while (read_beat(fd, beat)) requests.push_back(beat);
    $fclose(fd);
    $display("loaded %0d beats, %0d detections, %0d records, %0d request beats",
             u_mem.memory.num(), u_src.dets.size(), expected.size(), requests.size());
  endtask

  function automatic frame_cfg_t make_cfg(int ctx);
    frame_cfg_t cfg;
    cfg               = '0;
    cfg.log2_nr       = 4'd7;
    cfg.log2_nd       = 4'(log2_nd);
    cfg.num_tx        = 4'(num_tx);
    cfg.dop_avg_en    = avg[0];
    cfg.log2_naz      = 3'(log2_naz);
    cfg.log2_nel      = 3'(log2_nel);
    cfg.cal_bank      = use_bank[0];
    cfg.cube_page     = PAGE_W'(cube_page);
    cfg.dexp_page     = PAGE_W'(dexp_page);
    cfg.frame_id      = 16'(ctx);
    cfg.refine_thresh = 16'h0100;
    cfg.refine_en     = refine_en[0];
    cfg.refine_limit  = DET_W'(refine_limit);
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
  // Record sink and checks
  // ==========================================================================

  int received = 0;
  int beats_received = 0;

  always @(posedge clk) pc_ready <= ($urandom_range(99) >= stall_pct);

  always @(posedge clk) begin
    if (rst_n && pc_valid && pc_ready) begin
      record_t want;
      record_t got;
      got = record_of(pc);
      if (!pc.eof) $fdisplay(got_file, "%0d %0d %0d", got.det_index, got.azimuth, got.flags);
      if (pc.eof && beats_received != requests.size()) begin
        $display("ERROR eof after %0d of %0d request beats", beats_received, requests.size());
        errors++;
      end
      if (received >= expected.size()) begin
        $display("ERROR extra record at cycle %0d", cycle);
        errors++;
      end else begin
        want = expected[received];
        if (got != want) begin
          $display("ERROR record %0d: got %p", received, got);
          $display("      expected %p", want);
          errors++;
        end
      end
      received++;
    end
  end

  // ==========================================================================
  // Request sink and checks
  // ==========================================================================

  always @(posedge clk) ref_ready <= ($urandom_range(99) >= stall_pct);

  always @(posedge clk) begin
    if (rst_n && ref_valid && ref_ready) begin
      beat_t want;
      beat_t got;
      got = beat_of(ref_beat);
      // The requested mark stands in for the record's flags in the scene check
      if (ref_beat.last) $fdisplay(got_file, "%0d %0d %0d", got.det_index, got.az_fft, 4);
      if (beats_received >= requests.size()) begin
        $display("ERROR extra request beat at cycle %0d: %p", cycle, got);
        errors++;
      end else begin
        want = requests[beats_received];
        if (got != want || ref_beat.det.ctx != start_ctx) begin
          $display("ERROR request beat %0d: got %p", beats_received, got);
          $display("      expected %p", want);
          errors++;
        end
      end
      beats_received++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    load_vectors();
    got_file = $fopen("got.txt", "w");
    for (int ctx = 0; ctx < NCTX; ctx++) ctx_cfg[ctx] = make_cfg(ctx);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    u_src.load_cal();

    if (abort_at > 0) begin
      u_src.start_frame(2);
      repeat (abort_at) @(posedge clk);
      $display("abort at cycle %0d after %0d items", cycle, received);
      u_src.abort_frame(20000);
      // Items before the abort were checked as a prefix; the new frame starts over
      received = 0;
      beats_received = 0;
      repeat (3000) @(posedge clk);
    end

    if (reset_at > 0) begin
      u_src.start_frame(3);
      repeat (reset_at) @(posedge clk);
      $display("reset at cycle %0d after %0d items", cycle, received);
      rst_n           <= 1'b0;
      u_src.source_on <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      received = 0;
      beats_received = 0;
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

    u_src.start_frame(1);
    while (received < expected.size() && cycle < max_cycles) @(posedge clk);
    u_src.stop_frame(5000);
    repeat (50) @(posedge clk);
    $fclose(got_file);
    if (!afft_idle) begin
      $display("ERROR kr_afft not idle");
      errors++;
    end
    if (received != expected.size()) begin
      $display("ERROR received %0d of %0d records", received, expected.size());
      errors++;
    end
    if (beats_received != requests.size()) begin
      $display("ERROR received %0d of %0d request beats", beats_received, requests.size());
      errors++;
    end
    if (u_mem.unmapped != 0) begin
      $display("ERROR %0d beats read from unmapped addresses", u_mem.unmapped);
      errors++;
    end
    if (u_mem.outstanding != 0) begin
      $display("ERROR %0d reads still outstanding", u_mem.outstanding);
      errors++;
    end
    errors += u_src.errors;
    if (errors == 0) begin
      $display("PASS kr_snap and kr_afft %0d records and %0d request beats in %0d cycles",
               received, beats_received, cycle);
    end else begin
      $display("FAIL kr_snap and kr_afft %0d errors", errors);
    end
    $finish;
  end

endmodule
