// ============================================================================
// tb_kr_cube_reset.sv : kr_cube netlist leaves reset from X
// ============================================================================

`timescale 1ns / 10ps

module tb_kr_cube_reset;

  import kr_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;

  logic                   clk;
  logic                   rst_n;
  frame_cfg_t [ NCTX-1:0] ctx_cfg;
  logic                   word_valid;
  logic                   word_ready;
  rbin_word_t             word;
  logic                   wreq_valid;
  logic                   wreq_ready;
  mem_req_t               wreq;
  logic                   wdata_valid;
  logic                   wdata_ready;
  mem_wdata_t             wdata;
  logic                   bresp_valid;
  mem_bresp_t             bresp;
  logic                   done_valid;
  logic       [CTX_W-1:0] done_ctx;
  logic       [     15:0] ecc_corr;
  logic       [     15:0] ecc_uncorr;

  kr_cube u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_ctx_cfg            (ctx_cfg),
      .i_word_valid         (word_valid),
      .o_word_ready         (word_ready),
      .i_word               (word),
      .o_wreq_valid         (wreq_valid),
      .i_wreq_ready         (wreq_ready),
      .o_wreq               (wreq),
      .o_wdata_valid        (wdata_valid),
      .i_wdata_ready        (wdata_ready),
      .o_wdata              (wdata),
      .i_bresp_valid        (bresp_valid),
      .i_bresp              (bresp),
      .o_acq_done_valid     (done_valid),
      .o_acq_done_ctx       (done_ctx),
      .o_acq_done_ecc_corr  (ecc_corr),
      .o_acq_done_ecc_uncorr(ecc_uncorr)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  logic [3:0] control;
  int         errors;

  assign control = {word_ready, wreq_valid, wdata_valid, done_valid};

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(control)) begin
      $display("ERROR %s cycle %0d: word_ready %b wreq_valid %b wdata_valid %b done_valid %b",
               phase, cycle, word_ready, wreq_valid, wdata_valid, done_valid);
      errors++;
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  // Inputs are idle and known from the start, while every flop and RAM word
  // of the netlist starts unknown
  initial begin
    errors      = 0;
    rst_n       = 1'b0;
    ctx_cfg     = '0;
    word_valid  = 1'b0;
    word        = '0;
    wreq_ready  = 1'b1;
    wdata_ready = 1'b1;
    bresp_valid = 1'b0;
    bresp       = '0;

    #0.5 $display("control outputs at the start: %b", control);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 check_known("reset", RESET_CYCLES);

    @(negedge clk) rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 check_known("run", cycle);
    end

    $display(
        "control outputs after reset: word_ready %b wreq_valid %b wdata_valid %b done_valid %b",
        word_ready, wreq_valid, wdata_valid, done_valid);
    if (errors == 0) $display("SIM-OK");
    else $display("FAIL %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
