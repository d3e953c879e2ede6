// ============================================================================
// tb_kr_secded.sv : SECDED encoder and decoder unit testbench
// ============================================================================

module tb_kr_secded;

  logic  clk;
  logic  start;
  string dir;
  logic  done_64;
  logic  done_67;
  int    errors_64;
  int    errors_67;
  int    cases_64;
  int    cases_67;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tb_kr_secded_lane #(
      .DATA_W(64)
  ) u_lane_64 (
      .i_clk    (clk),
      .i_vectors({dir, "/vectors_64.txt"}),
      .i_start  (start),
      .o_done   (done_64),
      .o_errors (errors_64),
      .o_cases  (cases_64)
  );

  tb_kr_secded_lane #(
      .DATA_W(67)
  ) u_lane_67 (
      .i_clk    (clk),
      .i_vectors({dir, "/vectors_67.txt"}),
      .i_start  (start),
      .o_done   (done_67),
      .o_errors (errors_67),
      .o_cases  (cases_67)
  );

  initial begin
    int seed;
    start = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (done_64 && done_67);
    $display("tb_kr_secded: %0d and %0d decodes, %0d errors", cases_64, cases_67,
             errors_64 + errors_67);
    if (errors_64 + errors_67 == 0) $display("SIM-OK");
    $finish;
  end

endmodule
