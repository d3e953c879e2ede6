// ============================================================================
// tb_kr_ingress.sv : kr_ingress testbench driven by a stimulus script
// ============================================================================

module tb_kr_ingress;

  import kr_pkg::*;

  localparam int NR_TB = 512;

  logic                                     clk;
  logic                                     rst_n;
  logic        [NPORT-1:0]                  tvalid;
  logic        [NPORT-1:0]                  tready;
  logic        [NPORT-1:0][AXIS_DATA_W-1:0] tdata;
  logic        [NPORT-1:0][AXIS_USER_W-1:0] tuser;
  frame_cfg_t  [ NCTX-1:0]                  ctx_cfg;
  logic                                     arm_valid;
  logic        [CTX_W-1:0]                  arm_ctx;
  logic                                     frame_start;
  logic        [CTX_W-1:0]                  frame_start_ctx;
  logic                                     acq_abort;
  logic        [CTX_W-1:0]                  acq_abort_ctx;
  logic                                     end_valid;
  logic        [CTX_W-1:0]                  end_ctx;
  input_err_e                               end_err;
  logic        [     12:0]                  end_chirp;
  logic        [     31:0]                  end_sat;
  logic        [     31:0]                  end_blank;
  logic                                     discard;
  logic                                     ram_wr_valid;
  cfg_ram_wr_t                              ram_wr;
  logic        [NPORT-1:0]                  smp_valid;
  logic        [NPORT-1:0]                  smp_ready;
  lane_smp_t   [NPORT-1:0]                  smp;

  kr_ingress u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_axis_tvalid        (tvalid),
      .o_axis_tready        (tready),
      .i_axis_tdata         (tdata),
      .i_axis_tuser         (tuser),
      .i_ctx_cfg            (ctx_cfg),
      .i_arm_valid          (arm_valid),
      .i_arm_ctx            (arm_ctx),
      .o_frame_start        (frame_start),
      .o_frame_start_ctx    (frame_start_ctx),
      .i_acq_abort          (acq_abort),
      .i_acq_abort_ctx      (acq_abort_ctx),
      .o_acq_end_valid      (end_valid),
      .o_acq_end_ctx        (end_ctx),
      .o_acq_end_err        (end_err),
      .o_acq_end_chirp      (end_chirp),
      .o_acq_end_sat_count  (end_sat),
      .o_acq_end_blank_count(end_blank),
      .o_discard_chirp      (discard),
      .i_ram_wr_valid       (ram_wr_valid),
      .i_ram_wr             (ram_wr),
      .o_smp_valid          (smp_valid),
      .i_smp_ready          (smp_ready),
      .o_smp                (smp)
  );

  // A netlist is synthesized at NR_MAX 512 and has no parameter to set
