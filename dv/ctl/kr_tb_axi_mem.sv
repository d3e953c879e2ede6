// ============================================================================
// kr_tb_axi_mem.sv : AXI4 memory model for the control unit testbenches
// ============================================================================

module kr_tb_axi_mem
  import kr_pkg::*;
#(
    parameter int READ_LATENCY  = 533,
    parameter int WRITE_LATENCY = 100
) (
    input logic            i_clk,
    input logic            i_rst_n,
          kr_tb_axi_if.mem axi
);

  // ==========================================================================
  // Settings, changed by the testbench
  // ==========================================================================

  int unsigned                      read_latency = READ_LATENCY;
  int unsigned                      write_latency = WRITE_LATENCY;
  int unsigned                      jitter = 0;
  bit                               interleave = 0;
  int unsigned                      stall_pct = 0;
  int unsigned                      errors = 0;
  int unsigned                      max_reads = 0;
  int unsigned                      max_writes = 0;
  longint unsigned                  read_beats = 0;

  // Meeting of a read beat and a write response. While meet_armed is set,
  // read bursts and write responses that start inside the meet windows
  // [lo, hi] are held until both have one due. Then the write response goes
  // meet_skew cycles after the read beat (before it when negative), and the
  // channels run freely again. The windows cover every address unless
  // narrowed.
  bit                               meet_armed = 0;
  int                               meet_skew = 0;
  logic            [AXI_ADDR_W-1:0] meet_rd_lo = '0;
  logic            [AXI_ADDR_W-1:0] meet_rd_hi = '1;
  logic            [AXI_ADDR_W-1:0] meet_wr_lo = '0;
  logic            [AXI_ADDR_W-1:0] meet_wr_hi = '1;

  // Error windows: bursts starting inside [lo, hi) get the response
  logic            [AXI_ADDR_W-1:0] rd_err_lo                     [$];
  logic            [AXI_ADDR_W-1:0] rd_err_hi                     [$];
  logic            [           1:0] rd_err_resp                   [$];
  logic            [AXI_ADDR_W-1:0] wr_err_lo                     [$];
  logic            [AXI_ADDR_W-1:0] wr_err_hi                     [$];
  logic            [           1:0] wr_err_resp                   [$];

  // Backing store, 32-byte words
  logic            [AXI_DATA_W-1:0] store                         [logic [AXI_ADDR_W-6:0]];

  function automatic logic [AXI_DATA_W-1:0] fill(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] word;
    for (int k = 0; k < AXI_DATA_W / 32; k++) begin
      word[32*k+:32] = addr[31:0] ^ (32'h9E37_79B9 * (k + 1)) ^ {24'd0, addr[39:32]};
    end
    return word;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(input logic [AXI_ADDR_W-1:0] addr);
    if (store.exists(addr[AXI_ADDR_W-1:5])) return store[addr[AXI_ADDR_W-1:5]];
    return fill({addr[AXI_ADDR_W-1:5], 5'd0});
  endfunction

  function automatic void poke(input logic [AXI_ADDR_W-1:0] addr,
                               input logic [AXI_DATA_W-1:0] data);
    store[addr[AXI_ADDR_W-1:5]] = data;
  endfunction

  function automatic logic [1:0] lookup(input logic [AXI_ADDR_W-1:0] addr, input bit is_read);
    if (is_read) begin
      foreach (rd_err_lo[k]) if (addr >= rd_err_lo[k] && addr < rd_err_hi[k]) return rd_err_resp[k];
    end else begin
      foreach (wr_err_lo[k]) if (addr >= wr_err_lo[k] && addr < wr_err_hi[k]) return wr_err_resp[k];
    end
    return RESP_OKAY;
  endfunction

  function automatic bit meet_read(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= meet_rd_lo && addr <= meet_rd_hi;
  endfunction

  function automatic bit meet_write(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= meet_wr_lo && addr <= meet_wr_hi;
  endfunction

  task automatic clear_errors();
    rd_err_lo.delete();
    rd_err_hi.delete();
    rd_err_resp.delete();
    wr_err_lo.delete();
    wr_err_hi.delete();
    wr_err_resp.delete();
  endtask

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    beat;
    longint                due;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    last;
  } wbeat_t;

  wbeat_t                  wbeats      [$];
  burst_t                  reads       [$];
  burst_t                  writes      [$];
  burst_t                  bqueue      [$];
  int                      current;
  bit                      in_wburst;
  longint                  now;
  bit     [AXI_RD_MAX-1:0] id_busy;
  int                      writes_open;
  bit                      meet_go;
  longint                  meet_time;
  bit                      r_due;
  bit                      b_due;
  bit                      r_hold;
  bit                      b_hold;

  function automatic bit read_held(input int k);
    return r_hold && meet_read(reads[k].addr);
  endfunction

  function automatic bit write_held();
    return b_hold && (bqueue.size() != 0) && meet_write(bqueue[0].addr);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      bqueue.delete();
      wbeats.delete();
      in_wburst   = 0;
      id_busy     = '0;
      writes_open = 0;
      now         = 0;
      meet_go     = 0;
      axi.rvalid  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      current = -1;
    end else begin
      now++;

      // Read address
      if (axi.arvalid && axi.arready) begin
        burst_t b;
        if (id_busy[axi.arid]) begin
          $display("ERROR: read ID %0d reused while outstanding", axi.arid);
          errors++;
        end
        if (axi.arsize != 3'b101 || axi.arburst != 2'b01) begin
          $display("ERROR: read size or burst type");
          errors++;
        end
        if ((axi.araddr[11:0] + (axi.arlen + 1) * 32) > 4096) begin
          $display("ERROR: read crosses 4 KB at %h", axi.araddr);
          errors++;
        end
        id_busy[axi.arid] = 1'b1;
        b.id = axi.arid;
        b.addr = axi.araddr;
        b.len = int'(axi.arlen);
        b.beat = 0;
        b.due = now + read_latency + ((jitter != 0) ? $urandom_range(jitter) : 0);
        b.resp = lookup(axi.araddr, 1'b1);
        reads.push_back(b);
        if ($countones(id_busy) > max_reads) max_reads = $countones(id_busy);
      end

      // Held read data and write response
      r_due = (current >= 0) && meet_read(reads[current].addr);
      foreach (reads[k]) if (reads[k].due <= now && meet_read(reads[k].addr)) r_due = 1;
      b_due = (bqueue.size() != 0) && (bqueue[0].due <= now) && meet_write(bqueue[0].addr);
      if (meet_armed && !meet_go && r_due && b_due) begin
        meet_go   = 1;
        meet_time = now;
      end
      r_hold = meet_armed && !(meet_go && now >= meet_time + ((meet_skew < 0) ? -meet_skew : 0));
      b_hold = meet_armed && !(meet_go && now >= meet_time + ((meet_skew > 0) ? meet_skew : 0));
      if (meet_go && !r_hold && !b_hold) begin
        meet_armed = 0;
        meet_go    = 0;
      end

      // Read data
      if (axi.rvalid && !axi.rready) begin
        $display("ERROR: RREADY low");
        errors++;
      end
      axi.rvalid <= 1'b0;
      if (current < 0 || interleave) begin
        int ready[$];
        ready = {};
        foreach (reads[k]) if (reads[k].due <= now && !read_held(k)) ready.push_back(k);
        if (ready.size() != 0) current = ready[$urandom_range(ready.size()-1)];
        else current = -1;
      end
      if (current >= 0 && !read_held(current)) begin
        axi.rvalid <= 1'b1;
        axi.rid    <= reads[current].id;
        axi.rdata  <= peek(reads[current].addr + 32 * reads[current].beat);
        axi.rresp  <= reads[current].resp;
        axi.rlast  <= (reads[current].beat == reads[current].len);
        read_beats++;
        if (reads[current].beat == reads[current].len) begin
          id_busy[reads[current].id] = 1'b0;
          reads.delete(current);
          current = -1;
        end else begin
          reads[current].beat++;
        end
      end

      // Write address
      if (axi.awvalid && axi.awready) begin
        burst_t b;
        if (axi.awid != '0 || axi.awsize != 3'b101 || axi.awburst != 2'b01) begin
          $display("ERROR: write ID, size or burst type");
          errors++;
        end
        if ((axi.awaddr[11:0] + (axi.awlen + 1) * 32) > 4096) begin
          $display("ERROR: write crosses 4 KB at %h", axi.awaddr);
          errors++;
        end
        b.id   = axi.awid;
        b.addr = axi.awaddr;
        b.len  = int'(axi.awlen);
        b.beat = 0;
        b.due  = 0;
        b.resp = lookup(axi.awaddr, 1'b0);
        writes.push_back(b);
        writes_open++;
        if (writes_open > max_writes) max_writes = writes_open;
      end

      // Write data, in address order
      if (in_wburst && !axi.wvalid) begin
        $display("ERROR: WVALID gap inside a burst");
        errors++;
      end
      if (axi.wvalid && axi.wready) begin
        wbeat_t beat;
        beat.data = axi.wdata;
        beat.strb = axi.wstrb;
        beat.last = axi.wlast;
        wbeats.push_back(beat);
        in_wburst = !axi.wlast;
      end
      if (writes.size() == 0 && wbeats.size() != 0) begin
        $display("ERROR: write data ahead of its address");
        errors++;
      end
      while (writes.size() != 0 && wbeats.size() != 0) begin
        logic [AXI_DATA_W-1:0] word;
        logic [AXI_ADDR_W-1:0] addr;
        wbeat_t beat;
        beat = wbeats.pop_front();
        addr = writes[0].addr + 32 * writes[0].beat;
        word = peek(addr);
        for (int k = 0; k < AXI_STRB_W; k++) if (beat.strb[k]) word[8*k+:8] = beat.data[8*k+:8];
        poke(addr, word);
        if (beat.last != (writes[0].beat == writes[0].len)) begin
          $display("ERROR: WLAST on beat %0d of %0d", writes[0].beat, writes[0].len + 1);
          errors++;
        end
        if (beat.last) begin
          writes[0].due = now + write_latency + ((jitter != 0) ? $urandom_range(jitter) : 0);
          bqueue.push_back(writes[0]);
          void'(writes.pop_front());
        end else begin
          writes[0].beat++;
        end
      end

      // Write response, in order
      if (axi.bvalid && axi.bready) begin
        void'(bqueue.pop_front());
        writes_open--;
      end
      if (!(axi.bvalid && !axi.bready)) begin
        axi.bvalid <= 1'b0;
        if (!write_held() && bqueue.size() != 0 && bqueue[0].due <= now) begin
          axi.bvalid <= 1'b1;
          axi.bid    <= '0;
          axi.bresp  <= bqueue[0].resp;
        end
      end

      // Ready stalls
      axi.arready <= ($urandom_range(99) >= stall_pct);
      axi.awready <= ($urandom_range(99) >= stall_pct);
      axi.wready  <= ($urandom_range(99) >= stall_pct);
    end
  end

endmodule
