// ============================================================================
// tb_kr_cfar.sv : kr_cfar testbench with file stimulus
// ============================================================================

module tb_kr_cfar;
  import kr_pkg::*;

  localparam int CELLS_MAX = NR_MAX * ND_MAX;
  localparam int TIMEOUT = 4_000_000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                    clk = 1'b0;
  logic                    rst_n;
  frame_cfg_t  [ NCTX-1:0] ctx_cfg;
  logic                    start;
  logic        [CTX_W-1:0] start_ctx;
  logic                    abort;
  logic                    idle;
  logic                    pw_valid;
  logic                    pw_ready;
  power_word_t             pw;
  logic                    det_valid;
  logic                    det_ready;
  det_t                    det;
  logic        [     31:0] det_total;
  logic                    det_overflow;

  always #1 clk = !clk;

  kr_cfar u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (start),
      .i_start_ctx   (start_ctx),
      .i_abort       (abort),
      .o_idle        (idle),
      .i_pw_valid    (pw_valid),
      .o_pw_ready    (pw_ready),
      .i_pw          (pw),
      .o_det_valid   (det_valid),
      .i_det_ready   (det_ready),
      .o_det         (det),
      .o_det_total   (det_total),
      .o_det_overflow(det_overflow)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  int           log2_nr;
  int           log2_nd;
  int           nr;
  int           nd;
  int           gap_pct;
  int           stall_pct;
  int           disrupt;
  int           disrupt_at;
  int           seed;
  int           errors;
  string        in_path;
  string        out_path;
  logic  [31:0] power_mem  [CELLS_MAX];

  function automatic int arg(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task automatic setup();
    frame_cfg_t cfg;
    cfg = '0;
    log2_nr = arg("log2_nr", 7);
    log2_nd = arg("log2_nd", 5);
    nr = 1 << log2_nr;
    nd = 1 << log2_nd;
    cfg.log2_nr = 4'(log2_nr);
    cfg.log2_nd = 4'(log2_nd);
    cfg.cfar_type_d = cfar_type_e'(arg("type_d", 0));
    cfg.cfar_type_r = cfar_type_e'(arg("type_r", 0));
    cfg.train_d = 5'(arg("train_d", 8));
    cfg.guard_d = 4'(arg("guard_d", 2));
    cfg.train_r = 4'(arg("train_r", 4));
    cfg.guard_r = 3'(arg("guard_r", 2));
    cfg.rank_d = 6'(arg("rank_d", 0));
    cfg.rank_r = 5'(arg("rank_r", 0));
    cfg.cfar_scale_d = 16'(arg("scale_d", 16'h3000));
    cfg.cfar_scale_r = 16'(arg("scale_r", 16'h3000));
    cfg.det_limit = DET_W'(arg("limit", 1024));
    start_ctx = CTX_W'(arg("ctx", 1));
    for (int i = 0; i < NCTX; i++) ctx_cfg[i] = '0;
    ctx_cfg[start_ctx] = cfg;
    gap_pct = arg("gap", 0);
    stall_pct = arg("stall", 0);
    disrupt = arg("disrupt", 0);
    disrupt_at = arg("disrupt_at", 1000);
    seed = arg("seed", 1);
    if (!$value$plusargs("in=%s", in_path)) $fatal(1, "no +in file");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out file");
    $readmemh(in_path, power_mem, 0, nr * nd - 1);
  endtask

  // ==========================================================================
  // Input driver
  // ==========================================================================

  int sent;
  int next_index;
  bit feeding;

  assign next_index = sent + ((pw_valid && pw_ready) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_n || !feeding) begin
      pw_valid <= 1'b0;
      if (!feeding) sent <= 0;
    end else begin
      if (pw_valid && pw_ready) sent <= sent + 1;
      if (!pw_valid || pw_ready) begin
        if (next_index < nr * nd && ($urandom_range(99) >= 32'(gap_pct))) begin
          pw_valid <= 1'b1;
          pw.power <= power_mem[next_index];
          pw.rbin  <= 11'(next_index / nd);
          pw.dbin  <= 9'(next_index % nd);
          pw.eor   <= (next_index % nd) == nd - 1;
          pw.eof   <= next_index == nr * nd - 1;
          pw.ctx   <= start_ctx;
        end else begin
          pw_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  int out_file;
  int frames_done;

  always_ff @(posedge clk) begin
    if (!rst_n) det_ready <= 1'b0;
    else det_ready <= $urandom_range(99) >= 32'(stall_pct);
  end

  always_ff @(posedge clk) begin
    if (rst_n && det_valid && det_ready) begin
      if (det.ctx != start_ctx) $display("ERROR entry %0d carries context %0d", det.index, det.ctx);
      if (det.eof) begin
        $fdisplay(out_file, "eof %0d %0d %0d", det.index, det_total, det_overflow);
        frames_done <= frames_done + 1;
      end else begin
        $fdisplay(out_file, "det %0d %0d %0d %0d %0d", det.index, det.rbin, det.dbin, det.power,
                  det.noise);
      end
    end
  end

  // ==========================================================================
  // Handshakes around reset
  // ==========================================================================

  // Both handshakes come from state only, so the first reset cycle can still
  // show the state from before reset. They are closed from the second reset
  // cycle on and in the first cycle after reset.
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges <= reset_edges + 1;
      if (reset_edges > 0 && (pw_ready || det_valid)) begin
        $display("ERROR handshake open from the second reset cycle on");
        errors++;
      end
    end else begin
      reset_edges <= 0;
      if (reset_edges > 0 && (pw_ready || det_valid)) begin
        $display("ERROR handshake open in the first cycle after reset");
        errors++;
      end
    end
  end

  // ==========================================================================
  // Sweep engine use
  // ==========================================================================

  // Sweeps of real rows are counted. Idle cycles count from the first sweep
  // start to the start of the last row.
  int sweeps_started;
  int idle_cycles;

  // A netlist keeps none of the sequencer names, so the watch is left out
`ifndef KR_GLS
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sweeps_started <= 0;
      idle_cycles <= 0;
    end else begin
      if (u_dut.u_line.sweep_start && u_dut.u_line.next_row_r >= 12'(u_dut.extent_r)) begin
        sweeps_started <= sweeps_started + 1;
      end
      if (!u_dut.u_line.sweep_active_r && u_dut.u_line.next_row_r != '0 &&
          32'(u_dut.u_line.next_row_r) < nr + 32'(u_dut.extent_r)) begin
        idle_cycles <= idle_cycles + 1;
      end
    end
  end
`endif

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic run_frame(input bit allow_disrupt);
    int cycles;
    int frames_before;
    frames_before = frames_done;
    if (out_file != 0) $fclose(out_file);
    out_file = $fopen(out_path, "w");
    start <= 1'b1;
    feeding = 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cycles = 0;
    while (frames_done == frames_before && cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
      if (allow_disrupt && disrupt != 0 && cycles == disrupt_at) return;
    end
    if (frames_done == frames_before) begin
      $display("ERROR timeout after %0d cycles, %0d words sent", cycles, sent);
      errors++;
    end
    @(posedge clk);
    if (!idle) begin
      $display("ERROR unit not idle after the eof entry");
      errors++;
    end
    $display("frame done in %0d cycles", cycles);
`ifdef KR_GLS
    $display("sweeps: not observed");
`else
    $display("sweeps: %0d started, %0d idle cycles", sweeps_started, idle_cycles);
`endif
  endtask

  initial begin
    errors = 0;
    out_file = 0;
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    feeding = 1'b0;
    setup();
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Disrupted frame first, then a full frame from the first cycle after
    if (disrupt != 0) begin
      run_frame(1'b1);
      if (disrupt == 1) begin
        rst_n <= 1'b0;
        feeding = 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        abort <= 1'b1;
        feeding = 1'b0;
        @(posedge clk);
        abort <= 1'b0;
        @(posedge clk);
        if (!idle || det_valid) begin
          $display("ERROR unit busy after abort");
          errors++;
        end
      end
    end
    run_frame(1'b0);
    $fclose(out_file);
    if (errors == 0) $display("TB OK");
    else $display("TB FAILED with %0d errors", errors);
    $finish;
  end

endmodule
