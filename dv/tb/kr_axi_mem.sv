// ============================================================================
// kr_axi_mem.sv : AXI4 subordinate memory model for testbenches
// ============================================================================

module kr_axi_mem
  import kr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Manager-side reset, for the checks on the manager only
    input logic i_mgr_rst_n,
    kr_tb_axi_if.mem axi
);

  localparam int ID_W = AXI_ID_W;
  localparam int ADDR_W = AXI_ADDR_W;
  localparam int DATA_W = AXI_DATA_W;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  // ==========================================================================
  // Settings, changed by the testbench between or during tests
  // ==========================================================================

  int unsigned read_latency = 64;
  int unsigned write_latency = 32;
  int unsigned stall_percent = 0;
  bit          out_of_order = 1'b1;
  longint      write_stall_until = 0;
  int unsigned seed = 1;

  typedef struct {
    logic [ADDR_W-1:0] low;
    logic [ADDR_W-1:0] high;
    logic [1:0]        resp;
    bit                on_read;
    bit                on_write;
    int                count;
    int                skip;
    bit                by_beat;
  } error_window_t;

  error_window_t error_windows[$];

  // Error pair: one read beat and one write response answered with the same
  // error, the read `offset` edges after the write (0 puts both in one edge)
  typedef struct {
    bit                armed;
    logic [ADDR_W-1:0] read_low;
    logic [ADDR_W-1:0] read_high;
    logic [ADDR_W-1:0] write_low;
    logic [ADDR_W-1:0] write_high;
    logic [1:0]        resp;
    int                skip;
    int                offset;
  } error_pair_t;

  localparam int PAIR_WAIT = 100_000;

  error_pair_t              pair;

  // ==========================================================================
  // Storage and statistics
  // ==========================================================================

  logic        [DATA_W-1:0] mem             [longint unsigned];
  longint                   cycle;
  longint                   read_beats;
  longint                   write_beats;
  longint                   reads_open_max;
  longint                   writes_open_max;
  int                       protocol_errors;
  int                       stimulus_errors;

  function automatic logic [DATA_W-1:0] peek(input logic [ADDR_W-1:0] addr);
    longint unsigned index = longint'(addr >> BEAT_SHIFT);
    return mem.exists(index) ? mem[index] : '0;
  endfunction

  function automatic void poke(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    mem[longint'(addr>>BEAT_SHIFT)] = data;
  endfunction

  function automatic logic [31:0] peek32(input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] beat = peek(addr);
    return beat[addr[BEAT_SHIFT-1:2]*32+:32];
  endfunction

  function automatic void poke32(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [DATA_W-1:0] beat = peek(addr);
    beat[addr[BEAT_SHIFT-1:2]*32+:32] = data;
    poke(addr, beat);
  endfunction

  function automatic void clear();
    mem.delete();
  endfunction

  function automatic void add_error(input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high,
                                    input logic [1:0] resp, input bit on_read, input bit on_write,
                                    input int count);
    error_window_t window;
    window.low      = low;
    window.high     = high;
    window.resp     = resp;
    window.on_read  = on_read;
    window.on_write = on_write;
    window.count    = count;
    window.skip     = 0;
    window.by_beat  = 1'b0;
    error_windows.push_back(window);
  endfunction

  // Window that lets `skip` matching bursts pass first. With `by_beat`, only
  // the read beats inside the window answer with the error, so a burst can
  // fail on one middle or last beat alone.
  function automatic void add_error_after(
      input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high, input logic [1:0] resp,
      input bit on_read, input bit on_write, input int count, input int skip, input bit by_beat);
    add_error(low, high, resp, on_read, on_write, count);
    error_windows[error_windows.size()-1].skip    = skip;
    error_windows[error_windows.size()-1].by_beat = by_beat;
  endfunction

  // The write is the first burst in its window after `skip` matching bursts
  // have passed. The read is the first burst in its window whose address
  // handshake comes after that write's, answered on its first beat. Each
  // side holds its candidate until both are due, and every later response
  // is OKAY.
  function automatic void add_error_pair(
      input logic [ADDR_W-1:0] read_low, input logic [ADDR_W-1:0] read_high,
      input logic [ADDR_W-1:0] write_low, input logic [ADDR_W-1:0] write_high,
      input logic [1:0] resp, input int skip, input int offset);
    pair.armed        = 1'b1;
    pair.read_low     = read_low;
    pair.read_high    = read_high;
    pair.write_low    = write_low;
    pair.write_high   = write_high;
    pair.resp         = resp;
    pair.skip         = skip;
    pair.offset       = offset;
    pair_write_marked = 1'b0;
    pair_write_fired  = 1'b0;
    pair_read_fired   = 1'b0;
    pair_abandoned    = 1'b0;
    pair_write_at     = -1;
    pair_read_at      = -1;
  endfunction

  function automatic bit in_range(input logic [ADDR_W-1:0] addr, input int len,
                                  input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high);
    logic [ADDR_W-1:0] last = addr + ADDR_W'((len + 1) * BEAT_BYTES - 1);
    return last >= low && addr <= high;
  endfunction

  // First matching window answers; a count of zero means every access. A
  // window still skipping lets the burst pass on to the windows after it.
  function automatic logic [1:0] error_for(input logic [ADDR_W-1:0] addr, input int len,
                                           input bit is_read);
    logic [1:0] resp;
    logic [ADDR_W-1:0] low;
    logic [ADDR_W-1:0] high;
    bit by_beat;
    match_window(addr, len, is_read, resp, low, high, by_beat);
    return by_beat ? 2'b00 : resp;
  endfunction

  function automatic void match_window(
      input logic [ADDR_W-1:0] addr, input int len, input bit is_read, output logic [1:0] resp,
      output logic [ADDR_W-1:0] low, output logic [ADDR_W-1:0] high, output bit by_beat);
    logic [ADDR_W-1:0] last = addr + ADDR_W'((len + 1) * BEAT_BYTES - 1);
    resp    = 2'b00;
    low     = '0;
    high    = '0;
    by_beat = 1'b0;
    foreach (error_windows[k]) begin
      if (((is_read && error_windows[k].on_read) || (!is_read && error_windows[k].on_write)) &&
          last >= error_windows[k].low && addr <= error_windows[k].high) begin
        if (error_windows[k].skip > 0) begin
          error_windows[k].skip--;
          continue;
        end
        resp    = error_windows[k].resp;
        low     = error_windows[k].low;
        high    = error_windows[k].high;
        by_beat = is_read && error_windows[k].by_beat;
        if (error_windows[k].count > 0) begin
          error_windows[k].count--;
          if (error_windows[k].count == 0) error_windows.delete(k);
        end
        return;
      end
    end
  endfunction

  function automatic bit stall_now();
    return stall_percent != 0 && ($urandom_range(99) < stall_percent);
  endfunction

  // ==========================================================================
  // Request checks
  // ==========================================================================

  function automatic void check_request(input string kind, input logic [ADDR_W-1:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    logic [ADDR_W-1:0] last = addr + ADDR_W'((int'(len) + 1) * BEAT_BYTES - 1);
    if (burst != 2'b01 || size != 3'(BEAT_SHIFT) || len > 8'd15 ||
        addr[BEAT_SHIFT-1:0] != '0 || last[ADDR_W-1:12] != addr[ADDR_W-1:12]) begin
      $error("%s burst out of rules: addr %h len %0d size %0d burst %0d", kind, addr, len, size,
             burst);
      protocol_errors++;
    end
  endfunction

  // ==========================================================================
  // Error pair state
  // ==========================================================================

  // Each path writes only its own variables. The flops carry what one path
  // tells the other, so both see the same values in an edge whatever the
  // order in which the two paths run.
  bit     pair_write_marked;
  bit     pair_write_fired;
  bit     pair_read_fired;
  bit     pair_abandoned;
  longint pair_write_at;
  longint pair_read_at;
  longint pair_marked_cycle;
  bit     pair_beat_out;
  logic   pair_live;
  logic   pair_give_up;
  logic   pair_write_ready;
  logic   pair_read_ready;

  // Edge at which both candidates were first seen held, or -1
  function automatic longint pair_go(input longint at, input int delay);
    if (at < 0 && pair_write_ready && pair_read_ready) return cycle + longint'(delay);
    return at;
  endfunction

  // ==========================================================================
  // Write path
  // ==========================================================================

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                len;
    int                beat;
    logic [1:0]        resp;
    bit                paired;
  } write_burst_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [1:0]        resp;
    longint            due;
    logic [ADDR_W-1:0] addr;
    bit                paired;
  } write_resp_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } write_beat_t;

  write_burst_t write_bursts    [$];
  write_beat_t  write_data      [$];
  write_resp_t  write_resps     [$];
  bit           write_gap_armed;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_bursts.delete();
      write_data.delete();
      write_resps.delete();
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      write_gap_armed = 1'b0;
      pair_live        <= 1'b0;
      pair_give_up     <= 1'b0;
      pair_write_ready <= 1'b0;
    end else begin
      // Address
      if (axi.awvalid && axi.awready) begin
        write_burst_t burst;
        check_request("write", axi.awaddr, axi.awlen, axi.awsize, axi.awburst);
        burst.id     = axi.awid;
        burst.addr   = axi.awaddr;
        burst.len    = int'(axi.awlen);
        burst.beat   = 0;
        burst.resp   = error_for(axi.awaddr, int'(axi.awlen), 1'b0);
        burst.paired = 1'b0;
        if (pair.armed && !pair_write_marked && in_range(
                axi.awaddr, int'(axi.awlen), pair.write_low, pair.write_high
            )) begin
          if (pair.skip > 0) begin
            pair.skip--;
          end else begin
            burst.paired      = 1'b1;
            pair_write_marked = 1'b1;
            pair_marked_cycle = cycle;
          end
        end
        write_bursts.push_back(burst);
      end

      // Data, held until its address has arrived
      if (axi.wvalid && axi.wready) begin
        write_beat_t early;
        early.data = axi.wdata;
        early.strb = axi.wstrb;
        early.last = axi.wlast;
        write_data.push_back(early);
        if (!axi.wlast) write_gap_armed = 1'b1;
        else write_gap_armed = 1'b0;
      end else if (write_gap_armed && axi.wready && !axi.wvalid) begin
        $error("WVALID gap inside a write burst");
        protocol_errors++;
        write_gap_armed = 1'b0;
      end

      // Data matched to addresses in order
      while (write_bursts.size() != 0 && write_data.size() != 0) begin
        // Block variables of an always procedure are static, so they are
        // assigned here and not initialised in their declarations
        write_burst_t burst;
        write_beat_t data;
        logic [ADDR_W-1:0] addr;
        logic [DATA_W-1:0] beat;
        burst = write_bursts[0];
        data  = write_data.pop_front();
        addr  = burst.addr + ADDR_W'(burst.beat * BEAT_BYTES);
        beat  = peek(addr);
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (data.strb[b]) beat[b*8+:8] = data.data[b*8+:8];
        end
        if (burst.resp == 2'b00) poke(addr, beat);
        write_beats++;
        if (data.last != (burst.beat == burst.len)) begin
          $error("WLAST on beat %0d of a %0d-beat burst", burst.beat, burst.len + 1);
          protocol_errors++;
        end
        if (burst.beat == burst.len) begin
          write_resp_t resp;
          resp.id     = burst.id;
          resp.resp   = burst.resp;
          resp.due    = cycle + longint'(write_latency);
          resp.addr   = burst.addr;
          resp.paired = burst.paired;
          write_resps.push_back(resp);
          void'(write_bursts.pop_front());
        end else begin
          write_bursts[0].beat++;
        end
      end

      // Data may lead its address by one burst at most
      if (write_bursts.size() == 0) begin
        int whole;
        whole = 0;
        foreach (write_data[k]) if (write_data[k].last) whole++;
        if (whole > 1 || (whole == 1 && !write_data[write_data.size()-1].last)) begin
          $error("write data leads its address by more than one burst");
          protocol_errors++;
          write_data.delete();
        end
      end

      // Response
      if (axi.bvalid && axi.bready) begin
        if (write_resps[0].resp != 2'b00)
          $display("EVENT error_write %h %0d %0d", write_resps[0].addr, write_resps[0].resp, cycle);
        if (write_resps[0].paired)
          $display("EVENT pair_write %h %0d %0d", write_resps[0].addr, write_resps[0].resp, cycle);
        void'(write_resps.pop_front());
      end

      // A paired response waits for its read unless the pair was given up
      if (pair_write_marked && !pair_write_fired && !pair_abandoned &&
          cycle - pair_marked_cycle > PAIR_WAIT) begin
        $error("error pair: no read in %h to %h came due with the write within %0d cycles",
               pair.read_low, pair.read_high, PAIR_WAIT);
        stimulus_errors++;
        pair_abandoned = 1'b1;
      end
      pair_write_at = pair_go(pair_write_at, pair.offset < 0 ? -pair.offset : 0);
      if (!axi.bvalid || axi.bready) begin
        if (write_resps.size() != 0 && write_resps[0].due <= cycle && write_resps[0].paired &&
            !pair_abandoned && !(pair_write_at >= 0 && cycle >= pair_write_at)) begin
          axi.bvalid <= 1'b0;
        end else if (write_resps.size() != 0 && write_resps[0].due <= cycle) begin
          if (write_resps[0].paired && !pair_abandoned) begin
            write_resps[0].resp = pair.resp;
            pair_write_fired    = 1'b1;
          end
          axi.bvalid <= 1'b1;
          axi.bid    <= write_resps[0].id;
          axi.bresp  <= write_resps[0].resp;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end
      pair_live <= pair_write_marked;
      pair_give_up <= pair_abandoned;
      pair_write_ready <= write_resps.size() != 0 && write_resps[0].paired &&
          write_resps[0].due <= cycle && !pair_write_fired && !pair_abandoned;

      if (write_resps.size() + write_bursts.size() > writes_open_max)
        writes_open_max = write_resps.size() + write_bursts.size();

      axi.awready <= (cycle >= write_stall_until) && !stall_now() && write_bursts.size() < 64;
      axi.wready  <= (cycle >= write_stall_until) && !stall_now();
    end
  end

  // Due cycle of the queued response of the burst at addr, or -1
  function automatic longint due_of(input logic [ADDR_W-1:0] addr);
    foreach (write_resps[k]) if (write_resps[k].addr == addr) return write_resps[k].due;
    return -1;
  endfunction

  // ==========================================================================
  // Read path
  // ==========================================================================

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                len;
    logic [1:0]        resp;
    longint            due;
    bit                by_beat;
    logic [1:0]        beat_resp;
    logic [ADDR_W-1:0] beat_low;
    logic [ADDR_W-1:0] beat_high;
    bit                paired;
    logic [1:0]        first_resp;
  } read_burst_t;

  read_burst_t read_bursts  [      $];
  bit          read_active;
  read_burst_t read_current;
  int          read_beat;
  bit          read_id_open [2**ID_W];

  function automatic bit pair_candidate_due();
    foreach (read_bursts[k]) if (read_bursts[k].paired && read_bursts[k].due <= cycle) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_bursts.delete();
      read_active = 1'b0;
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      foreach (read_id_open[k]) read_id_open[k] = 1'b0;
      pair_read_ready <= 1'b0;
    end else begin
      if (axi.arvalid && axi.arready) begin
        read_burst_t burst;
        check_request("read", axi.araddr, axi.arlen, axi.arsize, axi.arburst);
        if (read_id_open[axi.arid]) begin
          $error("read ID %0d reused while outstanding", axi.arid);
          protocol_errors++;
        end
        read_id_open[axi.arid] = 1'b1;
        burst.id = axi.arid;
        burst.addr = axi.araddr;
        burst.len = int'(axi.arlen);
        match_window(axi.araddr, int'(axi.arlen), 1'b1, burst.beat_resp, burst.beat_low,
                     burst.beat_high, burst.by_beat);
        burst.resp = burst.by_beat ? 2'b00 : burst.beat_resp;
        burst.due = cycle + longint'(read_latency);
        burst.paired = pair_live && !pair_give_up && !pair_read_fired &&
            in_range(axi.araddr, int'(axi.arlen), pair.read_low, pair.read_high);
        burst.first_resp = 2'b00;
        read_bursts.push_back(burst);
        if (read_bursts.size() > reads_open_max) reads_open_max = read_bursts.size();
      end

      if (axi.rvalid && !axi.rready && i_mgr_rst_n) begin
        $error("RREADY low while read data is offered");
        protocol_errors++;
      end

      if (axi.rvalid && axi.rready && pair_beat_out) begin
        $display("EVENT pair_read %h %0d %0d", read_current.addr, axi.rresp, cycle);
        pair_beat_out = 1'b0;
      end

      // Whole bursts are returned one at a time, in any order across IDs.
      // Paired candidates wait for the pair's edge and are then taken oldest
      // first.
      pair_read_at = pair_go(pair_read_at, pair.offset > 0 ? pair.offset : 0);
      if (!axi.rvalid || axi.rready) begin
        if (axi.rvalid && axi.rlast) read_id_open[axi.rid] = 1'b0;
        if (!read_active && pair_read_at >= 0 && !pair_read_fired && !pair_give_up) begin
          if (cycle >= pair_read_at) begin
            int pick;
            pick = -1;
            foreach (read_bursts[k]) begin
              if (pick < 0 && read_bursts[k].paired && read_bursts[k].due <= cycle) pick = k;
            end
            if (pick < 0) begin
              $error("error pair: the held read is missing at its edge");
              stimulus_errors++;
            end else begin
              read_current = read_bursts[pick];
              read_current.first_resp = pair.resp;
              read_bursts.delete(pick);
              read_active   = 1'b1;
              read_beat     = 0;
              pair_beat_out = 1'b1;
            end
            pair_read_fired = 1'b1;
            foreach (read_bursts[k]) read_bursts[k].paired = 1'b0;
          end
        end else if (!read_active) begin
          int pick;
          int ready_count;
          pick = -1;
          ready_count = 0;
          foreach (read_bursts[k]) begin
            if (read_bursts[k].paired && !pair_read_fired && !pair_give_up) continue;
            if (read_bursts[k].due <= cycle) begin
              ready_count++;
              if (pick < 0 || (out_of_order && $urandom_range(ready_count - 1) == 0)) pick = k;
            end
            if (!out_of_order && pick >= 0) break;
          end
          if (pick >= 0) begin
            read_current = read_bursts[pick];
            read_bursts.delete(pick);
            read_active = 1'b1;
            read_beat   = 0;
          end
        end
        if (read_active && (pair_beat_out || !stall_now())) begin
          logic [ADDR_W-1:0] addr;
          logic [1:0] resp;
          addr = read_current.addr + ADDR_W'(read_beat * BEAT_BYTES);
          resp = read_current.resp;
          if (read_current.by_beat && addr >= read_current.beat_low &&
              addr <= read_current.beat_high)
            resp = read_current.beat_resp;
          if (read_beat == 0 && read_current.first_resp != 2'b00) resp = read_current.first_resp;
          axi.rvalid <= 1'b1;
          axi.rid    <= read_current.id;
          axi.rdata  <= (resp == 2'b00) ? peek(addr) : {(DATA_W / 32) {32'hDEADBEEF}};
          axi.rresp  <= resp;
          if (resp != 2'b00)
            $display("EVENT error_read %h %0d %0d %0d", addr, resp, read_beat, cycle);
          axi.rlast <= (read_beat == read_current.len);
          read_beats++;
          read_beat++;
          if (read_beat > read_current.len) read_active = 1'b0;
        end else begin
          axi.rvalid <= 1'b0;
        end
      end

      pair_read_ready <= pair_live && !read_active && pair_read_at < 0 && !pair_read_fired &&
          !pair_give_up && pair_candidate_due();

      axi.arready <= !stall_now();
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    read_beats        = 0;
    write_beats       = 0;
    reads_open_max    = 0;
    writes_open_max   = 0;
    protocol_errors   = 0;
    stimulus_errors   = 0;
    pair.armed        = 1'b0;
    pair_write_marked = 1'b0;
    pair_write_fired  = 1'b0;
    pair_read_fired   = 1'b0;
    pair_abandoned    = 1'b0;
    pair_write_at     = -1;
    pair_read_at      = -1;
    pair_beat_out     = 1'b0;
  end

  // ==========================================================================
  // Handshake assertions on the manager's side
  // ==========================================================================

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_mgr_rst_n)
                   axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      axi.awaddr
  ) && $stable(
      axi.awlen
  ));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_mgr_rst_n)
                   axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
      axi.araddr
  ) && $stable(
      axi.arid
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_mgr_rst_n)
                   axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      axi.wdata
  ) && $stable(
      axi.wlast
  ));
  a_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_mgr_rst_n) axi.rready);
  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_mgr_rst_n) axi.bready);

endmodule
