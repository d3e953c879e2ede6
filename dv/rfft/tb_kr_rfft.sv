// ============================================================================
// tb_kr_rfft.sv : stimulus-file testbench of the range FFT unit
// ============================================================================

module tb_kr_rfft;
  import kr_pkg::*;

  // ==========================================================================
  // Clock, reset and knobs
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   in_gap_pct;
  int   out_stall_pct;
  int   seed;

  always #5 clk = !clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  frame_cfg_t [ NCTX-1:0] ctx_cfg;
  logic       [NPORT-1:0] smp_valid;
  logic       [NPORT-1:0] smp_ready;
  lane_smp_t  [NPORT-1:0] smp;
  logic                   word_valid;
  logic                   word_ready;
  rbin_word_t             word;

  kr_rfft u_dut (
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

  // ==========================================================================
  // Stimulus memory
  // ==========================================================================

  // One entry per line: kind 0 sample, 1 idle cycles, 2 reset
  typedef struct {
    int kind;
    int value[NPORT][2];
    int ch;
    int tx;
    int chirp;
    int sop;
    int eop;
    int eof;
    int ctx;
  } entry_t;

  entry_t entries      [    $];
  int     out_file;
  int     out_count;
  int     lane_position[NPORT];

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  // Lane 0 time from a frame's last sample to the next frame's first. The
  // samples are timed where the lane takes them, behind its input register,
  // because that register accepts two samples while the lane is still busy.
  longint cycle;
  longint eof_cycle;

  // A netlist has no lane input to watch, so rfft_gap cannot run on one
`ifndef KR_GLS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_dut.g_lane[0].u_lane.take) begin
      if (u_dut.g_lane[0].u_lane.smp.eof) eof_cycle <= cycle;
      if (u_dut.g_lane[0].u_lane.smp.sop && u_dut.g_lane[0].u_lane.smp.chirp == 0) begin
        if (eof_cycle >= 0) $fwrite(out_file, "B %0d\n", cycle - eof_cycle);
        $fwrite(out_file, "S %0d\n", u_dut.g_lane[0].u_lane.smp.ctx);
      end
    end
  end
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      word_ready <= ($urandom_range(99) >= out_stall_pct);
      if (word_valid && word_ready) begin
        $fwrite(out_file, "W %0d %0d %0d %0d %0d %0d", word.bin, word.tx, word.chirp, word.eop,
                word.eof, word.ctx);
        for (int rx = 0; rx < NRX; rx++) begin
          logic signed [PACK_W-1:0] value_i;
          logic signed [PACK_W-1:0] value_q;
          value_i = word.iq[rx][PACK_W-1:0];
          value_q = word.iq[rx][2*PACK_W-1:PACK_W];
          $fwrite(out_file, " %0d %0d %0d", word.rexp[rx], value_i, value_q);
        end
        $fwrite(out_file, "\n");
        out_count <= out_count + 1;
      end
    end else begin
      word_ready <= 1'b0;
    end
  end

  // ==========================================================================
  // Lane drivers
  // ==========================================================================

  // Each lane runs on its own random gaps and stops at a reset entry
  task automatic drive_lane(input int port, input int first, output int stop);
    int index;
    index = first;
    while (index < entries.size() && entries[index].kind != 2) begin
      if (entries[index].kind == 1) begin
        smp_valid[port] = 1'b0;
        repeat (entries[index].value[0][0]) @(negedge clk);
      end else begin
        while ($urandom_range(
            99
        ) < in_gap_pct) begin
          smp_valid[port] = 1'b0;
          @(negedge clk);
        end
        smp[port].re    = RFFT_IN_W'(entries[index].value[port][0]);
        smp[port].im    = RFFT_IN_W'(entries[index].value[port][1]);
        smp[port].ch    = 3'(entries[index].ch);
        smp[port].tx    = 4'(entries[index].tx);
        smp[port].chirp = 9'(entries[index].chirp);
        smp[port].sop   = entries[index].sop[0];
        smp[port].eop   = entries[index].eop[0];
        smp[port].eof   = entries[index].eof[0];
        smp[port].ctx   = CTX_W'(entries[index].ctx);
        smp_valid[port] = 1'b1;
        #1;
        while (!smp_ready[port]) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        smp_valid[port] = 1'b0;
      end
      index++;
    end
    stop = index;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    smp_valid = '0;
    rst_n     = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    $fwrite(out_file, "R\n");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string in_name;
    string out_name;
    string command;
    int in_file;
    int ctx;
    int log2_nr;
    int mant_code;
    int first;
    int stop[NPORT];
    int idle;
    entry_t item;

    if (!$value$plusargs("in=%s", in_name)) in_name = "stimulus.txt";
    if (!$value$plusargs("out=%s", out_name)) out_name = "response.txt";
    if (!$value$plusargs("gap=%d", in_gap_pct)) in_gap_pct = 0;
    if (!$value$plusargs("stall=%d", out_stall_pct)) out_stall_pct = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    ctx_cfg = '0;
    for (int i = 0; i < NCTX; i++) ctx_cfg[i].log2_nr = 4'(LOG2_NR_MIN);
    in_file = $fopen(in_name, "r");
    while ($fscanf(
        in_file, "%s", command
    ) == 1) begin
      item = '{default: 0, value: '{default: 0}};
      if (command == "C") begin
        void'($fscanf(in_file, "%d %d %d", ctx, log2_nr, mant_code));
        ctx_cfg[ctx].log2_nr   = 4'(log2_nr);
        ctx_cfg[ctx].cube_mant = cube_mant_e'(mant_code);
      end else if (command == "G") begin
        item.kind = 1;
        void'($fscanf(in_file, "%d", item.value[0][0]));
        entries.push_back(item);
      end else if (command == "R") begin
        item.kind = 2;
        entries.push_back(item);
      end else if (command == "D") begin
        void'($fscanf(
            in_file,
            "%d %d %d %d %d %d %d %d %d %d %d",
            item.value[0][0],
            item.value[0][1],
            item.value[1][0],
            item.value[1][1],
            item.ch,
            item.tx,
            item.chirp,
            item.sop,
            item.eop,
            item.eof,
            item.ctx
        ));
        entries.push_back(item);
      end
    end
    $fclose(in_file);

    cycle     = 0;
    eof_cycle = -1;
    out_file  = $fopen(out_name, "w");
    out_count = 0;
    smp       = '0;
    smp_valid = '0;
    apply_reset(4);

    first = 0;
    while (first < entries.size()) begin
      fork
        drive_lane(0, first, stop[0]);
        drive_lane(1, first, stop[1]);
      join
      first = stop[0] + 1;
      if (stop[0] < entries.size()) begin
        repeat ($urandom_range(40)) @(negedge clk);
        apply_reset(3);
      end
    end

    idle = 0;
    while (idle < 20000) begin
      @(posedge clk);
      idle = (word_valid && word_ready) ? 0 : idle + 1;
    end
    $fclose(out_file);
    $display("DONE words=%0d", out_count);
    $finish;
  end

endmodule