`ifndef KR_GLS
  defparam u_dut.NR_MAX = NR_TB;
`endif

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Settings and logs
  // ==========================================================================

  string  dir;
  int     ready_pct;
  int     settle;
  int     rearm;
  int     errors;
  int     out_file    [NPORT];
  int     event_file;
  longint cycle;
  longint quiet;
  longint idle_cycles;

  always @(posedge clk) begin
    cycle++;
    quiet       = (smp_valid != '0) ? 0 : quiet + 1;
    idle_cycles = (tvalid != '0) ? 0 : idle_cycles + 1;
  end

  // ==========================================================================
  // Chirp sources, arming and window
  // ==========================================================================

  kr_tb_ingress_driver u_driver (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rearm          (rearm != 0),
      .o_tvalid         (tvalid),
      .i_tready         (tready),
      .o_tdata          (tdata),
      .o_tuser          (tuser),
      .o_arm_valid      (arm_valid),
      .o_arm_ctx        (arm_ctx),
      .i_frame_start    (frame_start),
      .i_frame_start_ctx(frame_start_ctx),
      .o_ram_wr_valid   (ram_wr_valid),
      .o_ram_wr         (ram_wr)
  );

  // ==========================================================================
  // Sample sink with random back-pressure
  // ==========================================================================

  always @(posedge clk) begin
    for (int lane = 0; lane < NPORT; lane++) begin
      if (rst_n && smp_valid[lane] && smp_ready[lane]) begin
        lane_smp_t out;
        int        re;
        int        im;
        out = smp[lane];
        re  = int'(out.re);
        im  = int'(out.im);
        $fwrite(out_file[lane], "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", re, im, out.ch, out.tx,
                out.chirp, out.sop, out.eop, out.eof, out.ctx);
      end
      smp_ready[lane] <= ($urandom_range(99) < ready_pct);
    end
  end

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start) $fwrite(event_file, "S %0d\n", frame_start_ctx);
      if (end_valid) begin
        $fwrite(event_file, "E %0d %0d %0d %0d %0d\n", end_ctx, end_err, end_chirp, end_sat,
                end_blank);
      end
      if (discard) $fwrite(event_file, "D\n");
    end
  end

  // ==========================================================================
  // Script
  // ==========================================================================

  task automatic wait_settled();
    while (!u_driver.idle()) @(posedge clk);
    while (idle_cycles < settle || quiet < 64) @(posedge clk);
  endtask

  task automatic pulse_reset();
    u_driver.disarm();
    rst_n <= 1'b0;
    @(posedge clk);
    $fwrite(event_file, "R\n");
    $fwrite(out_file[0], "R\n");
    $fwrite(out_file[1], "R\n");
    repeat (8) begin
      @(posedge clk);
      if (tready != '0) begin
        $display("ERROR TREADY high in reset");
        errors++;
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    #0;
    if (tready != '1) begin
      $display("ERROR TREADY low in the first cycle after reset");
      errors++;
    end
  endtask

  task automatic run_script();
    int    file;
    string kind;
    int    arg;

    file = $fopen({dir, "/script.txt"}, "r");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "B") begin
        u_driver.push_beat(file);
      end else if (kind == "ARM") begin
        void'($fscanf(file, "%d\n", arg));
        wait_settled();
        u_driver.arm(arg);
      end else if (kind == "ABORT") begin
        void'($fscanf(file, "%d\n", arg));
        wait_settled();
        acq_abort     <= 1'b1;
        acq_abort_ctx <= CTX_W'(arg);
        @(posedge clk);
        acq_abort <= 1'b0;
      end else if (kind == "RESET") begin
        wait_settled();
        pulse_reset();
      end else if (kind == "TRAFFIC_RESET") begin
        while (!u_driver.g_src[0].u_src.idle()) @(posedge clk);
        pulse_reset();
      end else if (kind == "SETTLE") begin
        wait_settled();
      end
    end
    $fclose(file);
  endtask

  task automatic load_config();
    int file;
    int ctx;
    int log2_nr;
    int log2_nd;
    int num_tx;
    int bank;
    int shift;
    int frame_gap;
    int timeout;
    int thresh;
    int taper;

    file = $fopen({dir, "/cfg.txt"}, "r");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d\n",
        ctx,
        log2_nr,
        log2_nd,
        num_tx,
        bank,
        shift,
        frame_gap,
        timeout,
        thresh,
        taper
    ) == 10) begin
      ctx_cfg[ctx].log2_nr       = 4'(log2_nr);
      ctx_cfg[ctx].log2_nd       = 4'(log2_nd);
      ctx_cfg[ctx].num_tx        = 4'(num_tx);
      ctx_cfg[ctx].rwin_bank     = bank[0];
      ctx_cfg[ctx].dc_shift      = 4'(shift);
      ctx_cfg[ctx].frame_gap     = 16'(frame_gap);
      ctx_cfg[ctx].chirp_timeout = 24'(timeout);
      ctx_cfg[ctx].intf_thresh   = 16'(thresh);
      ctx_cfg[ctx].intf_taper    = 8'(taper);
    end
    $fclose(file);
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("settle=%d", settle)) settle = 600;
    if (!$value$plusargs("rearm=%d", rearm)) rearm = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors        = 0;
    cycle         = 0;
    quiet         = 0;
    idle_cycles   = 0;
    ctx_cfg       = '0;
    acq_abort     = 1'b0;
    acq_abort_ctx = '0;
    smp_ready     = '0;
    out_file[0]   = $fopen({dir, "/out0.txt"}, "w");
    out_file[1]   = $fopen({dir, "/out1.txt"}, "w");
    event_file    = $fopen({dir, "/events.txt"}, "w");
    load_config();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    u_driver.load_window({dir, "/rwin.txt"});
    run_script();
    wait_settled();
    repeat (100) @(posedge clk);

    $fclose(out_file[0]);
    $fclose(out_file[1]);
    $fclose(event_file);
    $display("tb_kr_ingress: %0d cycles, %0d and %0d beats, %0d and %0d stall cycles, %0d errors",
             cycle, u_driver.g_src[0].u_src.sent, u_driver.g_src[1].u_src.sent,
             u_driver.g_src[0].u_src.stall_cycles, u_driver.g_src[1].u_src.stall_cycles, errors);
    if (errors == 0) $display("SIM-OK");
    $finish;
  end

endmodule
