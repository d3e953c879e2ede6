// ============================================================================
// tb_kr_dfft.sv : kr_dfft testbench with a memory client responder
// ============================================================================

module tb_kr_dfft;
  import kr_pkg::*;

  localparam int MEM_BEATS_LOG2 = 19;
  localparam int MEM_BEATS = 1 << MEM_BEATS_LOG2;
  localparam int CTX = 1;
  localparam int CTX_NEXT = 2;
  localparam longint TIMEOUT = 64'd4_000_000;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int unsigned                 log2_nr = 7;
  int unsigned                 log2_nd = 5;
  int unsigned                 num_tx = 2;
  int unsigned                 pmap_en = 1;
  int unsigned                 cube_mant = 0;
  int unsigned                 next_mant = 0;
  int unsigned                 frames = 1;
  int unsigned                 frame_ctx = CTX;
  int unsigned                 mant_bits_now = 16;
  int unsigned                 dwin_bank = 1;
  int unsigned                 seed = 1;
  int unsigned                 read_latency = 64;
  int unsigned                 rreq_stall = 0;
  int unsigned                 rdata_gap = 0;
  int unsigned                 wreq_stall = 0;
  int unsigned                 wdata_stall = 0;
  int unsigned                 bresp_delay = 0;
  int unsigned                 pw_stall = 0;
  int unsigned                 abort_at = 0;
  int unsigned                 reset_at = 0;
  longint unsigned             cube_page = 0;
  longint unsigned             rexp_page = 0;
  longint unsigned             dexp_page = 0;
  longint unsigned             pmap_page = 0;
  longint unsigned             next_page_offset = 0;
  int unsigned                 dump_beats = 1;
  string                       mem_file;
  string                       dwin_file;
  string                       out_dir;

  logic            [WIN_W-1:0] dwin_words        [ND_MAX];

  // ==========================================================================
  // Device under test
  // ==========================================================================

  frame_cfg_t      [ NCTX-1:0] ctx_cfg;
  logic                        start;
  logic                        abort;
  logic                        idle;
  logic                        ram_wr_valid;
  cfg_ram_wr_t                 ram_wr;
  logic                        rreq_valid;
  logic                        rreq_ready;
  mem_req_t                    rreq;
  logic                        rdata_valid;
  logic                        rdata_ready;
  mem_rdata_t                  rdata;
  logic                        wreq_valid;
  logic                        wreq_ready;
  mem_req_t                    wreq;
  logic                        wdata_valid;
  logic                        wdata_ready;
  mem_wdata_t                  wdata;
  logic                        bresp_valid;
  mem_bresp_t                  bresp;
  logic            [     11:0] commit_rbins;
  logic                        pw_valid;
  logic                        pw_ready;
  power_word_t                 pw;

  kr_dfft u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (start),
      .i_start_ctx   (CTX_W'(frame_ctx)),
      .i_abort       (abort),
      .o_idle        (idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .o_rreq_valid  (rreq_valid),
      .i_rreq_ready  (rreq_ready),
      .o_rreq        (rreq),
      .i_rdata_valid (rdata_valid),
      .o_rdata_ready (rdata_ready),
      .i_rdata       (rdata),
      .o_wreq_valid  (wreq_valid),
      .i_wreq_ready  (wreq_ready),
      .o_wreq        (wreq),
      .o_wdata_valid (wdata_valid),
      .i_wdata_ready (wdata_ready),
      .o_wdata       (wdata),
      .i_bresp_valid (bresp_valid),
      .i_bresp       (bresp),
      .o_commit_rbins(commit_rbins),
      .o_pw_valid    (pw_valid),
      .i_pw_ready    (pw_ready),
      .o_pw          (pw)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  logic [AXI_DATA_W-1:0] mem[MEM_BEATS];
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int beat_index(logic [AXI_ADDR_W-1:0] addr);
    return int'(addr[MEM_BEATS_LOG2+4:5]);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ==========================================================================
  // Read responder, data in request order after the set latency
  // ==========================================================================

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    longint                due;
  } burst_t;

  burst_t send_queue       [$];
  logic   rdata_cube;
  longint cube_beats = 0;
  longint steady_begin = 0;
  longint steady_end = 0;
  int     send_beat = 0;
  int     reads_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_queue.delete();
      send_beat   <= 0;
      reads_open  <= 0;
      rreq_ready  <= 1'b0;
      rdata_valid <= 1'b0;
    end else begin
      int open;
      open = reads_open;
      if (rreq_valid && rreq_ready) begin
        burst_t entry;
        if (rreq.addr[8:0] != '0 || rreq.len != 4'hf || rreq.ctx != CTX_W'(frame_ctx)) begin
          $display("ERROR read request %h len %0d ctx %0d", rreq.addr, rreq.len, rreq.ctx);
          errors++;
        end
        entry.addr  = rreq.addr;
        entry.beats = int'(rreq.len) + 1;
        entry.due   = cycle + longint'(read_latency);
        send_queue.push_back(entry);
        open++;
      end
      rreq_ready <= !chance(rreq_stall);
      if (rdata_valid && rdata_ready && rdata.last) open--;
      reads_open <= open;

      // Next beat on the bus
      if (!rdata_valid || rdata_ready) begin
        rdata_valid <= 1'b0;
        if (send_queue.size() != 0 && send_queue[0].due <= cycle && !chance(rdata_gap)) begin
          rdata_valid <= 1'b1;
          rdata.data  <= mem[beat_index(send_queue[0].addr)+send_beat];
          rdata.last  <= (send_beat == send_queue[0].beats - 1);
          rdata.err   <= 1'b0;
          rdata_cube  <= (send_queue[0].addr[AXI_ADDR_W-1:12] < PAGE_W'(rexp_page));
          if (send_beat == send_queue[0].beats - 1) begin
            void'(send_queue.pop_front());
            send_beat <= 0;
          end else begin
            send_beat <= send_beat + 1;
          end
        end
      end
    end
  end

  // Steady rate over the middle 80 percent of the cube reads, M / 8 beats
  // per chirp, range bin and TX slot
  always @(posedge clk) begin
    longint total;
    total = longint'(1 << (log2_nr + log2_nd)) * num_tx * mant_bits_now / 8;
    if (start) begin
      cube_beats <= 0;
    end else if (rdata_valid && rdata_ready && rdata_cube) begin
      cube_beats <= cube_beats + 1;
      if (cube_beats == total / 10) steady_begin <= cycle;
      if (cube_beats == total - total / 10) steady_end <= cycle;
    end
  end

  // No transfer is offered while reset is asserted
  int reset_cycles = 0;

  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles >= 2 && (rreq_valid || wreq_valid || wdata_valid || pw_valid ||
                                  rdata_ready)) begin
      $display("ERROR transfer offered in reset");
      errors++;
    end
  end

  // ==========================================================================
  // Write responder, one response per burst in request order
  // ==========================================================================

  burst_t write_queue      [$];
  longint bresp_due        [$];
  int     write_beat = 0;
  longint last_due = 0;
  int     block_open       [int];
  int     block_of_burst   [$];
  int     block_of_response[$];
  int     writes_open = 0;

  function automatic int block_of(logic [AXI_ADDR_W-1:0] addr);
    longint unsigned offset;
    int r_tile;
    r_tile = (log2_nd > 8) ? 4 : 8;
    if (addr[AXI_ADDR_W-1:12] >= PAGE_W'(pmap_page)) begin
      offset = longint'(addr) - (pmap_page << 12);
      return int'(offset / (longint'(1 << log2_nd) * 4 * r_tile));
    end else if (addr[AXI_ADDR_W-1:12] >= PAGE_W'(dexp_page)) begin
      offset = longint'(addr) - (dexp_page << 12);
      return int'(offset / (longint'(1 << log2_nd) * 32 * r_tile));
    end
    offset = longint'(addr) - (cube_page << 12);
    return int'(offset / (longint'(1 << log2_nd) * 4 * mant_bits_now * r_tile * num_tx));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      bresp_due.delete();
      block_of_burst.delete();
      block_of_response.delete();
      block_open.delete();
      write_beat  <= 0;
      writes_open <= 0;
      wreq_ready  <= 1'b0;
      wdata_ready <= 1'b0;
      bresp_valid <= 1'b0;
    end else begin
      int open;
      open = writes_open;
      if (wreq_valid && wreq_ready) begin
        burst_t entry;
        int     block;
        if (wreq.addr[8:0] != '0 || wreq.len != 4'hf || wreq.ctx != CTX_W'(frame_ctx)) begin
          $display("ERROR write request %h len %0d", wreq.addr, wreq.len);
          errors++;
        end
        entry.addr  = wreq.addr;
        entry.beats = int'(wreq.len) + 1;
        entry.due   = 0;
        write_queue.push_back(entry);
        block = block_of(wreq.addr);
        block_of_burst.push_back(block);
        if (block_open.exists(block)) block_open[block] = block_open[block] + 1;
        else block_open[block] = 1;
        open++;
      end
      wreq_ready <= !chance(wreq_stall);

      if (wdata_valid && wdata_ready) begin
        if (write_queue.size() == 0) begin
          $display("ERROR write data ahead of its request");
          errors++;
        end else begin
          if (wdata.strb != '1) begin
            $display("ERROR write strobes %h", wdata.strb);
            errors++;
          end
          mem[beat_index(write_queue[0].addr)+write_beat] <= wdata.data;
          if (wdata.last != (write_beat == write_queue[0].beats - 1)) begin
            $display("ERROR write last at beat %0d", write_beat);
            errors++;
          end
          if (wdata.last) begin
            longint due;
            void'(write_queue.pop_front());
            write_beat <= 0;
            due = cycle + longint'($urandom_range(bresp_delay));
            if (due <= last_due) due = last_due + 1;
            last_due = due;
            bresp_due.push_back(due);
            block_of_response.push_back(block_of_burst.pop_front());
          end else begin
            write_beat <= write_beat + 1;
          end
        end
      end
      wdata_ready <= !chance(wdata_stall);

      bresp_valid <= 1'b0;
      if (bresp_due.size() != 0 && bresp_due[0] <= cycle) begin
        int block;
        void'(bresp_due.pop_front());
        block = block_of_response.pop_front();
        block_open[block] = block_open[block] - 1;
        bresp_valid <= 1'b1;
        bresp.err   <= 1'b0;
        bresp.ctx   <= CTX_W'(frame_ctx);
        open--;
      end
      writes_open <= open;
    end
  end

  // Every committed range block has all its responses
  logic [11:0] commit_seen = '0;

  always @(posedge clk) begin
    if (rst_n && commit_rbins != commit_seen) begin
      int r_tile;
      r_tile = (log2_nd > 8) ? 4 : 8;
      if (commit_rbins < commit_seen && commit_rbins != '0) begin
        $display("ERROR commit count fell from %0d to %0d", commit_seen, commit_rbins);
        errors++;
      end
      for (int b = 0; b < int'(commit_rbins) / r_tile; b++) begin
        if (block_open.exists(b) && block_open[b] != 0) begin
          $display("ERROR block %0d committed with %0d writes open", b, block_open[b]);
          errors++;
        end
      end
      commit_seen <= commit_rbins;
    end
  end

  // ==========================================================================
  // Power stream sink
  // ==========================================================================

  int pw_file = 0;
  int pw_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pw_ready <= 1'b0;
    end else begin
      if (pw_valid && pw_ready) begin
        if (pw_file != 0) begin
          $fdisplay(pw_file, "%08h %0d %0d %0d %0d %0d", pw.power, pw.rbin, pw.dbin, pw.eor,
                    pw.eof, pw.ctx);
        end
        pw_count <= pw_count + 1;
      end
      pw_ready <= !chance(pw_stall);
    end
  end

  // Progress trace
  int unsigned trace = 0;

  // A gate-level netlist has no lane counts or state register to show
`ifndef KR_GLS
  always @(posedge clk) begin
    if (trace != 0 && cycle % longint'(trace) == 0) begin
      $display("%0d: reads %0d writes %0d commit %0d pw %0d lanes %0d %0d state %0d", cycle,
               reads_open, writes_open, commit_rbins, pw_count, u_dut.lane_count[0],
               u_dut.lane_count[1], u_dut.state_r);
    end
  end
`endif

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic load_window(input int bank);
    for (int c = 0; c < ND_MAX; c++) begin
      ram_wr_valid <= 1'b1;
      ram_wr.ram   <= RAM_DWIN;
      ram_wr.bank  <= 1'(bank);
      ram_wr.addr  <= CFG_RAM_ADDR_W'(c);
      ram_wr.data  <= (bank == int'(dwin_bank)) ? 32'(dwin_words[c]) : 32'h2_aaaa;
      @(posedge clk);
    end
    ram_wr_valid <= 1'b0;
  endtask

  task automatic start_frame();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic check_commit();
    if (commit_rbins != 12'(1 << log2_nr)) begin
      $display("ERROR commit count %0d at the end", commit_rbins);
      errors++;
    end
  endtask

  task automatic wait_idle(output longint cycles);
    longint begin_cycle;
    begin_cycle = cycle;
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      if (cycle - begin_cycle > TIMEOUT) begin
        $display("ERROR timeout waiting for idle");
        $finish;
      end
    end
    cycles = cycle - begin_cycle;
  endtask

  initial begin
    longint cycles;
    frame_cfg_t cfg;

    if ($test$plusargs("build_only")) $finish;
    void'($value$plusargs("log2_nr=%d", log2_nr));
    void'($value$plusargs("log2_nd=%d", log2_nd));
    void'($value$plusargs("num_tx=%d", num_tx));
    void'($value$plusargs("pmap_en=%d", pmap_en));
    void'($value$plusargs("cube_mant=%d", cube_mant));
    void'($value$plusargs("next_mant=%d", next_mant));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("next_page_offset=%h", next_page_offset));
    void'($value$plusargs("dwin_bank=%d", dwin_bank));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("read_latency=%d", read_latency));
    void'($value$plusargs("rreq_stall=%d", rreq_stall));
    void'($value$plusargs("rdata_gap=%d", rdata_gap));
    void'($value$plusargs("wreq_stall=%d", wreq_stall));
    void'($value$plusargs("wdata_stall=%d", wdata_stall));
    void'($value$plusargs("bresp_delay=%d", bresp_delay));
    void'($value$plusargs("pw_stall=%d", pw_stall));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("cube_page=%h", cube_page));
    void'($value$plusargs("rexp_page=%h", rexp_page));
    void'($value$plusargs("dexp_page=%h", dexp_page));
    void'($value$plusargs("pmap_page=%h", pmap_page));
    void'($value$plusargs("dump_beats=%d", dump_beats));
    void'($value$plusargs("trace=%d", trace));
    void'($value$plusargs("mem=%s", mem_file));
    void'($value$plusargs("dwin=%s", dwin_file));
    void'($value$plusargs("out=%s", out_dir));
    void'($urandom(seed));

    // Contexts other than CTX and CTX_NEXT hold values that must not be
    // used, and CTX_NEXT holds the second frame at its own regions and M
    cfg = '0;
    cfg.log2_nr   = 4'(log2_nr);
    cfg.log2_nd   = 4'(log2_nd);
    cfg.num_tx    = 4'(num_tx);
    cfg.pmap_en   = pmap_en[0];
    cfg.dwin_bank = dwin_bank[0];
    cfg.cube_mant = cube_mant_e'(cube_mant);
    cfg.cube_page = PAGE_W'(cube_page);
    cfg.rexp_page = PAGE_W'(rexp_page);
    cfg.dexp_page = PAGE_W'(dexp_page);
    cfg.pmap_page = PAGE_W'(pmap_page);
    for (int c = 0; c < NCTX; c++) begin
      ctx_cfg[c] = cfg;
      if (c != CTX) begin
        ctx_cfg[c].log2_nd   = 4'd9;
        ctx_cfg[c].cube_mant = cube_mant_e'((cube_mant + 1) % 3);
        ctx_cfg[c].cube_page = ~PAGE_W'(cube_page);
      end
    end
    if (frames > 1) begin
      ctx_cfg[CTX_NEXT] = cfg;
      ctx_cfg[CTX_NEXT].cube_mant = cube_mant_e'(next_mant);
      ctx_cfg[CTX_NEXT].cube_page = PAGE_W'(cube_page + next_page_offset);
      ctx_cfg[CTX_NEXT].rexp_page = PAGE_W'(rexp_page + next_page_offset);
      ctx_cfg[CTX_NEXT].dexp_page = PAGE_W'(dexp_page + next_page_offset);
      ctx_cfg[CTX_NEXT].pmap_page = PAGE_W'(pmap_page + next_page_offset);
    end
    mant_bits_now = mant_bits(cube_mant_e'(cube_mant));

    start        = 1'b0;
    abort        = 1'b0;
    ram_wr_valid = 1'b0;
    ram_wr       = '0;
    $readmemh(dwin_file, dwin_words);
    $readmemh(mem_file, mem);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_window(0);
    load_window(1);

    // Abort in mid-traffic, then a full frame on a fresh image
    if (abort_at != 0) begin
      start_frame();
      repeat (abort_at) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      wait_idle(cycles);
      if (reads_open != 0 || writes_open != 0 || bresp_due.size() != 0) begin
        $display("ERROR idle after abort with %0d reads and %0d writes open", reads_open,
                 writes_open + bresp_due.size());
        errors++;
      end
      $display("abort drained in %0d cycles", cycles);
      $readmemh(mem_file, mem);
    end

    // Reset in mid-traffic, and a start in the first cycle after it
    if (reset_at != 0) begin
      start_frame();
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      $readmemh(mem_file, mem);
      rst_n <= 1'b1;
    end

    pw_file = $fopen({out_dir, "/power.txt"}, "w");
    start_frame();
    wait_idle(cycles);
    $fclose(pw_file);
    pw_file = 0;
    check_commit();

    // A second frame of another context and M, started in the first cycle
    // after the unit is idle
    if (frames > 1) begin
      $display("frame cycles %0d samples %0d", cycles, (1 << (log2_nr + log2_nd)) * num_tx * 16);
      frame_ctx     = CTX_NEXT;
      mant_bits_now = mant_bits(cube_mant_e'(next_mant));
      cube_page     = cube_page + next_page_offset;
      rexp_page     = rexp_page + next_page_offset;
      dexp_page     = dexp_page + next_page_offset;
      pmap_page     = pmap_page + next_page_offset;
      pw_file = $fopen({out_dir, "/power_next.txt"}, "w");
      start_frame();
      wait_idle(cycles);
      $fclose(pw_file);
      pw_file = 0;
      check_commit();
    end
    repeat (16) @(posedge clk);
    $writememh({out_dir, "/mem_out.hex"}, mem, 0, dump_beats - 1);
    $display("frame cycles %0d samples %0d", cycles, (1 << (log2_nr + log2_nd)) * num_tx * 16);
    $display(
        "steady %f samples/cycle",
        real'((1 << (log2_nr + log2_nd)) * num_tx * 16) * 0.8 / real'(steady_end - steady_begin));
    $display("TB errors %0d", errors);
    $finish;
  end

endmodule
