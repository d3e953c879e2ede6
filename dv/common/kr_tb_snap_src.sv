// ============================================================================
// kr_tb_snap_src.sv : frame control, detections and calibration for kr_snap
// ============================================================================

module kr_tb_snap_src
  import kr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  int                      i_cycle,
    input  int                      i_stall_pct,
    input  int                      i_nr_used,
    output logic                    o_start,
    output logic        [CTX_W-1:0] o_start_ctx,
    output logic                    o_abort,
    input  logic                    i_idle,
    output logic                    o_ram_wr_valid,
    output cfg_ram_wr_t             o_ram_wr,
    output logic                    o_det_valid,
    input  logic                    i_det_ready,
    output det_t                    o_det,
    output logic        [     11:0] o_commit_rbins
);

  // ==========================================================================
  // Vectors
  // ==========================================================================

  logic [31:0] cal_words        [768];
  det_t        dets             [  $];
  int          det_next = 0;
  logic        source_on = 1'b0;
  int          errors = 0;

  initial begin
    o_start        = 1'b0;
    o_start_ctx    = '0;
    o_abort        = 1'b0;
    o_ram_wr_valid = 1'b0;
    o_ram_wr       = '0;
  end

  // Lines of "rbin dbin index power noise eof", power and noise in hex
  task automatic load(input string det_path, input string cal_path);
    int fd;
    int v[$];
    det_t entry;

    $readmemh(cal_path, cal_words);
    fd = $fopen(det_path, "r");
    while (kr_tb_pkg::read_fields(
        fd, "dddhhd", v
    )) begin
      entry       = '0;
      entry.rbin  = 11'(v[0]);
      entry.dbin  = 9'(v[1]);
      entry.index = DET_W'(v[2]);
      entry.power = 32'(v[3]);
      entry.noise = 32'(v[4]);
      entry.eof   = v[5][0];
      dets.push_back(entry);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Detection source
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n || !source_on) begin
      o_det_valid <= 1'b0;
    end else if (!o_det_valid || i_det_ready) begin
      if (o_det_valid && i_det_ready) det_next++;
      if (det_next < dets.size() && ($urandom_range(99) >= i_stall_pct)) begin
        o_det_valid <= 1'b1;
        o_det       <= dets[det_next];
        o_det.ctx   <= o_start_ctx;
      end else begin
        o_det_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Committed range blocks
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n || !source_on) begin
      o_commit_rbins <= '0;
    end else if ((i_cycle % 25) == 0 && o_commit_rbins < 12'(i_nr_used)) begin
      o_commit_rbins <= o_commit_rbins + 12'd1;
    end
  end

  // ==========================================================================
  // Frame control
  // ==========================================================================

  task automatic start_frame(input int ctx);
    @(posedge i_clk);
    o_start     <= 1'b1;
    o_start_ctx <= CTX_W'(ctx);
    @(posedge i_clk);
    o_start   <= 1'b0;
    source_on <= 1'b1;
  endtask

  // The next frame starts again from the first detection
  task automatic abort_frame(input int limit);
    @(posedge i_clk);
    o_abort   <= 1'b1;
    source_on <= 1'b0;
    @(posedge i_clk);
    o_abort <= 1'b0;
    wait_idle(limit);
    det_next = 0;
  endtask

  task automatic stop_frame(input int limit);
    source_on <= 1'b0;
    wait_idle(limit);
  endtask

  task automatic wait_idle(input int limit);
    int count;
    count = 0;
    while (!i_idle && count < limit) begin
      @(posedge i_clk);
      count++;
    end
    if (!i_idle) begin
      $display("ERROR unit not idle after %0d cycles", limit);
      errors++;
    end
  endtask

  // ==========================================================================
  // Calibration RAM writes
  // ==========================================================================

  task automatic load_cal();
    for (int bank = 0; bank < 2; bank++) begin
      for (int word = 0; word < 384; word++) begin
        @(posedge i_clk);
        o_ram_wr_valid <= 1'b1;
        o_ram_wr.ram   <= RAM_CAL;
        o_ram_wr.bank  <= bank[0];
        o_ram_wr.addr  <= CFG_RAM_ADDR_W'(word);
        o_ram_wr.data  <= cal_words[bank*384+word];
      end
    end

    // Writes to other RAMs and past the end must not land in CAL
    @(posedge i_clk);
    o_ram_wr.ram  <= RAM_STEER;
    o_ram_wr.addr <= '0;
    o_ram_wr.data <= 32'hffff_ffff;
    @(posedge i_clk);
    o_ram_wr.ram  <= RAM_CAL;
    o_ram_wr.addr <= CFG_RAM_ADDR_W'(384);
    @(posedge i_clk);
    o_ram_wr_valid <= 1'b0;
  endtask

endmodule
