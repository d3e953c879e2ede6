// ============================================================================
// tb_kr_afft.sv : kr_afft testbench over several frames
// ============================================================================

module tb_kr_afft;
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
  int                      ref_stall_pct = 30;
  int                      abort_at = 0;
  int                      interval_limit = 0;
  int                      max_cycles = 2000000;
  int                      errors = 0;
  int                      reset_at = 0;
  int                      cut_beats = 0;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  frame_cfg_t  [ NCTX-1:0] ctx_cfg;
  logic                    start;
  logic        [CTX_W-1:0] start_ctx;
  logic                    abort;
  logic                    idle;
  logic                    grid_valid;
  logic                    grid_ready;
  grid_smp_t               grid;
  logic                    pc_valid;
  logic                    pc_ready;
  pc_item_t                pc;
  logic                    ref_valid;
  logic                    ref_ready;
  refine_smp_t             ref_beat;

  kr_afft u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ctx_cfg   (ctx_cfg),
      .i_start     (start),
      .i_start_ctx (start_ctx),
      .i_abort     (abort),
      .o_idle      (idle),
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

  typedef struct {
    int log2_naz;
    int log2_nel;
    int log2_nd;
    int thresh;
    int count;
    int refine_en;
    int refine_limit;
    int records;
    int beats;
    int dop_avg;
  } frame_t;

  frame_t    frames     [$];
  grid_smp_t items      [$];
  int        frame_first[$];
  record_t   expected   [$];
  beat_t     requests   [$];
  int        got_file;

  task automatic load_vectors();
    int fd;
    int v[$];
    grid_smp_t item;
    record_t record;
    beat_t beat;

    fd = $fopen("frames.txt", "r");
    while (read_fields(
        fd, "dddddddddd", v
    )) begin
      frames.push_back('{v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9]});
    end
    $fclose(fd);

    fd = $fopen("requests.txt", "r");
    while (read_beat(fd, beat)) requests.push_back(beat);
    $fclose(fd);

    // Power and noise in hex
    fd = $fopen("grid.txt", "r");
    while (read_fields(
        fd, "dddddddddddddddhhd", v
    )) begin
      item           = '0;
      item.re        = 18'(v[0]);
      item.im        = 18'(v[1]);
      item.lo_re     = 18'(v[2]);
      item.lo_im     = 18'(v[3]);
      item.hi_re     = 18'(v[4]);
      item.hi_im     = 18'(v[5]);
      item.az        = 7'(v[6]);
      item.el        = 4'(v[7]);
      item.zero_row  = v[8][0];
      item.eor       = v[9][0];
      item.eod       = v[10][0];
      item.exp       = 6'(v[11]);
      item.det.rbin  = 11'(v[12]);
      item.det.dbin  = 9'(v[13]);
      item.det.index = DET_W'(v[14]);
      item.det.power = 32'(v[15]);
      item.det.noise = 32'(v[16]);
      item.det.eof   = v[17][0];
      items.push_back(item);
    end
    $fclose(fd);

    fd = $fopen("expected.txt", "r");
    while (read_record(fd, record)) expected.push_back(record);
    $fclose(fd);
    $display("loaded %0d frames, %0d items, %0d records, %0d request beats", frames.size(),
             items.size(), expected.size(), requests.size());
  endtask

  function automatic frame_cfg_t make_cfg(frame_t frame);
    frame_cfg_t cfg;
    cfg               = '0;
    cfg.log2_naz      = 3'(frame.log2_naz);
    cfg.log2_nel      = 3'(frame.log2_nel);
    cfg.log2_nd       = 4'(frame.log2_nd);
    cfg.refine_thresh = 16'(frame.thresh);
    cfg.refine_en     = frame.refine_en[0];
    cfg.refine_limit  = DET_W'(frame.refine_limit);
    cfg.dop_avg_en    = frame.dop_avg[0];
    return cfg;
  endfunction

  // ==========================================================================
  // Grid source
  // ==========================================================================

  int   item_next = 0;
  int   item_end = 0;
  logic source_on = 1'b0;

  always @(posedge clk) begin
    int next;
    if (!rst_n || !source_on) begin
      grid_valid <= 1'b0;
    end else begin
      next = item_next + int'(grid_valid && grid_ready);
      if (!grid_valid || grid_ready) begin
        if (next < item_end && ($urandom_range(99) >= stall_pct)) begin
          grid_valid   <= 1'b1;
          grid         <= items[next];
          grid.det.ctx <= start_ctx;
        end else begin
          grid_valid <= 1'b0;
        end
      end
      item_next = next;
    end
  end

  // ==========================================================================
  // Record sink, checks and interval
  // ==========================================================================

  int received = 0;
  int beats_received = 0;
  int frame_beats_end = 0;
  int last_record_cycle = 0;
  int interval_max = 0;
  int interval_sum = 0;
  int interval_count = 0;
  int frame_records = 0;
  int order_index = 0;

  always @(posedge clk) pc_ready <= ($urandom_range(99) >= stall_pct);
  always @(posedge clk) ref_ready <= ($urandom_range(99) >= ref_stall_pct);

  // No output is offered from the second cycle of reset on
  int reset_cycles = 0;

  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles >= 1 && (pc_valid || ref_valid || grid_ready)) begin
      $display("ERROR output offered in reset at cycle %0d", cycle);
      errors++;
    end
  end

  // A detection is finished by its record or by the last beat of its request
  function automatic void detection_done(int index);
    if (index < order_index) begin
      $display("ERROR detection %0d finished after detection %0d", index, order_index);
      errors++;
    end
    order_index = index;
    frame_records++;
    if (frame_records > 2) begin
      interval_sum += cycle - last_record_cycle;
      interval_count++;
      if (cycle - last_record_cycle > interval_max) interval_max = cycle - last_record_cycle;
    end
    last_record_cycle = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pc_valid && pc_ready) begin
      record_t want;
      record_t got;
      got = record_of(pc);
      if (!pc.eof) begin
        $fdisplay(got_file, "%0d %0d %0d %0d", got.det_index, got.azimuth, got.elevation,
                  got.flags);
        detection_done(got.det_index);
      end else begin
        frame_records = 0;
        order_index   = 0;
        if (beats_received != frame_beats_end) begin
          $display("ERROR eof after %0d of %0d request beats", beats_received, frame_beats_end);
          errors++;
        end
      end
      if (received >= expected.size()) begin
        $display("ERROR extra record at cycle %0d", cycle);
        errors++;
      end else begin
        want = expected[received];
        if (got != want || pc.rec.reserved2 != '0 || pc.rec.reserved3 != '0 ||
            pc.eof && pc.rec != '0) begin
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

  always @(posedge clk) begin
    if (rst_n && ref_valid && ref_ready) begin
      beat_t want;
      beat_t got;
      got = beat_of(ref_beat);
      if (ref_beat.last) begin
        $fdisplay(got_file, "%0d %0d %0d %0d", got.det_index, got.az_fft, got.el_fft, 6);
        detection_done(got.det_index);
      end
      if (beats_received >= frame_beats_end) begin
        $display("ERROR extra request beat at cycle %0d: %p", cycle, got);
        errors++;
      end else begin
        want = requests[beats_received];
        if (got != want || ref_beat.det.ctx != start_ctx || ref_beat.det.eof) begin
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

  task automatic wait_idle(int limit);
    int count;
    count = 0;
    while (!idle && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (!idle) begin
      $display("ERROR unit not idle after %0d cycles", limit);
      errors++;
    end
  endtask

  // Frame start, then its items from first on
  task automatic start_frame(input int number, input int first);
    start     <= 1'b1;
    start_ctx <= CTX_W'(number % NCTX);
    @(posedge clk);
    start <= 1'b0;
    item_next = first;
    source_on <= 1'b1;
  endtask

  initial begin
    int first_item;
    int first_record;
    int first_beat;
    int frame_items;
    void'($value$plusargs("stall=%d", stall_pct));
    ref_stall_pct = stall_pct;
    void'($value$plusargs("ref_stall=%d", ref_stall_pct));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("interval=%d", interval_limit));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("cut_beats=%d", cut_beats));
    load_vectors();
    got_file  = $fopen("got.txt", "w");
    ctx_cfg   = '0;
    start     = 1'b0;
    start_ctx = '0;
    abort     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    first_item   = 0;
    first_record = 0;
    first_beat   = 0;
    for (int number = 0; number < frames.size(); number++) begin
      // Items of this frame: every detection plus the eof item
      frame_items = 0;
      for (int count = 0; count <= frames[number].count; count++) begin
        while (!items[first_item+frame_items].eod) frame_items++;
        frame_items++;
      end
      ctx_cfg[number%NCTX] = make_cfg(frames[number]);
      @(posedge clk);
      start_frame(number, first_item);
      item_end = first_item + frame_items;
      frame_beats_end = first_beat + frames[number].beats;

      if (number == 0 && reset_at > 0) begin
        repeat (reset_at) @(posedge clk);
        while (beats_received < cut_beats) @(posedge clk);
        $display("reset at cycle %0d after %0d records and %0d request beats", cycle, received,
                 beats_received);
        rst_n     <= 1'b0;
        source_on <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        received       = first_record;
        beats_received = first_beat;
        order_index    = 0;
        frame_records  = 0;
        // Offer an item in the first cycle after reset, with no frame started
        item_next      = first_item;
        source_on <= 1'b1;
        @(posedge clk);
        #0;
        if (grid_ready && grid_valid) begin
          $display("ERROR grid item taken with no frame after reset");
          errors++;
        end
        source_on <= 1'b0;
        @(posedge clk);
        ctx_cfg[number%NCTX] = make_cfg(frames[number]);
        start_frame(number, first_item);
      end

      if (number == 0 && abort_at > 0) begin
        repeat (abort_at) @(posedge clk);
        while (beats_received < cut_beats) @(posedge clk);
        $display("abort at cycle %0d after %0d records and %0d request beats", cycle, received,
                 beats_received);
        abort     <= 1'b1;
        source_on <= 1'b0;
        @(posedge clk);
        abort <= 1'b0;
        wait_idle(100);
        received             = first_record;
        beats_received       = first_beat;
        order_index          = 0;
        frame_records        = 0;
        // Access right after the abort: the frame restarts at once
        ctx_cfg[number%NCTX] = make_cfg(frames[number]);
        start_frame(number, first_item);
      end

      while (received < first_record + frames[number].records && cycle < max_cycles) begin
        @(posedge clk);
      end
      source_on <= 1'b0;
      wait_idle(100);
      if (beats_received != frame_beats_end) begin
        $display("ERROR frame %0d: %0d of %0d request beats", number, beats_received - first_beat,
                 frames[number].beats);
        errors++;
      end
      first_item += frame_items;
      first_record += frames[number].records;
      first_beat += frames[number].beats;
    end

    repeat (20) @(posedge clk);
    $fclose(got_file);
    if (received != expected.size()) begin
      $display("ERROR received %0d of %0d records", received, expected.size());
      errors++;
    end
    if (beats_received != requests.size()) begin
      $display("ERROR received %0d of %0d request beats", beats_received, requests.size());
      errors++;
    end
    if (interval_count > 0) begin
      $display("interval per detection: mean %0d, max %0d cycles over %0d detections",
               interval_sum / interval_count, interval_max, interval_count);
      if (interval_limit > 0 && interval_max > interval_limit) begin
        $display("ERROR interval %0d above %0d", interval_max, interval_limit);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS kr_afft %0d records and %0d request beats in %0d cycles", received,
               beats_received, cycle);
    end else begin
      $display("FAIL kr_afft %0d errors", errors);
    end
    $finish;
  end

endmodule
