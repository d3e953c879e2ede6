// ============================================================================
// tb_kr_ram.sv : unit test of the one-port RAM wrappers
// ============================================================================

module tb_kr_ram;

  localparam int PAIR_CASES = 4;
  localparam int PORT_CASES = 6;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic done  [PAIR_CASES + PORT_CASES];
  int   errors[PAIR_CASES + PORT_CASES];
  int   reads [PAIR_CASES + PORT_CASES];

  // ==========================================================================
  // Sequential pair wrapper
  // ==========================================================================

  // Flops, one 256-word macro, four 256-word banks, two 2048-word banks
  ram_pair_check #(
      .DEPTH(64),
      .WIDTH(51),
      .SEED (11)
  ) u_pair_flops (
      .i_clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0]),
      .o_reads(reads[0])
  );
  ram_pair_check #(
      .DEPTH(512),
      .WIDTH(51),
      .SEED (12)
  ) u_pair_256 (
      .i_clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1]),
      .o_reads(reads[1])
  );
  ram_pair_check #(
      .DEPTH(2048),
      .WIDTH(52),
      .SEED (13)
  ) u_pair_banks (
      .i_clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2]),
      .o_reads(reads[2])
  );
  ram_pair_check #(
      .DEPTH(8192),
      .WIDTH(51),
      .SEED (14)
  ) u_pair_2048 (
      .i_clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3]),
      .o_reads(reads[3])
  );

  // ==========================================================================
  // One-port wrapper
  // ==========================================================================

  // Flops, 128-word columns, three 256-word banks, wide 256-word columns,
  // 2048-word columns and banks, twelve 256-word banks
  ram_1rw_check #(
      .DEPTH(64),
      .WIDTH(16),
      .SEED (21)
  ) u_port_flops (
      .i_clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4]),
      .o_reads(reads[4])
  );
  ram_1rw_check #(
      .DEPTH(100),
      .WIDTH(70),
      .SEED (22)
  ) u_port_128 (
      .i_clk(clk),
      .o_done(done[5]),
      .o_errors(errors[5]),
      .o_reads(reads[5])
  );
  ram_1rw_check #(
      .DEPTH(600),
      .WIDTH(100),
      .SEED (23)
  ) u_port_256 (
      .i_clk(clk),
      .o_done(done[6]),
      .o_errors(errors[6]),
      .o_reads(reads[6])
  );
  ram_1rw_check #(
      .DEPTH(700),
      .WIDTH(384),
      .SEED (24)
  ) u_port_wide (
      .i_clk(clk),
      .o_done(done[7]),
      .o_errors(errors[7]),
      .o_reads(reads[7])
  );
  ram_1rw_check #(
      .DEPTH(4096),
      .WIDTH(78),
      .SEED (25)
  ) u_port_2048 (
      .i_clk(clk),
      .o_done(done[8]),
      .o_errors(errors[8]),
      .o_reads(reads[8])
  );

  ram_1rw_check #(
      .DEPTH(3072),
      .WIDTH(40),
      .SEED (26)
  ) u_port_banks (
      .i_clk(clk),
      .o_done(done[9]),
      .o_errors(errors[9]),
      .o_reads(reads[9])
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  initial begin
    int total_errors;
    int total_reads;
    @(posedge clk);
    wait (done.and() == 1'b1);
    total_errors = errors.sum();
    total_reads  = reads.sum();
    for (int i = 0; i < PAIR_CASES + PORT_CASES; i++) begin
      $display("case %0d: %0d reads, %0d errors", i, reads[i], errors[i]);
    end
    if (total_errors == 0 && total_reads > 100000) $display("PASS kr_ram: %0d reads", total_reads);
    else $display("FAIL kr_ram: %0d errors in %0d reads", total_errors, total_reads);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL kr_ram: timeout");
    $finish;
  end

endmodule
