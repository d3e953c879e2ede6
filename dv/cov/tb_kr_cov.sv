// ============================================================================
// tb_kr_cov.sv : kr_cov testbench with file stimulus
// ============================================================================

module tb_kr_cov;
  import kr_pkg::*;

  // ==========================================================================
  // Clock, reset and options
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #2 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int                gap_pct = 30;
  int                stall_pct = 40;
  int                flush_at = 0;
  int                reset_at = 0;
  int                max_cycles = 2000000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic              flush;
  logic        [2:0] log2_naz;
  logic              dop_avg;
  logic              idle;
  logic              ref_valid;
  logic              ref_ready;
  refine_smp_t       ref_beat;
  logic              mat_valid;
  logic              mat_ready;
  jac_in_t           mat;

  kr_cov u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_log2_naz (log2_naz),
      .i_dop_avg  (dop_avg),
      .o_idle     (idle),
      .i_ref_valid(ref_valid),
      .o_ref_ready(ref_ready),
      .i_ref      (ref_beat),
      .o_mat_valid(mat_valid),
      .i_mat_ready(mat_ready),
      .o_mat      (mat)
  );

  // ==========================================================================
  // Matrix sink
  // ==========================================================================

  int out_file;

  always @(posedge clk) begin
    mat_ready <= ($urandom_range(99) >= stall_pct);
    if (rst_n && mat_valid && mat_ready) begin
      $fdisplay(out_file, "B %0d %0d %0d %0d %0d", mat.row, mat.col, mat.last, mat.tag, mat.value);
    end
  end

  // ==========================================================================
  // Request source
  // ==========================================================================

  int in_file;
  int request;
  int beats;
  int cfg_naz;
  int cfg_dop;
  int re_value;
  int im_value;
  int count;
  bit flushed;

  task automatic wait_idle();
    while (!idle) @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    in_file = $fopen("requests.txt", "r");
    out_file = $fopen("got.txt", "w");
    flush = 1'b0;
    ref_valid = 1'b0;
    ref_beat = '0;
    log2_naz = 3'd5;
    dop_avg = 1'b0;
    mat_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    request = 0;
    while ($fscanf(
        in_file, "R %d %d %d\n", cfg_naz, cfg_dop, beats
    ) == 3) begin
      // A size change waits for the unit to drain, as at a frame boundary
      if (cfg_naz != int'(log2_naz) || cfg_dop != int'(dop_avg)) wait_idle();
      log2_naz <= 3'(cfg_naz);
      dop_avg  <= cfg_dop[0];
      flushed = 1'b0;
      for (int k = 0; k < beats; k++) begin
        count = $fscanf(in_file, "%d %d\n", re_value, im_value);
        if (flushed) continue;
        @(negedge clk);
        while ($urandom_range(99) < gap_pct) @(negedge clk);
        ref_valid     = 1'b1;
        ref_beat.re   = 18'(re_value);
        ref_beat.im   = 18'(im_value);
        ref_beat.elem = 5'(k % ((cfg_naz >= 5) ? 32 : (1 << cfg_naz)));
        ref_beat.dop  = 2'(k / ((cfg_naz >= 5) ? 32 : (1 << cfg_naz)));
        ref_beat.last = (k == beats - 1);
        forever begin
          if (flush_at != 0 && cycle >= flush_at) begin
            ref_valid = 1'b0;
            flush     = 1'b1;
            @(negedge clk);
            flush = 1'b0;
            $fdisplay(out_file, "F %0d", request);
            flush_at = 0;
            flushed  = 1'b1;
            break;
          end
          // The beat stays offered in the first reset cycle, as from a sender
          // whose valid clears at the first reset edge, and is not a transfer
          if (reset_at != 0 && cycle >= reset_at) begin
            rst_n = 1'b0;
            @(negedge clk);
            ref_valid = 1'b0;
            repeat (2) @(negedge clk);
            rst_n = 1'b1;
            $fdisplay(out_file, "F %0d", request);
            reset_at = 0;
            flushed  = 1'b1;
            break;
          end
          if (ref_ready) begin
            @(posedge clk);
            break;
          end
          @(negedge clk);
        end
        ref_valid <= 1'b0;
      end
      if (!flushed) $fdisplay(out_file, "S %0d", request);
      request++;
    end
    ref_valid <= 1'b0;
    wait_idle();
    repeat (20) @(posedge clk);
    $fclose(out_file);
    $display("DONE %0d requests in %0d cycles", request, cycle);
    $finish;
  end

  initial begin
    #(4 * max_cycles);
    $display("FAIL timeout");
    $finish;
  end

endmodule
