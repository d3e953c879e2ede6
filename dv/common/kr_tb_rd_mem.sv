// ============================================================================
// kr_tb_rd_mem.sv : in-order read memory with random latency
// ============================================================================

module kr_tb_rd_mem
  import kr_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  int         i_cycle,
    input  int         i_stall_pct,
    input  logic       i_rreq_valid,
    output logic       o_rreq_ready,
    input  mem_req_t   i_rreq,
    output logic       o_rdata_valid,
    input  logic       i_rdata_ready,
    output mem_rdata_t o_rdata
);

  // ==========================================================================
  // Contents and counts
  // ==========================================================================

  logic [255:0] memory          [longint];
  bit           error_bursts    [longint];
  int           unmapped = 0;
  int           outstanding = 0;
  int           error_beats = 0;

  // Lines of "beat_address data" in hex, the address in 32-byte beats
  task automatic load(input string path);
    int             fd;
    longint         addr;
    logic   [255:0] data;

    fd = $fopen(path, "r");
    while ($fscanf(fd, "%h %h", addr, data) == 2) memory[addr] = data;
    $fclose(fd);
  endtask

  // Lines of burst start addresses in hex whose beats return SLVERR
  task automatic load_errors(input string path);
    int     fd;
    longint addr;

    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%h", addr) == 1) error_bursts[addr] = 1'b1;
    $fclose(fd);
  endtask

  // ==========================================================================
  // Requests, stalls and gaps
  // ==========================================================================

  logic     gap = 1'b0;
  logic     held = 1'b0;
  mem_req_t pending     [$];
  int       due         [$];
  int       beat = 0;

  always @(posedge i_clk) o_rreq_ready <= i_rst_n && ($urandom_range(99) >= i_stall_pct);

  always @(posedge i_clk) gap <= ($urandom_range(99) < i_stall_pct / 2);

  // A gap only delays a beat not yet offered, because a refused beat must
  // stay valid and unchanged until it is taken
  always @(posedge i_clk) held <= i_rst_n && o_rdata_valid && !i_rdata_ready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending.delete();
      due.delete();
      beat = 0;
      outstanding = 0;
    end
    if (i_rst_n && i_rreq_valid && o_rreq_ready) begin
      pending.push_back(i_rreq);
      due.push_back(i_cycle + $urandom_range(60, 6));
      outstanding++;
    end
    if (i_rst_n && o_rdata_valid && i_rdata_ready) begin
      if (o_rdata.last) begin
        void'(pending.pop_front());
        void'(due.pop_front());
        beat = 0;
        outstanding--;
      end else begin
        beat++;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    o_rdata_valid = 1'b0;
    o_rdata       = '0;
    if (i_rst_n && pending.size() != 0 && due[0] <= i_cycle && (!gap || held)) begin
      o_rdata_valid = 1'b1;
      if (memory.exists(longint'(pending[0].addr >> 5) + beat)) begin
        o_rdata.data = memory[longint'(pending[0].addr>>5)+beat];
      end else begin
        o_rdata.data = {8{32'hdead_beef}};
      end
      o_rdata.last = (beat == int'(pending[0].len));
      o_rdata.err  = error_bursts.exists(longint'(pending[0].addr));
    end
  end

  always @(posedge i_clk) begin
    if (o_rdata_valid && i_rdata_ready) begin
      if (!memory.exists(longint'(pending[0].addr >> 5) + beat)) unmapped++;
      if (o_rdata.err) error_beats++;
    end
  end

endmodule
