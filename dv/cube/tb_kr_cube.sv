// ============================================================================
// tb_kr_cube.sv : kr_cube testbench with a write-only memory responder
// ============================================================================

module tb_kr_cube;

  import kr_pkg::*;

  logic                   clk;
  logic                   rst_n;
  frame_cfg_t [ NCTX-1:0] ctx_cfg;
  logic                   word_valid;
  logic                   word_ready;
  rbin_word_t             word;
  logic                   wreq_valid;
  logic                   wreq_ready;
  logic                   mem_wreq_ready;
  logic                   mem_wdata_ready;
  logic                   stall;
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
  // Settings
  // ==========================================================================

  int         word_pct;
  int         word_period;
  int         max_wait;
  int         stall_cycles;
  int         stall_period;
  int         aw_pct;
  int         w_pct;
  int         bdelay_max;
  int         errors;
  string      dir;
  longint     cycle;

  // ==========================================================================
  // Word source
  // ==========================================================================

  rbin_word_t words           [$];
  int         frames_expected;

  task automatic load_inputs();
    int                            file;
    int                            ctx;
    int                            log2_nr;
    int                            log2_nd;
    int                            num_tx;
    int                            cube_page;
    int                            rexp_page;
    int                            mant;
    int                            eof;
    int                            eop;
    int                            bin;
    int                            tx;
    int                            chirp;
    rbin_word_t                    entry;
    logic       [   NRX*EXP_W-1:0] rexp_value;
    logic       [NRX*2*PACK_W-1:0] iq_value;

    file = $fopen({dir, "/cfg.txt"}, "r");
    while ($fscanf(
        file, "%d %d %d %d %h %h %d\n", ctx, log2_nr, log2_nd, num_tx, cube_page, rexp_page, mant
    ) == 7) begin
      ctx_cfg[ctx].log2_nr   = 4'(log2_nr);
      ctx_cfg[ctx].log2_nd   = 4'(log2_nd);
      ctx_cfg[ctx].num_tx    = 4'(num_tx);
      ctx_cfg[ctx].cube_page = PAGE_W'(cube_page);
      ctx_cfg[ctx].rexp_page = PAGE_W'(rexp_page);
      ctx_cfg[ctx].cube_mant = cube_mant_e'(mant);
    end
    $fclose(file);

    file = $fopen({dir, "/words.txt"}, "r");
    frames_expected = 0;
    entry = '0;
    while ($fscanf(
        file, "%d %d %d %d %d %d %h %h\n", ctx, eof, eop, bin, tx, chirp, rexp_value, iq_value
    ) == 8) begin
      entry.rexp  = rexp_value;
      entry.iq    = iq_value;
      entry.ctx   = CTX_W'(ctx);
      entry.eof   = eof[0];
      entry.eop   = eop[0];
      entry.bin   = 11'(bin);
      entry.tx    = 4'(tx);
      entry.chirp = 9'(chirp);
      words.push_back(entry);
      if (eof != 0) frames_expected++;
    end
    $fclose(file);
  endtask

  int     accepted;
  int     reset_after;
  bit     reset_request;
  longint word_due;
  longint word_wait_max;

  // With a word period the words follow a fixed schedule, and the wait of
  // each word behind its slot is measured
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_due = cycle;
    end else begin
      if (word_valid && word_ready) begin
        void'(words.pop_front());
        accepted++;
        if (accepted == reset_after) reset_request = 1'b1;
        if (word_period > 0) begin
          if (cycle - word_due > word_wait_max) word_wait_max = cycle - word_due;
          word_due += word_period;
        end
      end
      if (!word_valid || word_ready) begin
        if (words.size() > 0 && ((word_period > 0) ? (cycle + 1 >= word_due) : ($urandom_range(
                99
            ) < word_pct))) begin
          word_valid <= 1'b1;
          word       <= words[0];
        end else begin
          word_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  logic rst_prev;
  int   done_count;
  int   burst_count;
  int   expected_corr   [NCTX];
  int   expected_uncorr [NCTX];
  int   reported_corr;
  int   reported_uncorr;

  kr_tb_wr_mem u_mem (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .i_aw_pct     (aw_pct),
      .i_w_pct      (w_pct),
      .i_bdelay_max (bdelay_max),
      .i_wreq_valid (wreq_valid && !stall),
      .o_wreq_ready (mem_wreq_ready),
      .i_wreq       (wreq),
      .i_wdata_valid(wdata_valid && !stall),
      .o_wdata_ready(mem_wdata_ready),
      .i_wdata      (wdata),
      .o_bresp_valid(bresp_valid),
      .o_bresp      (bresp)
  );

  // Write stalls: both channels held for stall_cycles in every stall_period
  assign stall       = (stall_cycles > 0) && ((cycle % longint'(stall_period)) < stall_cycles);
  assign wreq_ready  = mem_wreq_ready && !stall;
  assign wdata_ready = mem_wdata_ready && !stall;

  int stage_peak;

  always @(posedge clk) begin
    cycle++;
    rst_prev <= rst_n;
  end

  int cut_rows;

`ifndef KR_GLS
  always @(posedge clk) begin
    if (rst_n && int'(u_dut.stage_count) > stage_peak) stage_peak = int'(u_dut.stage_count);
    if (rst_n && u_dut.u_pipe.piece_valid_r) cut_rows++;
  end
`endif

  // Outputs in reset and frame completions
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_prev && (wreq_valid || wdata_valid || done_valid)) begin
        $display("ERROR valid output in reset at cycle %0d", cycle);
        errors++;
      end
    end else begin
      if (wreq_valid && wreq_ready) burst_count++;

      if (done_valid) begin
        int file;
        file = $fopen({dir, "/done.txt"}, "a");
        $fwrite(file, "%0d\n", done_ctx);
        $fclose(file);
        done_count++;
        foreach (u_mem.bursts[i]) begin
          if (u_mem.bursts[i].ctx == done_ctx) begin
            $display("ERROR acq_done for ctx %0d with data still to come", done_ctx);
            errors++;
          end
        end
        foreach (u_mem.responses[i]) begin
          if (u_mem.responses[i].ctx == done_ctx) begin
            $display("ERROR acq_done for ctx %0d with a response still to come", done_ctx);
            errors++;
          end
        end
        if ((ecc_corr != 16'(expected_corr[done_ctx])) ||
            (ecc_uncorr != 16'(expected_uncorr[done_ctx]))) begin
          $display("ERROR ctx %0d ECC counts %0d and %0d, expected %0d and %0d", done_ctx,
                   ecc_corr, ecc_uncorr, expected_corr[done_ctx], expected_uncorr[done_ctx]);
          errors++;
        end
        reported_corr += int'(ecc_corr);
        reported_uncorr += int'(ecc_uncorr);
        expected_corr[done_ctx]   = 0;
        expected_uncorr[done_ctx] = 0;
      end
    end
  end

  // ==========================================================================
  // Error injection into the staging RAM
  // ==========================================================================

  // Bits are flipped in the newest entry of the RAM between clock edges, at
  // most once per entry. Double errors stay inside one codeword and off the
  // last flag and context bits, so the burst framing and the image check
  // stay exact.
  localparam int ENTRY_BITS = 512;
  localparam int CHECK_BASE = 515;

  int         inject_single;
  int         inject_double;
  int         inject_pct;
  int         injected_single;
  int         injected_double;
  int         double_data_flips;
  int         lost_corr;
  int         lost_uncorr;
  logic [7:0] last_injected_ptr;
  logic       injected_any;

  function automatic int double_position(input int word, input int index);
    return (index < 64) ? 64 * word + index : CHECK_BASE + 8 * word + (index - 64);
  endfunction

  // A gate-level netlist has no staging RAM array to reach into
`ifndef KR_GLS
  always @(negedge clk) begin
    if (!rst_n) begin
      injected_any = 1'b0;
    end else if ((injected_single < inject_single || injected_double < inject_double) &&
                 (u_dut.u_stage.u_fifo.ram_count_r != '0) &&
                 (!injected_any || (u_dut.u_stage.u_fifo.wr_ptr_r != last_injected_ptr)) &&
                 ($urandom_range(
            99
        ) < inject_pct)) begin
      logic [7:0] address;
      int         ctx;
      address = u_dut.u_stage.u_fifo.wr_ptr_r - 8'd1;
      ctx = int'(u_dut.u_stage.u_fifo.u_ram.mem[address][CHECK_BASE-1-:CTX_W]);
      if (injected_single < inject_single && (injected_double >= inject_double || $urandom_range(
              1
          ) == 0)) begin
        int position;
        position = $urandom_range(CHECK_BASE + 8 * 8 - 1);
        u_dut.u_stage.u_fifo.u_ram.mem[address][position] =
            !u_dut.u_stage.u_fifo.u_ram.mem[address][position];
        expected_corr[ctx]++;
        injected_single++;
      end else begin
        int word;
        int first;
        int second;
        word   = $urandom_range(7);
        first  = $urandom_range(71);
        second = $urandom_range(70);
        if (second >= first) second++;
        for (int pick = 0; pick < 2; pick++) begin
          int position;
          position = double_position(word, (pick == 0) ? first : second);
          u_dut.u_stage.u_fifo.u_ram.mem[address][position] =
              !u_dut.u_stage.u_fifo.u_ram.mem[address][position];
          if (position < ENTRY_BITS) double_data_flips++;
        end
        expected_uncorr[ctx]++;
        injected_double++;
      end
      last_injected_ptr = u_dut.u_stage.u_fifo.wr_ptr_r;
      injected_any      = 1'b1;
    end
  end
`endif

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int file;
    int seed;
    longint limit;

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("word_pct=%d", word_pct)) word_pct = 70;
    if (!$value$plusargs("word_period=%d", word_period)) word_period = 0;
    if (!$value$plusargs("max_wait=%d", max_wait)) max_wait = -1;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 0;
    if (!$value$plusargs("stall_period=%d", stall_period)) stall_period = 1;
    if (!$value$plusargs("aw_pct=%d", aw_pct)) aw_pct = 60;
    if (!$value$plusargs("w_pct=%d", w_pct)) w_pct = 70;
    if (!$value$plusargs("bdelay=%d", bdelay_max)) bdelay_max = 200;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = -1;
    if (!$value$plusargs("inject_single=%d", inject_single)) inject_single = 0;
    if (!$value$plusargs("inject_double=%d", inject_double)) inject_double = 0;
    if (!$value$plusargs("inject_pct=%d", inject_pct)) inject_pct = 2;
    injected_single   = 0;
    injected_double   = 0;
    double_data_flips = 0;
    reported_corr     = 0;
    reported_uncorr   = 0;
    lost_corr         = 0;
    lost_uncorr       = 0;
    injected_any      = 1'b0;
    foreach (expected_corr[i]) begin
      expected_corr[i]   = 0;
      expected_uncorr[i] = 0;
    end
    void'($urandom(seed));

    errors        = 0;
    accepted      = 0;
    word_wait_max = 0;
    stage_peak    = 0;
    cut_rows      = 0;
    reset_request = 1'b0;
    cycle         = 0;
    done_count    = 0;
    burst_count   = 0;
    ctx_cfg       = '0;
    file          = $fopen({dir, "/done.txt"}, "w");
    $fclose(file);
    load_inputs();

    // Outputs are only defined from the first clock edge in reset
    rst_prev = 1'b1;
    rst_n    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    limit = 64'd20_000_000;
    while ((words.size() > 0 || u_mem.bursts.size() > 0 || u_mem.responses.size() > 0 ||
            done_count < frames_expected) && cycle < limit) begin
      @(posedge clk);
      if (reset_request) begin
        reset_request = 1'b0;
        rst_n <= 1'b0;
        repeat (8) @(posedge clk);
        // Errors in frames that the reset dropped are never reported
        foreach (expected_corr[i]) begin
          lost_corr += expected_corr[i];
          lost_uncorr += expected_uncorr[i];
          expected_corr[i]   = 0;
          expected_uncorr[i] = 0;
        end
        file = $fopen({dir, "/done.txt"}, "a");
        $fwrite(file, "R\n");
        $fclose(file);
        // Drop the rest of the interrupted frame and count frames afresh
        while (words.size() > 0 && !words[0].eof) void'(words.pop_front());
        if (words.size() > 0) void'(words.pop_front());
        frames_expected = 0;
        foreach (words[i]) if (words[i].eof) frames_expected++;
        done_count = 0;
        rst_n <= 1'b1;
        // The first word after reset waits while its frame configuration loads
        begin
          int wait_cycles;
          wait_cycles = 0;
          do begin
            @(posedge clk);
            wait_cycles++;
          end while (!(word_valid && word_ready) && wait_cycles < 16);
          if (wait_cycles >= 16) begin
            $display("ERROR first word after reset not taken within 16 cycles");
            errors++;
          end
        end
      end
    end
    repeat (20) @(posedge clk);
    if (cycle >= limit) begin
      $display("ERROR timeout: %0d words, %0d bursts left, %0d frames done", words.size(),
               u_mem.bursts.size(), done_count);
      errors++;
    end

    if (injected_single != inject_single || injected_double != inject_double) begin
      $display("ERROR injected %0d single and %0d double errors of %0d and %0d", injected_single,
               injected_double, inject_single, inject_double);
      errors++;
    end
    if ((reported_corr + lost_corr != injected_single) ||
        (reported_uncorr + lost_uncorr != injected_double)) begin
      $display(
          "ERROR reported %0d corrected and %0d uncorrected, injected %0d and %0d, %0d and %0d lost in reset",
          reported_corr, reported_uncorr, injected_single, injected_double, lost_corr, lost_uncorr);
      errors++;
    end
    file = $fopen({dir, "/inject.txt"}, "w");
    $fwrite(file, "%0d %0d %0d\n", injected_single, injected_double, double_data_flips);
    $fclose(file);

    if (word_period > 0) begin
      $display("tb_kr_cube: longest word wait %0d cycles, staging peak %0d entries", word_wait_max,
               stage_peak);
      if (max_wait >= 0 && word_wait_max > longint'(max_wait)) begin
        $display("ERROR a word waited %0d cycles, more than %0d", word_wait_max, max_wait);
        errors++;
      end
    end

`ifndef KR_GLS
    file = $fopen({dir, "/cuts.txt"}, "w");
    $fwrite(file, "%0d\n", cut_rows);
    $fclose(file);
`endif

    u_mem.dump({dir, "/memory.txt"});
    errors += u_mem.errors;
    $display("tb_kr_cube: %0d bursts, %0d frames done, %0d cycles, %0d errors", burst_count,
             done_count, cycle, errors);
    $display(
        "tb_kr_cube: ECC %0d corrected and %0d uncorrected reported, %0d and %0d lost in reset",
        reported_corr, reported_uncorr, lost_corr, lost_uncorr);
    if (errors == 0) $display("SIM-OK");
    $finish;
  end

endmodule
