// ============================================================================
// tb_kr_rsp.sv : top-level testbench running command files
// ============================================================================

`timescale 1ns / 1ps

module tb_kr_rsp;

  import kr_pkg::*;

  // Reduced sizes keep CI builds small; full size is a build option
`ifdef KR_FULL_SIZE
  localparam int NR_MAX = 2048;
  localparam int ND_MAX = 512;
`elsif KR_ND512
  localparam int NR_MAX = 512;
  localparam int ND_MAX = 512;
`else
  localparam int NR_MAX = 512;
  localparam int ND_MAX = 64;
`endif

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  always #0.938 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Design and bus-functional models
  // ==========================================================================

  logic [     NPORT-1:0]                  axis_tvalid;
  logic [     NPORT-1:0]                  axis_tready;
  logic [     NPORT-1:0][AXIS_DATA_W-1:0] axis_tdata;
  logic [     NPORT-1:0][AXIS_USER_W-1:0] axis_tuser;

  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [APB_ADDR_W-1:0]                  paddr;
  logic [APB_DATA_W-1:0]                  pwdata;
  logic [           3:0]                  pstrb;
  logic [           2:0]                  pprot;
  logic [APB_DATA_W-1:0]                  prdata;
  logic                                   pready;
  logic                                   pslverr;

  kr_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic irq_done;
  logic irq_overflow;
  logic irq_error;

  kr_rsp #(
      .NR_MAX(NR_MAX),
      .ND_MAX(ND_MAX)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s0_axis_tvalid(axis_tvalid[0]),
      .o_s0_axis_tready(axis_tready[0]),
      .i_s0_axis_tdata (axis_tdata[0]),
      .i_s0_axis_tuser (axis_tuser[0]),
      .i_s1_axis_tvalid(axis_tvalid[1]),
      .o_s1_axis_tready(axis_tready[1]),
      .i_s1_axis_tdata (axis_tdata[1]),
      .i_s1_axis_tuser (axis_tuser[1]),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .i_apb_pprot     (pprot),
      .o_apb_prdata    (prdata),
      .o_apb_pready    (pready),
      .o_apb_pslverr   (pslverr),
      .o_axi_awvalid   (axi.awvalid),
      .i_axi_awready   (axi.awready),
      .o_axi_awid      (axi.awid),
      .o_axi_awaddr    (axi.awaddr),
      .o_axi_awlen     (axi.awlen),
      .o_axi_awsize    (axi.awsize),
      .o_axi_awburst   (axi.awburst),
      .o_axi_awcache   (axi.awcache),
      .o_axi_awprot    (axi.awprot),
      .o_axi_wvalid    (axi.wvalid),
      .i_axi_wready    (axi.wready),
      .o_axi_wdata     (axi.wdata),
      .o_axi_wstrb     (axi.wstrb),
      .o_axi_wlast     (axi.wlast),
      .i_axi_bvalid    (axi.bvalid),
      .o_axi_bready    (axi.bready),
      .i_axi_bid       (axi.bid),
      .i_axi_bresp     (axi.bresp),
      .o_axi_arvalid   (axi.arvalid),
      .i_axi_arready   (axi.arready),
      .o_axi_arid      (axi.arid),
      .o_axi_araddr    (axi.araddr),
      .o_axi_arlen     (axi.arlen),
      .o_axi_arsize    (axi.arsize),
      .o_axi_arburst   (axi.arburst),
      .o_axi_arcache   (axi.arcache),
      .o_axi_arprot    (axi.arprot),
      .i_axi_rvalid    (axi.rvalid),
      .o_axi_rready    (axi.rready),
      .i_axi_rid       (axi.rid),
      .i_axi_rdata     (axi.rdata),
      .i_axi_rresp     (axi.rresp),
      .i_axi_rlast     (axi.rlast),
      .o_irq_done      (irq_done),
      .o_irq_overflow  (irq_overflow),
      .o_irq_error     (irq_error)
  );

  for (genvar p = 0; p < NPORT; p++) begin : g_source
    kr_axis_src #(
        .DATA_W(AXIS_DATA_W),
        .USER_W(AXIS_USER_W)
    ) u_source (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_tvalid(axis_tvalid[p]),
        .i_tready(axis_tready[p]),
        .o_tdata (axis_tdata[p]),
        .o_tuser (axis_tuser[p])
    );
  end

  kr_apb_bfm u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // The memory keeps running through a block reset, as an interconnect would
  kr_axi_mem u_mem (
      .i_clk      (clk),
      .i_rst_n    (mem_rst_n),
      .i_mgr_rst_n(rst_n),
      .axi        (axi)
  );

  // ==========================================================================
  // Port checks in and after reset
  // ==========================================================================

  int   port_errors = 0;
  logic rst_n_q = 1'b1;

  // The reset is synchronous, so outputs are checked from the second edge
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q) begin
      if (axis_tready != '0 || axi.awvalid || axi.wvalid || axi.arvalid || pready) begin
        $error("a port accepts or offers a transfer while reset is asserted");
        port_errors++;
      end
    end
  end

  // ==========================================================================
  // Command interpreter
  // ==========================================================================

  int            errors = 0;
  longint        watchdog = 2_000_000;
  string         dir;
  logic   [39:0] watched              [$];

  // ==========================================================================
  // Event log
  // ==========================================================================

  longint        last_beat_cycle = 0;
  logic          irq_done_q = 1'b0;

  bit            trace = 1'b0;

  // Bus trace with +TRACE
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (axi.arvalid && axi.arready)
        $display("TRACE %0d AR id %0d addr %h len %0d", cycle, axi.arid, axi.araddr, axi.arlen);
      if (axi.rvalid && axi.rready)
        $display("TRACE %0d R id %0d resp %0d last %b", cycle, axi.rid, axi.rresp, axi.rlast);
      if (axi.awvalid && axi.awready)
        $display("TRACE %0d AW addr %h len %0d", cycle, axi.awaddr, axi.awlen);
      if (axi.wvalid && axi.wready)
        $display("TRACE %0d W last %b strb %h", cycle, axi.wlast, axi.wstrb);
      if (axi.bvalid && axi.bready) $display("TRACE %0d B resp %0d", cycle, axi.bresp);
    end
  end

  always @(posedge clk) begin
    irq_done_q <= irq_done;
    if (rst_n && irq_done && !irq_done_q) $display("EVENT irq_done %0d", cycle);
    if (axis_tvalid[0] && axis_tready[0]) last_beat_cycle <= cycle;
    if (axi.awvalid && axi.awready) begin
      foreach (watched[k]) begin
        if (watched[k] == axi.awaddr) $display("EVENT write %h %0d", axi.awaddr, cycle);
      end
    end
  end

  // ==========================================================================
  // Interrupt and write-response timing
  // ==========================================================================

  // The set edge of an interrupt bit is the edge before its output is first
  // seen high. Its latency is taken from the last watched write response and
  // from the last MARK command, for the timed writes WB and WM.
  logic   [ 2:0] irq_now;
  logic   [ 2:0] irq_q = '0;
  logic   [39:0] aw_order            [$];
  logic   [39:0] responded;
  longint        watched_b_edge = -1;
  longint        mark_edge = -1;
  logic   [ 2:0] b_armed = '0;
  logic   [ 2:0] mark_armed = '0;
  longint        b_latency           [3] = '{-1, -1, -1};
  longint        mark_latency        [3] = '{-1, -1, -1};

  assign irq_now = {irq_error, irq_overflow, irq_done};

  always @(posedge clk) begin
    irq_q <= irq_now;
    if (!rst_n) begin
      aw_order.delete();
    end else begin
      if (axi.bvalid && axi.bready && aw_order.size() != 0) begin
        responded = aw_order.pop_front();
        foreach (watched[k]) begin
          if (watched[k] == responded) begin
            watched_b_edge = cycle;
            b_armed = '1;
            $display("EVENT bresp %h %0d", responded, cycle);
          end
        end
      end
      if (axi.awvalid && axi.awready) aw_order.push_back(axi.awaddr);
      for (int b = 0; b < 3; b++) begin
        if (irq_now[b] && !irq_q[b]) begin
          $display("EVENT irq_set %0d %0d", b, cycle - 1);
          if (b_armed[b]) begin
            b_latency[b] = cycle - 1 - watched_b_edge;
            b_armed[b]   = 1'b0;
          end
          if (mark_armed[b]) begin
            mark_latency[b] = cycle - 1 - mark_edge;
            mark_armed[b]   = 1'b0;
          end
        end
        if (!irq_now[b] && irq_q[b]) begin
          $display("EVENT irq_clear %0d %0d", b, cycle - 1);
        end
      end
    end
  end

  // APB write whose access phase ends at edge `target`, answered with PSLVERR
  // exactly when `refuse` is set
  task automatic write_at(input logic [15:0] addr, input logic [31:0] data, input longint target,
                          input bit refuse);
    logic slverr;
    if (target - cycle < 3) begin
      $error("timed write of %h: edge %0d is too close at edge %0d", addr, target, cycle);
      errors++;
      return;
    end
    while (cycle < target - 3) @(posedge clk);
    u_apb.write(addr, data, slverr);
    $display("EVENT timed_write %h %0d %0d", addr, target, cycle);
    if (slverr != refuse) begin
      $error("timed write %h = %h: PSLVERR %b, expected %b", addr, data, slverr, refuse);
      errors++;
    end
  endtask

  // Reset edges are driven with nonblocking assignments to avoid a race
  // with the design's flops on the same clock edge
  task automatic do_reset(input int cycles, input bit with_memory);
    @(posedge clk);
    rst_n <= 1'b0;
    if (with_memory) mem_rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n     <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  // Reset released in the same edge as the setup phase of an APB read, and
  // TREADY checked in the first cycle after it
  task automatic reset_then_read(input int cycles, input bit with_memory, input logic [15:0] addr,
                                 input logic [31:0] expect_word, input logic [31:0] mask);
    logic [31:0] seen;
    logic        slverr;
    @(posedge clk);
    rst_n <= 1'b0;
    if (with_memory) mem_rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    fork
      begin
        @(posedge clk);
        rst_n     <= 1'b1;
        mem_rst_n <= 1'b1;
        @(negedge clk);
        if (axis_tready !== '1) begin
          $error("TREADY %b in the first cycle after reset", axis_tready);
          errors++;
        end
      end
      u_apb.read(addr, seen, slverr);
    join
    if (slverr || (seen & mask) !== (expect_word & mask)) begin
      $error("APB read %h in the first cycle after reset: expected %h seen %h slverr %b", addr,
             expect_word, seen, slverr);
      errors++;
    end
  endtask

  task automatic poll(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask,
                      input longint limit);
    logic   [31:0] seen;
    longint        start = cycle;
    do begin
      u_apb.read_ok(addr, seen);
    end while ((seen & mask) !== (value & mask) && cycle - start < limit);
    if ((seen & mask) !== (value & mask)) begin
      $error("watchdog: APB %h reads %h, not %h under mask %h, after %0d cycles", addr, seen,
             value, mask, cycle - start);
      errors++;
    end else begin
      $display("POLL %h done after %0d cycles", addr, cycle - start);
    end
  endtask

  task automatic dump_file(input string path, input logic [39:0] addr, input int words);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      $error("cannot write %s", path);
      errors++;
      return;
    end
    for (int k = 0; k < words; k++) begin
      $fwrite(file, "%h %h\n", addr + 40'(4 * k), u_mem.peek32(addr + 40'(4 * k)));
    end
    $fclose(file);
  endtask

  task automatic wait_frames(input int frames, input longint limit);
    logic   [31:0] count;
    longint        start = cycle;
    do begin
      repeat (64) @(posedge clk);
      u_apb.read_ok(16'h098, count);
    end while (int'(count) < frames && cycle - start < limit);
    if (int'(count) < frames) begin
      $error("watchdog: %0d of %0d frames retired after %0d cycles", count, frames, cycle - start);
      errors++;
    end
  endtask

  task automatic compare_file(input string path);
    int          file;
    logic [39:0] addr;
    logic [31:0] expect_word;
    logic [31:0] mask;
    int          mismatches = 0;
    int          words = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    while ($fscanf(
        file, "%h %h %h\n", addr, expect_word, mask
    ) == 3) begin
      logic [31:0] seen = u_mem.peek32(addr);
      words++;
      if ((seen & mask) !== (expect_word & mask)) begin
        if (mismatches < 20) begin
          $display("MISMATCH %s addr %h expected %h seen %h mask %h", path, addr, expect_word,
                   seen, mask);
        end
        mismatches++;
      end
    end
    $fclose(file);
    $display("compare %s: %0d words, %0d mismatches", path, words, mismatches);
    if (mismatches != 0 || words == 0) errors++;
  endtask

  task automatic load_file(input string path);
    int          file;
    logic [39:0] addr;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    while ($fscanf(file, "%h %h\n", addr, word) == 2) u_mem.poke32(addr, word);
    $fclose(file);
  endtask

  // Write timed against the response of the burst at `burst`: it ends in the
  // edge at which interrupt bit `bit_index` was set after the last watched
  // response, plus `offset`
  task automatic timed_b(input logic [15:0] addr, input logic [31:0] data, input logic [39:0] burst,
                         input int bit_index, input longint offset, input bit refuse);
    longint due = -1;
    longint waited = 0;
    longint handshake;
    if (b_latency[bit_index] < 0) begin
      $error("WB: no latency of interrupt bit %0d after a watched response", bit_index);
      errors++;
      return;
    end
    while (due < 0 && waited < watchdog) begin
      @(posedge clk);
      due = u_mem.due_of(burst);
      waited++;
    end
    if (due < 0) begin
      $error("WB: no response of the burst at %h is due", burst);
      errors++;
      return;
    end
    handshake = due + 1 + (cycle - u_mem.cycle);
    $display("EVENT bresp_due %h %0d", burst, handshake);
    write_at(addr, data, handshake + b_latency[bit_index] + longint'(offset), refuse);
  endtask

  task automatic run_commands(input string path);
    int           file;
    string        op;
    logic  [39:0] a;
    logic  [39:0] b;
    logic  [39:0] write_low;
    logic  [39:0] write_high;
    logic  [31:0] d;
    logic  [31:0] m;
    int           n;
    int           k;
    string        name;
    logic  [31:0] seen;
    logic         slverr;
    int           skip;
    int           by_beat;

    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    while ($fscanf(
        file, "%s", op
    ) == 1) begin
      case (op)
        "W": begin
          void'($fscanf(file, "%h %h", a, d));
          u_apb.write_ok(a[15:0], d);
        end
        "X": begin
          void'($fscanf(file, "%h %h", a, d));
          u_apb.write(a[15:0], d, slverr);
          if (!slverr) begin
            $error("APB write %h = %h expected PSLVERR", a, d);
            errors++;
          end
        end
        // Write whose response is left to the test
        "WA": begin
          longint issued = cycle;
          void'($fscanf(file, "%h %h", a, d));
          u_apb.write(a[15:0], d, slverr);
          $display("EVENT write_result %h %0d %0d %0d", a[15:0], slverr, issued, cycle);
        end
        "R": begin
          void'($fscanf(file, "%h %h %h", a, d, m));
          u_apb.read_ok(a[15:0], seen);
          if ((seen & m) !== (d & m)) begin
            $error("APB read %h expected %h seen %h mask %h", a, d, seen, m);
            errors++;
          end
        end
        // Wait for an address handshake at a, so that a command can land
        // while that burst is outstanding
        "AWAIT": begin
          void'($fscanf(file, "%d %h %d", k, a, n));
          m = 0;
          while (m < n && !(k != 0 ? (axi.arvalid && axi.arready && axi.araddr == a) :
                                     (axi.awvalid && axi.awready && axi.awaddr == a))) begin
            @(posedge clk);
            m++;
          end
          if (m >= n) begin
            $error("watchdog: no %s address %h after %0d cycles", k != 0 ? "read" : "write", a, n);
            errors++;
          end
          $display("EVENT address_seen %h %0d", a, cycle);
        end
        "SHOW": begin
          void'($fscanf(file, "%h", a));
          u_apb.read(a[15:0], seen, slverr);
          $display("EVENT register %h %h %0d %0d", a[15:0], seen, slverr, cycle);
        end
        "RX": begin
          void'($fscanf(file, "%h %h %h", a, d, m));
          u_apb.read(a[15:0], seen, slverr);
          if (!slverr || (seen & m) !== (d & m)) begin
            $error("APB read %h expected PSLVERR and %h, seen %h slverr %b mask %h", a, d, seen,
                   slverr, m);
            errors++;
          end
        end
        "XS": begin
          void'($fscanf(file, "%h %h %h", a, d, m));
          u_apb.transfer(1'b1, a[15:0], d, m[3:0], seen, slverr);
          if (!slverr) begin
            $error("APB write %h = %h with PSTRB %h expected PSLVERR", a, d, m[3:0]);
            errors++;
          end
        end
        "WB", "XB": begin
          void'($fscanf(file, "%h %h %h %d %d", a, d, b, n, k));
          timed_b(a[15:0], d, b, n, longint'(k), op == "XB");
        end
        // A write right after MARK ends three edges after it, so WBM moves the
        // write back by the latency from that end to the set of the bit
        "WBM": begin
          void'($fscanf(file, "%h %h %h %d %d", a, d, b, n, k));
          if (mark_latency[n] < 3) begin
            $error("WBM: no latency of interrupt bit %0d after a MARK", n);
            errors++;
          end else begin
            timed_b(a[15:0], d, b, n, longint'(k) - (mark_latency[n] - 3), 1'b0);
          end
        end
        "MARK": begin
          mark_edge  = cycle;
          mark_armed = '1;
          $display("EVENT mark %0d", cycle);
        end
        "WM": begin
          void'($fscanf(file, "%h %h %d %d", a, d, n, k));
          if (mark_latency[n] < 0) begin
            $error("WM: no latency of interrupt bit %0d after a MARK", n);
            errors++;
          end else begin
            write_at(a[15:0], d, mark_edge + mark_latency[n] + longint'(k), 1'b0);
          end
        end
        "M": begin
          void'($fscanf(file, "%h %h", a, d));
          u_mem.poke32(a, d);
        end
        "LOAD": begin
          void'($fscanf(file, "%s", name));
          load_file({dir, "/", name});
        end
        "STREAM": begin
          void'($fscanf(file, "%d %s", k, name));
          if (k == 0) n = g_source[0].u_source.load({dir, "/", name});
          else n = g_source[1].u_source.load({dir, "/", name});
          if (n <= 0) errors++;
        end
        "LATENCY": begin
          void'($fscanf(file, "%d %d", n, k));
          u_mem.read_latency  = n;
          u_mem.write_latency = k;
        end
        "STALL": begin
          void'($fscanf(file, "%d", n));
          u_mem.stall_percent = n;
        end
        "INORDER": u_mem.out_of_order = 1'b0;
        "WSTALL": begin
          void'($fscanf(file, "%d", n));
          u_mem.write_stall_until = u_mem.cycle + n;
        end
        "ERROR": begin
          void'($fscanf(file, "%h %h %d %d %d %d", a, b, n, k, d, m));
          u_mem.add_error(a, b, 2'(n), k != 0, d != 0, int'(m));
        end
        "ERRORX": begin
          void'($fscanf(file, "%h %h %d %d %d %d %d %d", a, b, n, k, d, m, skip, by_beat));
          u_mem.add_error_after(a, b, 2'(n), k != 0, d != 0, int'(m), skip, by_beat != 0);
        end
        "ERRORPAIR": begin
          void'($fscanf(file, "%h %h %h %h %d %d %d", a, b, write_low, write_high, n, skip, k));
          u_mem.add_error_pair(a, b, write_low, write_high, 2'(n), skip, k);
        end
        "WAIT": begin
          void'($fscanf(file, "%d", n));
          repeat (n) @(posedge clk);
        end
        "FRAMES": begin
          void'($fscanf(file, "%d %d", n, k));
          wait_frames(n, longint'(k));
        end
        "DRAIN": begin
          void'($fscanf(file, "%d", n));
          k = 0;
          while (!(g_source[0].u_source.idle() && g_source[1].u_source.idle()) && k < n) begin
            @(posedge clk);
            k++;
          end
          if (k >= n) begin
            $error("watchdog: sources not drained after %0d cycles", n);
            errors++;
          end
        end
        "RESET": begin
          void'($fscanf(file, "%d", n));
          do_reset(n, 1'b0);
        end
        "MEMRESET": begin
          void'($fscanf(file, "%d", n));
          do_reset(n, 1'b1);
        end
        "RESETAPB": begin
          void'($fscanf(file, "%d %d %h %h %h", n, k, a, d, m));
          reset_then_read(n, k != 0, a[15:0], d, m);
        end
        "POLL": begin
          void'($fscanf(file, "%h %h %h %d", a, d, m, n));
          poll(a[15:0], d, m, longint'(n));
        end
        "TREADY": begin
          void'($fscanf(file, "%h", d));
          @(negedge clk);
          if (axis_tready !== d[NPORT-1:0]) begin
            $error("TREADY %b expected %b", axis_tready, d[NPORT-1:0]);
            errors++;
          end
        end
        "FLUSH": begin
          g_source[0].u_source.beats.delete();
          g_source[1].u_source.beats.delete();
          g_source[0].u_source.loaded = 1'b0;
          g_source[1].u_source.loaded = 1'b0;
        end
        "WATCH": begin
          void'($fscanf(file, "%h", a));
          watched.push_back(a);
        end
        "DUMP": begin
          void'($fscanf(file, "%h %d %s", a, n, name));
          dump_file({dir, "/", name}, a, n);
        end
        "CYCLE": begin
          void'($fscanf(file, "%s", name));
          $display("CYCLE %s %0d", name, cycle);
        end
        "SENT": begin
          void'($fscanf(file, "%d %d", n, k));
          m = 0;
          while ((g_source[0].u_source.sent < longint'(n) ||
                  g_source[1].u_source.sent < longint'(n)) && m < k) begin
            @(posedge clk);
            m++;
          end
          if (m >= k) begin
            $error("%0d beats not sent after %0d cycles", n, k);
            errors++;
          end
          $display("CYCLE sent_%0d %0d", n, cycle);
        end
        "STALLCLEAR": begin
          g_source[0].u_source.stall_cycles = 0;
          g_source[1].u_source.stall_cycles = 0;
        end
        "NOSTALL": begin
          if (g_source[0].u_source.stall_cycles != 0 || g_source[1].u_source.stall_cycles != 0)
          begin
            $error("TREADY fell: %0d and %0d stalled cycles", g_source[0].u_source.stall_cycles,
                   g_source[1].u_source.stall_cycles);
            errors++;
          end
        end
        "IRQ": begin
          void'($fscanf(file, "%h", d));
          if ({irq_error, irq_overflow, irq_done} !== d[2:0]) begin
            $error("interrupts %b expected %b", {irq_error, irq_overflow, irq_done}, d[2:0]);
            errors++;
          end
        end
        "IRQMASK": begin
          void'($fscanf(file, "%h %h", d, m));
          if (({irq_error, irq_overflow, irq_done} & m[2:0]) !== (d[2:0] & m[2:0])) begin
            $error("interrupts %b expected %b under mask %b", {irq_error, irq_overflow, irq_done},
                   d[2:0], m[2:0]);
            errors++;
          end
        end
        "COMPARE": begin
          void'($fscanf(file, "%s", name));
          compare_file({dir, "/", name});
        end
        "END": break;
        default: begin
          $error("unknown command %s", op);
          errors++;
          break;
        end
      endcase
    end
    $fclose(file);
  endtask

  // Progress line every +PROGRESS cycles, flushed so that a long run shows how far it got
  longint progress = 0;
  always @(posedge clk) begin
    if (progress != 0 && cycle % progress == 0 && cycle != 0) begin
      $display("PROGRESS %0d", cycle);
      $fflush;
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("DIR=%s", dir)) dir = ".";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("PROGRESS=%d", progress));
    trace = $test$plusargs("TRACE");
    repeat (8) @(posedge clk);
    mem_rst_n <= 1'b1;
    rst_n     <= 1'b1;
    run_commands({dir, "/commands.txt"});
    $display("EVENT last_beat %0d", last_beat_cycle);
    errors += port_errors + u_apb.errors + u_mem.protocol_errors + u_mem.stimulus_errors;
    if (errors == 0) $display("PASS tb_kr_rsp %s", dir);
    else $display("FAIL tb_kr_rsp %s: %0d errors", dir, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    wait (cycle > watchdog);
    $display("FAIL tb_kr_rsp watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
