// ============================================================================
// ram_pair_check.sv : random sequential traffic against one kr_ram_pair
// ============================================================================

module ram_pair_check #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 51,
    parameter int CYCLES = 40000,
    parameter int SEED   = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              rst_n;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  kr_ram_pair #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  logic        [WIDTH-1:0] ref_mem      [DEPTH];
  bit                      ref_known    [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_known;

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Both pointers run in sequence and jump only to even addresses after an
  // odd access. The read trails the write by a lag that is sometimes zero,
  // so reads meet writes of the same cycle and the held pair.
  int unsigned             wr_ptr;
  int unsigned             rd_ptr;
  int unsigned             wr_pct;
  int unsigned             rd_pct;
  int                      cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    void'($urandom(SEED));
    o_done   = 1'b0;
    o_errors = 0;
    o_reads  = 0;
    rst_n    = 1'b0;
    wr_en    = 1'b0;
    rd_en    = 1'b0;
    wr_addr  = '0;
    rd_addr  = '0;
    wr_data  = '0;
    wr_ptr   = 0;
    rd_ptr   = 0;
    foreach (ref_known[i]) ref_known[i] = 0;
    expect_known = 0;
    repeat (3) @(posedge i_clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Phase: back-to-back, sparse or mixed
      if (cycle % 2000 == 0) begin
        case ($urandom_range(
            2
        ))
          0: begin
            wr_pct = 100;
            rd_pct = 100;
          end
          1: begin
            wr_pct = $urandom_range(10, 60);
            rd_pct = $urandom_range(10, 60);
          end
          default: begin
            wr_pct = 100;
            rd_pct = $urandom_range(50, 100);
          end
        endcase
        // Move the read just behind the write, when its next read is even
        if (!rd_ptr[0]) rd_ptr = ((wr_ptr & ~1) + DEPTH - 2 * $urandom_range(0, 3)) % DEPTH;
      end

      // Reset in mid-traffic, then restart both pointers on even words
      if (cycle % 9000 == 8999) begin
        rst_n <= 1'b0;
        wr_en <= 1'b0;
        rd_en <= 1'b0;
        @(posedge i_clk);
        @(posedge i_clk);
        rst_n <= 1'b1;
        foreach (ref_known[i]) ref_known[i] = 0;
        wr_ptr = 2 * $urandom_range(0, DEPTH / 2 - 1);
        rd_ptr = wr_ptr;
        expect_known = 0;
      end

      begin
        bit do_wr;
        bit do_rd;
        do_wr = ($urandom_range(99) < wr_pct);
        do_rd = ($urandom_range(99) < rd_pct);

        wr_en   <= do_wr;
        wr_addr <= ADDR_W'(wr_ptr);
        wr_data <= random_word();
        rd_en   <= do_rd;
        rd_addr <= ADDR_W'(rd_ptr);

        @(posedge i_clk);

        // Model of this cycle: read sees the contents before the write
        if (do_rd) begin
          expect_data  = ref_mem[rd_ptr];
          expect_known = ref_known[rd_ptr];
          o_reads++;
        end
        if (do_wr) begin
          ref_mem[wr_ptr]   = wr_data;
          ref_known[wr_ptr] = 1;
        end

        // Pointer steps, with an occasional jump after an odd access
        if (do_wr) begin
          if (wr_ptr[0] && $urandom_range(99) < 2) wr_ptr = 2 * $urandom_range(0, DEPTH / 2 - 1);
          else wr_ptr = (wr_ptr + 1) % DEPTH;
        end
        if (do_rd) begin
          if (rd_ptr[0] && $urandom_range(99) < 2) rd_ptr = 2 * $urandom_range(0, DEPTH / 2 - 1);
          else rd_ptr = (rd_ptr + 1) % DEPTH;
        end
      end
    end

    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (4) @(posedge i_clk);
    o_done = 1'b1;
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  // The output is compared in every cycle after reset, so it must also hold
  // between reads
  always @(negedge i_clk) begin
    if (rst_n && expect_known && rd_data !== expect_data) begin
      if (o_errors < 10) begin
        $display("ERROR: %m cycle %0d read data %h, expected %h", cycle, rd_data, expect_data);
      end
      o_errors++;
    end
  end

endmodule
