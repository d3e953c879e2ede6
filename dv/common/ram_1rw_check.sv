// ============================================================================
// ram_1rw_check.sv : random one-port traffic against one kr_ram_1rw
// ============================================================================

module ram_1rw_check #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 51,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              wr;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  kr_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (i_clk),
      .i_en     (en),
      .i_wr     (wr),
      .i_addr   (addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  logic [WIDTH-1:0] ref_mem      [DEPTH];
  bit               ref_known    [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_valid;
  int               cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Runs of reads, writes and idle cycles, back to back or spread out, with
  // reads of the word just written and bursts across bank boundaries
  initial begin
    int unsigned busy_pct;
    int unsigned next_addr;
    void'($urandom(SEED));
    o_done       = 1'b0;
    o_errors     = 0;
    o_reads      = 0;
    en           = 1'b0;
    wr           = 1'b0;
    addr         = '0;
    wr_data      = '0;
    expect_valid = 0;
    busy_pct     = 100;
    next_addr    = 0;
    foreach (ref_known[i]) ref_known[i] = 0;
    repeat (2) @(posedge i_clk);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      bit          do_en;
      bit          do_wr;
      int unsigned a;

      if (cycle % 1000 == 0) busy_pct = ($urandom_range(1) == 0) ? 100 : $urandom_range(20, 80);
      do_en = ($urandom_range(99) < busy_pct);
      do_wr = ($urandom_range(99) < 50);
      case ($urandom_range(
          3
      ))
        0: a = $urandom_range(DEPTH - 1);
        1: a = next_addr;
        default: a = (next_addr + 1) % DEPTH;
      endcase

      en      <= do_en;
      wr      <= do_wr;
      addr    <= ADDR_W'(a);
      wr_data <= random_word();
      @(posedge i_clk);

      if (do_en && do_wr) begin
        ref_mem[a]   = wr_data;
        ref_known[a] = 1;
        expect_valid = 0;
      end else if (do_en) begin
        expect_data  = ref_mem[a];
        expect_valid = ref_known[a];
        o_reads++;
      end
      if (do_en) next_addr = a;
    end

    en <= 1'b0;
    repeat (2) @(posedge i_clk);
    o_done = 1'b1;
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  // Read data must appear in the cycle after the read and hold until the
  // next write
  always @(negedge i_clk) begin
    if (expect_valid && rd_data !== expect_data) begin
      if (o_errors < 10) begin
        $display("ERROR: %m cycle %0d read data %h, expected %h", cycle, rd_data, expect_data);
      end
      o_errors++;
    end
  end

endmodule
