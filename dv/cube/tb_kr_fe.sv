// ============================================================================
// tb_kr_fe.sv : front-end chain testbench, ingress to cube memory
// ============================================================================

module tb_kr_fe;

  import kr_pkg::*;

  localparam int NR_TB = 128;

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
  logic                                     word_valid;
  logic                                     word_ready;
  rbin_word_t                               word;
  logic                                     wreq_valid;
  logic                                     wreq_ready;
  mem_req_t                                 wreq;
  logic                                     wdata_valid;
  logic                                     wdata_ready;
  mem_wdata_t                               wdata;
  logic                                     bresp_valid;
  mem_bresp_t                               bresp;
  logic                                     done_valid;
  logic        [CTX_W-1:0]                  done_ctx;
  logic        [     15:0]                  ecc_corr;
  logic        [     15:0]                  ecc_uncorr;

  // ==========================================================================
  // Front end
  // ==========================================================================

  kr_ingress #(
      .NR_MAX(NR_TB)
  ) u_ingress (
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
      .i_acq_abort          (1'b0),
      .i_acq_abort_ctx      ('0),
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

  kr_rfft #(
      .NR_MAX(NR_TB)
  ) u_rfft (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ctx_cfg   (ctx_cfg),
      .i_smp_valid (smp_valid),
      .o_smp_ready (smp_ready),
      .i_smp       (smp),
      .o_word_valid(word_valid),
      .i_word_ready(word_ready),
      .o_word      (word)
  );

  kr_cube u_cube (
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

  kr_tb_ingress_driver u_driver (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rearm          (1'b1),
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

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Settings and events
  // ==========================================================================

  string  dir;
  int     aw_pct;
  int     w_pct;
  int     bdelay_max;
  int     errors;
  int     event_file;
  int     ends;
  int     dones;
  longint cycle;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (frame_start) $fwrite(event_file, "S %0d\n", frame_start_ctx);
      if (end_valid) begin
        $fwrite(event_file, "E %0d %0d %0d %0d\n", end_ctx, end_err, end_chirp, end_sat);
        ends++;
      end
      if (done_valid) begin
        $fwrite(event_file, "A %0d\n", done_ctx);
        dones++;
      end
      if (discard) $fwrite(event_file, "D\n");
    end
  end

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  kr_tb_wr_mem u_mem (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .i_aw_pct     (aw_pct),
      .i_w_pct      (w_pct),
      .i_bdelay_max (bdelay_max),
      .i_wreq_valid (wreq_valid),
      .o_wreq_ready (wreq_ready),
      .i_wreq       (wreq),
      .i_wdata_valid(wdata_valid),
      .o_wdata_ready(wdata_ready),
      .i_wdata      (wdata),
      .o_bresp_valid(bresp_valid),
      .o_bresp      (bresp)
  );

  // ==========================================================================
  // Script and configuration
  // ==========================================================================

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
        u_driver.arm(arg);
      end
    end
    $fclose(file);
  endtask

  task automatic load_config();
    int file;
    int ctx;
    int value[11];

    file = $fopen({dir, "/cfg.txt"}, "r");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %h %h\n",
        ctx,
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8]
    ) == 10) begin
      ctx_cfg[ctx].log2_nr       = 4'(value[0]);
      ctx_cfg[ctx].log2_nd       = 4'(value[1]);
      ctx_cfg[ctx].num_tx        = 4'(value[2]);
      ctx_cfg[ctx].rwin_bank     = value[3][0];
      ctx_cfg[ctx].dc_shift      = 4'(value[4]);
      ctx_cfg[ctx].frame_gap     = 16'(value[5]);
      ctx_cfg[ctx].chirp_timeout = 24'(value[6]);
      ctx_cfg[ctx].cube_page     = PAGE_W'(value[7]);
      ctx_cfg[ctx].rexp_page     = PAGE_W'(value[8]);
    end
    $fclose(file);
    u_driver.load_window({dir, "/rwin.txt"});
  endtask

  initial begin
    int     seed;
    int     frames;
    longint limit;

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("aw_pct=%d", aw_pct)) aw_pct = 60;
    if (!$value$plusargs("w_pct=%d", w_pct)) w_pct = 70;
    if (!$value$plusargs("bdelay=%d", bdelay_max)) bdelay_max = 300;
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors     = 0;
    ends       = 0;
    dones      = 0;
    cycle      = 0;
    ctx_cfg    = '0;
    event_file = $fopen({dir, "/events.txt"}, "w");

    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_config();
    run_script();

    limit = 64'd20_000_000;
    while ((dones < frames || u_mem.responses.size() > 0) && cycle < limit) @(posedge clk);
    repeat (100) @(posedge clk);
    if (cycle >= limit) begin
      $display("ERROR timeout with %0d frames ended and %0d done", ends, dones);
      errors++;
    end

    u_mem.dump({dir, "/memory.txt"});
    $fclose(event_file);
    errors += u_mem.errors;
    $display("tb_kr_fe: %0d cycles, %0d frames ended, %0d done, %0d errors", cycle, ends, dones,
             errors);
    if (errors == 0) $display("SIM-OK");
    $finish;
  end

endmodule
