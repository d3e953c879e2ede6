// ============================================================================
// tb_kr_fft_sdf.sv : stimulus-file testbench of the SDF FFT core
// ============================================================================

module tb_kr_fft_sdf;
  import kr_pkg::*;

  localparam int USER_W = 8;
  localparam int BIN_W = 11;
  localparam int CH_W = 6;

  // ==========================================================================
  // Clock, reset and knobs
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   in_gap_pct;
  int   out_stall_pct;
  int   use_dfft;
  int   seed;

  always #5 clk = !clk;

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic [3:0] log2_n;
  logic [2:0] log2_ch;
  logic in_valid;
  logic signed [FFT_W-1:0] in_re;
  logic signed [FFT_W-1:0] in_im;
  logic [USER_W-1:0] in_user;
  logic out_ready;

  logic range_ready;
  logic range_valid;
  logic signed [FFT_W-1:0] range_re;
  logic signed [FFT_W-1:0] range_im;
  logic [10:0] range_bin;
  logic [2:0] range_ch;
  logic [USER_W-1:0] range_user;

  logic doppler_ready;
  logic doppler_valid;
  logic signed [FFT_W-1:0] doppler_re;
  logic signed [FFT_W-1:0] doppler_im;
  logic [8:0] doppler_bin;
  logic [5:0] doppler_ch;
  logic [USER_W-1:0] doppler_user;

  kr_fft_sdf #(
      .LOG2_N_MAX (11),
      .LOG2_CH_MAX(3),
      .LOG2_TOTAL (14),
      .UNSCALED   (3),
      .USER_W     (USER_W)
  ) u_range (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_log2_n (use_dfft != 0 ? 4'd7 : log2_n),
      .i_log2_ch(use_dfft != 0 ? 3'd3 : log2_ch),
      .i_valid  (in_valid && (use_dfft == 0)),
      .o_ready  (range_ready),
      .i_re     (in_re),
      .i_im     (in_im),
      .i_user   (in_user),
      .o_valid  (range_valid),
      .i_ready  (out_ready),
      .o_re     (range_re),
      .o_im     (range_im),
      .o_bin    (range_bin),
      .o_ch     (range_ch),
      .o_user   (range_user)
  );

  kr_fft_sdf #(
      .LOG2_N_MAX (9),
      .LOG2_CH_MAX(6),
      .LOG2_TOTAL (14),
      .UNSCALED   (1),
      .USER_W     (USER_W)
  ) u_doppler (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_log2_n (use_dfft != 0 ? log2_n : 4'd5),
      .i_log2_ch(use_dfft != 0 ? log2_ch : 3'd5),
      .i_valid  (in_valid && (use_dfft != 0)),
      .o_ready  (doppler_ready),
      .i_re     (in_re),
      .i_im     (in_im),
      .i_user   (in_user),
      .o_valid  (doppler_valid),
      .i_ready  (out_ready),
      .o_re     (doppler_re),
      .o_im     (doppler_im),
      .o_bin    (doppler_bin),
      .o_ch     (doppler_ch),
      .o_user   (doppler_user)
  );

  logic                     dut_ready;
  logic                     dut_valid;
  logic signed [ FFT_W-1:0] dut_re;
  logic signed [ FFT_W-1:0] dut_im;
  logic        [ BIN_W-1:0] dut_bin;
  logic        [  CH_W-1:0] dut_ch;
  logic        [USER_W-1:0] dut_user;

  assign dut_ready = use_dfft != 0 ? doppler_ready : range_ready;
  assign dut_valid = use_dfft != 0 ? doppler_valid : range_valid;
  assign dut_re    = use_dfft != 0 ? doppler_re : range_re;
  assign dut_im    = use_dfft != 0 ? doppler_im : range_im;
  assign dut_bin   = use_dfft != 0 ? BIN_W'(doppler_bin) : range_bin;
  assign dut_ch    = use_dfft != 0 ? doppler_ch : CH_W'(range_ch);
  assign dut_user  = use_dfft != 0 ? doppler_user : range_user;

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  int out_file;
  int out_count;

  always @(posedge clk) begin
    if (rst_n) begin
      out_ready <= ($urandom_range(99) >= out_stall_pct);
      if (dut_valid && out_ready) begin
        $fdisplay(out_file, "O %0d %0d %0d %0d %0d", dut_re, dut_im, dut_bin, dut_ch, dut_user);
        out_count <= out_count + 1;
      end
    end else begin
      out_ready <= 1'b0;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Inputs change on the falling edge, so ready is stable when it is checked
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    in_valid = 1'b0;
    rst_n    = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    $fdisplay(out_file, "R");
  endtask

  task automatic send(input int re, input int im, input int user);
    while ($urandom_range(
        99
    ) < in_gap_pct) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_re    = FFT_W'(re);
    in_im    = FFT_W'(im);
    in_user  = USER_W'(user);
    in_valid = 1'b1;
    #1;
    while (!dut_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  initial begin
    string in_name;
    string out_name;
    string command;
    int in_file;
    int re;
    int im;
    int user;
    int n;
    int c;
    int idle;

    if (!$value$plusargs("in=%s", in_name)) in_name = "stimulus.txt";
    if (!$value$plusargs("out=%s", out_name)) out_name = "response.txt";
    if (!$value$plusargs("gap=%d", in_gap_pct)) in_gap_pct = 0;
    if (!$value$plusargs("stall=%d", out_stall_pct)) out_stall_pct = 0;
    if (!$value$plusargs("dfft=%d", use_dfft)) use_dfft = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    in_file   = $fopen(in_name, "r");
    out_file  = $fopen(out_name, "w");
    out_count = 0;
    in_valid  = 1'b0;
    in_re     = '0;
    in_im     = '0;
    in_user   = '0;
    log2_n    = use_dfft != 0 ? 4'd5 : 4'd7;
    log2_ch   = use_dfft != 0 ? 3'd5 : 3'd3;
    apply_reset(4);

    while ($fscanf(
        in_file, "%s", command
    ) == 1) begin
      if (command == "S") begin
        void'($fscanf(in_file, "%d %d", n, c));
        log2_n  = 4'(n);
        log2_ch = 3'(c);
      end else if (command == "D") begin
        void'($fscanf(in_file, "%d %d %d", re, im, user));
        send(re, im, user);
      end else if (command == "R") begin
        apply_reset(3);
      end
    end

    // Let the pipeline drain
    idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      idle = (dut_valid && out_ready) ? 0 : idle + 1;
    end
    $fclose(out_file);
    $display("DONE outputs=%0d", out_count);
    $finish;
  end

endmodule
