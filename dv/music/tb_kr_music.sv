// ============================================================================
// tb_kr_music.sv : kr_music testbench with file stimulus
// ============================================================================

module tb_kr_music;
  import kr_pkg::*;
  import kr_refine_pkg::*;

  // ==========================================================================
  // Clock, reset and options
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #2 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int                  gap_pct = 20;
  int                  stall_pct = 40;
  int                  reset_at = 0;
  int                  max_cycles = 4000000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                flush;
  logic         [ 2:0] log2_naz;
  logic         [ 3:0] log2_nd;
  logic         [15:0] order_thresh;
  logic         [15:0] music_step;
  logic                steer_bank;
  logic                ram_wr_valid;
  cfg_ram_wr_t         ram_wr;
  logic                idle;
  logic                eig_valid;
  logic                eig_ready;
  jac_out_t            eig;
  logic                meta_valid;
  logic                meta_ready;
  refine_meta_t        meta;
  logic                rec_valid;
  logic                rec_ready;
  pc_item_t            rec;

  kr_music u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_ctx         (2'd1),
      .i_log2_naz    (log2_naz),
      .i_log2_nd     (log2_nd),
      .i_order_thresh(order_thresh),
      .i_music_step  (music_step),
      .i_steer_bank  (steer_bank),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .o_idle        (idle),
      .i_eig_valid   (eig_valid),
      .o_eig_ready   (eig_ready),
      .i_eig         (eig),
      .i_meta_valid  (meta_valid),
      .o_meta_ready  (meta_ready),
      .i_meta        (meta),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec)
  );

  // ==========================================================================
  // Record sink
  // ==========================================================================

  int out_file;
  int current_case;
  int records_left;
  int case_start;
  int case_cycles;

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(99) >= stall_pct);
    if (rst_n && rec_valid && rec_ready) begin
      $fdisplay(out_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", current_case,
                rec.rec.range, rec.rec.doppler, rec.rec.azimuth, rec.rec.elevation, rec.rec.snr,
                rec.rec.flags, rec.rec.det_index, rec.rec.src_index, rec.rec.num_src, rec.ctx);
    end
    if (rst_n && meta_ready) begin
      meta_valid <= 1'b0;
      case_cycles = cycle - case_start;
      $fdisplay(out_file, "D %0d %0d", current_case, case_cycles);
    end
  end

  // ==========================================================================
  // Source
  // ==========================================================================

  int in_file;
  int count;
  int words;
  int bank;
  int addr;
  int data;
  int cfg[11];
  int beat[5];
  int case_index;
  int saved_pos;
  bit did_reset;

  task automatic send_case(output bit was_reset);
    was_reset = 1'b0;
    for (int k = 0; k < 272; k++) begin
      count = $fscanf(in_file, "%d %d %d %d %d\n", beat[0], beat[1], beat[2], beat[3], beat[4]);
      if (was_reset) continue;
      @(negedge clk);
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      eig_valid  = 1'b1;
      eig.value  = JFLOAT_W'(beat[0]);
      eig.is_vec = beat[1][0];
      eig.row    = 4'(beat[2]);
      eig.col    = 4'(beat[3]);
      eig.last   = beat[4][0];
      eig.tag    = 16'(case_index);
      forever begin
        // The beat stays offered in the first reset cycle, as from a sender
        // whose valid clears at the first reset edge, and is not a transfer
        if (reset_at != 0 && cycle >= reset_at) begin
          rst_n = 1'b0;
          @(negedge clk);
          eig_valid = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          $fdisplay(out_file, "X %0d", case_index);
          reset_at  = 0;
          was_reset = 1'b1;
          break;
        end
        if (eig_ready) begin
          @(posedge clk);
          break;
        end
        @(negedge clk);
      end
      eig_valid <= 1'b0;
    end
  endtask

  initial begin
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("reset_at=%d", reset_at));
    in_file = $fopen("stimulus.txt", "r");
    out_file = $fopen("got.txt", "w");
    flush = 1'b0;
    eig_valid = 1'b0;
    eig = '0;
    meta_valid = 1'b0;
    meta = '0;
    ram_wr_valid = 1'b0;
    ram_wr = '0;
    rec_ready = 1'b0;
    log2_naz = 3'd5;
    log2_nd = 4'd6;
    order_thresh = '0;
    music_step = 16'd1;
    steer_bank = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Steering tables through the load bus
    count = $fscanf(in_file, "T %d\n", words);
    for (int k = 0; k < words; k++) begin
      count = $fscanf(in_file, "%d %d %d\n", bank, addr, data);
      @(negedge clk);
      ram_wr_valid = 1'b1;
      ram_wr.ram   = RAM_STEER;
      ram_wr.bank  = bank[0];
      ram_wr.addr  = CFG_RAM_ADDR_W'(addr);
      ram_wr.data  = 32'(data);
    end
    @(negedge clk);
    ram_wr_valid = 1'b0;

    case_index   = 0;
    while ($fscanf(
        in_file,
        "C %d %d %d %d %d %d %d %d %d %d %d\n",
        cfg[0],
        cfg[1],
        cfg[2],
        cfg[3],
        cfg[4],
        cfg[5],
        cfg[6],
        cfg[7],
        cfg[8],
        cfg[9],
        cfg[10]
    ) == 11) begin
      saved_pos = $ftell(in_file);
      do begin
        while (!idle || meta_valid) @(negedge clk);
        @(negedge clk);
        log2_naz     = 3'(cfg[0]);
        music_step   = 16'(cfg[1]);
        order_thresh = 16'(cfg[2]);
        steer_bank   = cfg[3][0];
        meta.seq     = SEQ_W'(case_index);
        meta.az_fft  = 16'(cfg[4]);
        meta.el_fft  = 16'(cfg[5]);
        meta.snr     = 16'(cfg[6]);
        meta.rbin    = 11'(cfg[7]);
        meta.dbin    = 9'(cfg[8]);
        meta.index   = DET_W'(cfg[9]);
        log2_nd      = 4'(cfg[10]);
        meta_valid   = 1'b1;
        current_case = case_index;
        case_start   = cycle;
        send_case(did_reset);
        if (did_reset) begin
          meta_valid = 1'b0;
          void'($fseek(in_file, saved_pos, 0));
        end
      end while (did_reset);
      case_index++;
    end
    while (!idle || meta_valid) @(negedge clk);
    repeat (20) @(posedge clk);
    $fclose(out_file);
    $display("DONE %0d cases in %0d cycles", case_index, cycle);
    $finish;
  end

  initial begin
    #(4 * max_cycles);
    $display("FAIL timeout");
    $finish;
  end

endmodule
