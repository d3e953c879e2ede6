// ============================================================================
// tb_kr_refine.sv : kr_refine testbench with the solver inside
// ============================================================================

module tb_kr_refine;
  import kr_pkg::*;

  // ==========================================================================
  // Clock, reset and options
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #2 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  localparam int MAX_REQ = 600;
  localparam int MAX_BEATS = 96;
  localparam int MAX_PC = 64;
  localparam int UCODE_WORDS = 512;
  localparam int STEER_WORDS = 8192;

  int                      gap_pct = 10;
  int                      stall_pct = 30;
  int                      abort_at = 0;
  int                      reset_at = 0;
  int                      max_cycles = 60000000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  frame_cfg_t  [ NCTX-1:0] ctx_cfg;
  logic                    start;
  logic        [CTX_W-1:0] start_ctx;
  logic                    abort;
  logic                    idle;
  logic                    ram_wr_valid;
  cfg_ram_wr_t             ram_wr;
  logic                    ref_valid;
  logic                    ref_ready;
  refine_smp_t             ref_beat;
  logic                    pc_in_valid;
  logic                    pc_in_ready;
  pc_item_t                pc_in;
  logic                    pc_valid;
  logic                    pc_ready;
  pc_item_t                pc;

  kr_refine u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (start),
      .i_start_ctx   (start_ctx),
      .i_abort       (abort),
      .o_idle        (idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .i_ref_valid   (ref_valid),
      .o_ref_ready   (ref_ready),
      .i_ref         (ref_beat),
      .i_pc_valid    (pc_in_valid),
      .o_pc_ready    (pc_in_ready),
      .i_pc          (pc_in),
      .o_pc_valid    (pc_valid),
      .i_pc_ready    (pc_ready),
      .o_pc          (pc)
  );

  // ==========================================================================
  // Output log
  // ==========================================================================

  int out_file;

  always @(posedge clk) begin
    pc_ready <= ($urandom_range(99) >= stall_pct);
    if (rst_n && pc_valid && pc_ready) begin
      $fdisplay(out_file, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, pc.eof,
                pc.rec.range, pc.rec.doppler, pc.rec.azimuth, pc.rec.elevation, pc.rec.snr,
                pc.rec.flags, pc.rec.det_index, pc.rec.src_index, pc.rec.num_src, pc.ctx);
    end
  end

  // ==========================================================================
  // Frame contents
  // ==========================================================================

  int           in_file;
  int           count;
  int           frame_cfg     [          5];
  int           num_req;
  int           num_pc;
  int           req_head      [    MAX_REQ] [        7];
  int           req_re        [    MAX_REQ] [MAX_BEATS];
  int           req_im        [    MAX_REQ] [MAX_BEATS];
  int           pc_fields     [     MAX_PC] [        9];
  logic  [31:0] ucode         [UCODE_WORDS];
  logic  [17:0] steer16       [STEER_WORDS];
  logic  [17:0] steer8        [STEER_WORDS];
  string        path;
  bit           requests_done;
  bit           interrupted;
  int           frame_index;

  task automatic read_frame();
    for (int q = 0; q < num_req; q++) begin
      count = $fscanf(
          in_file,
          "Q %d %d %d %d %d %d %d\n",
          req_head[q][0],
          req_head[q][1],
          req_head[q][2],
          req_head[q][3],
          req_head[q][4],
          req_head[q][5],
          req_head[q][6]
      );
      for (int k = 0; k < req_head[q][6]; k++) begin
        count = $fscanf(in_file, "%d %d\n", req_re[q][k], req_im[q][k]);
      end
    end
    for (int p = 0; p < num_pc; p++) begin
      count = $fscanf(
          in_file,
          "P %d %d %d %d %d %d %d %d %d\n",
          pc_fields[p][0],
          pc_fields[p][1],
          pc_fields[p][2],
          pc_fields[p][3],
          pc_fields[p][4],
          pc_fields[p][5],
          pc_fields[p][6],
          pc_fields[p][7],
          pc_fields[p][8]
      );
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic send_requests();
    int m;
    m = (frame_cfg[0] >= 5) ? 32 : (1 << frame_cfg[0]);
    for (int q = 0; q < num_req; q++) begin
      for (int k = 0; k < req_head[q][6]; k++) begin
        @(negedge clk);
        while ($urandom_range(99) < gap_pct) @(negedge clk);
        ref_valid          = 1'b1;
        ref_beat           = '0;
        ref_beat.re        = 18'(req_re[q][k]);
        ref_beat.im        = 18'(req_im[q][k]);
        ref_beat.elem      = 5'(k % m);
        ref_beat.dop       = 2'(k / m);
        ref_beat.last      = (k == req_head[q][6] - 1);
        ref_beat.az_fft    = 16'(req_head[q][0]);
        ref_beat.el_fft    = 16'(req_head[q][1]);
        ref_beat.snr       = 16'(req_head[q][2]);
        ref_beat.det.rbin  = 11'(req_head[q][3]);
        ref_beat.det.dbin  = 9'(req_head[q][4]);
        ref_beat.det.index = DET_W'(req_head[q][5]);
        #1;
        while (!ref_ready || !rst_n) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        ref_valid <= 1'b0;
      end
    end
    requests_done = 1'b1;
  endtask

  task automatic send_pc_item(input int p, input bit eof);
    @(negedge clk);
    while ($urandom_range(99) < 3 * gap_pct) @(negedge clk);
    pc_in_valid = 1'b1;
    pc_in = '0;
    pc_in.eof = eof;
    pc_in.ctx = start_ctx;
    if (!eof) begin
      pc_in.rec.range     = 16'(pc_fields[p][0]);
      pc_in.rec.doppler   = 16'(pc_fields[p][1]);
      pc_in.rec.azimuth   = 16'(pc_fields[p][2]);
      pc_in.rec.elevation = 16'(pc_fields[p][3]);
      pc_in.rec.snr       = 16'(pc_fields[p][4]);
      pc_in.rec.flags     = 8'(pc_fields[p][5]);
      pc_in.rec.det_index = 10'(pc_fields[p][6]);
      pc_in.rec.src_index = 2'(pc_fields[p][7]);
      pc_in.rec.num_src   = 4'(pc_fields[p][8]);
    end
    // Ready depends on the payload, so it is sampled after the inputs settle.
    // A handshake in a reset cycle is not a transfer.
    #1;
    while (!pc_in_ready || !rst_n) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    pc_in_valid <= 1'b0;
  endtask

  task automatic send_pc_items();
    for (int p = 0; p < num_pc; p++) send_pc_item(p, 1'b0);
    while (!requests_done) @(negedge clk);
    send_pc_item(0, 1'b1);
  endtask

  task automatic watch_eof();
    forever begin
      @(posedge clk);
      if (rst_n && pc_valid && pc_ready && pc.eof) break;
    end
  endtask

  task automatic interrupt();
    forever begin
      @(negedge clk);
      if (abort_at != 0 && cycle >= abort_at) begin
        abort_at = 0;
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        $fdisplay(out_file, "A %0d", frame_index);
        break;
      end
      if (reset_at != 0 && cycle >= reset_at) begin
        reset_at = 0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        $fdisplay(out_file, "A %0d", frame_index);
        break;
      end
    end
    interrupted = 1'b1;
  endtask

  task automatic run_frame();
    do begin
      while (!idle) @(negedge clk);
      @(negedge clk);
      ctx_cfg[1].log2_naz     = 3'(frame_cfg[0]);
      ctx_cfg[1].dop_avg_en   = frame_cfg[1][0];
      ctx_cfg[1].order_thresh = 16'(frame_cfg[2]);
      ctx_cfg[1].music_step   = 16'(frame_cfg[3]);
      ctx_cfg[1].steer_bank   = (frame_cfg[0] >= 5) ? 1'b0 : 1'b1;
      start_ctx               = 2'd1;
      start                   = 1'b1;
      $fdisplay(out_file, "S %0d %0d", frame_index, cycle);
      @(negedge clk);
      start = 1'b0;
      requests_done = 1'b0;
      interrupted = 1'b0;
      fork
        begin
          fork
            send_requests();
            send_pc_items();
          join
          watch_eof();
        end
        interrupt();
      join_any
      disable fork;
      ref_valid   = 1'b0;
      pc_in_valid = 1'b0;
    end while (interrupted);
    $fdisplay(out_file, "E %0d %0d", frame_index, cycle);
  endtask

  initial begin
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("ucode=%s", path)) $fatal(1, "no +ucode");
    for (int k = 0; k < UCODE_WORDS; k++) ucode[k] = '0;
    $readmemh(path, ucode);
    $readmemh("steer16.hex", steer16);
    $readmemh("steer8.hex", steer8);
    in_file  = $fopen("frames.txt", "r");
    out_file = $fopen("got.txt", "w");
    ctx_cfg  = '0;
    for (int c = 0; c < NCTX; c++) begin
      ctx_cfg[c].log2_nd    = 4'd6;
      ctx_cfg[c].jac_iter   = 5'd22;
      ctx_cfg[c].jac_sweeps = 4'd6;
    end
    start = 1'b0;
    start_ctx = '0;
    abort = 1'b0;
    ram_wr_valid = 1'b0;
    ram_wr = '0;
    ref_valid = 1'b0;
    ref_beat = '0;
    pc_in_valid = 1'b0;
    pc_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Microcode and steering tables
    for (int k = 0; k < UCODE_WORDS; k++) begin
      @(negedge clk);
      ram_wr_valid = 1'b1;
      ram_wr = '{ram: RAM_UCODE, bank: 1'b0, addr: CFG_RAM_ADDR_W'(k), data: ucode[k]};
    end
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < STEER_WORDS; k++) begin
        @(negedge clk);
        ram_wr_valid = 1'b1;
        ram_wr = '{
            ram: RAM_STEER,
            bank: b[0],
            addr: CFG_RAM_ADDR_W'(k),
            data: 32'(b == 0 ? steer16[k] : steer8[k])
        };
      end
    end
    @(negedge clk);
    ram_wr_valid = 1'b0;

    frame_index  = 0;
    forever begin
      count = $fscanf(
          in_file,
          "F %d %d %d %d %d %d\n",
          frame_cfg[0],
          frame_cfg[1],
          frame_cfg[2],
          frame_cfg[3],
          num_req,
          num_pc
      );
      if (count != 6) break;
      read_frame();
      run_frame();
      frame_index++;
    end
    repeat (20) @(negedge clk);
    $fclose(out_file);
    $display("DONE %0d frames in %0d cycles", frame_index, cycle);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("FAIL timeout");
      $finish;
    end
  end

endmodule
