// ============================================================================
// tb_cube_pipe_sva.sv : cube address pipeline under its bound properties
// ============================================================================

module tb_cube_pipe_sva;
  import kr_pkg::*;
  import kr_cube_pkg::*;

  // ==========================================================================
  // Frame list
  // ==========================================================================

  // Each frame names its context, size, mantissa mode, the chirps sent before
  // eof and the word at which a reset cuts it (-1 for none). Every mode runs
  // at R 8 (Nd 32) and R 4 (Nd 512), and consecutive frames change mode.
  typedef struct {
    int         ctx;
    int         log2_nd;
    int         num_tx;
    cube_mant_e mant;
    int         chirps;
    int         reset_word;
  } frame_t;

  localparam int NUM_FRAMES = 9;

  frame_t frames[NUM_FRAMES] = '{
      '{0, 5, 1, MANT_12, 32, -1},
      '{1, 5, 2, MANT_8, 32, -1},
      '{2, 9, 1, MANT_12, 512, -1},
      '{3, 5, 3, MANT_16, 5, -1},
      '{0, 9, 1, MANT_8, 512, -1},
      '{1, 5, 2, MANT_16, 32, 1000},
      '{2, 9, 1, MANT_16, 512, -1},
      '{3, 5, 3, MANT_12, 32, -1},
      '{0, 5, 12, MANT_8, 32, -1}
  };

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  frame_cfg_t [NCTX-1:0] ctx_cfg;
  logic                  word_valid = 1'b0;
  logic                  word_ready;
  rbin_word_t            word;
  logic                  stage_push;
  stage_entry_t          stage_entry;
  logic    [AHEAD_W-1:0] stage_ahead;
  logic                  stage_ready = 1'b0;
  logic                  req_push;
  req_entry_t            req_entry;
  logic                  req_room = 1'b0;
  logic                  unused_stage;

  assign unused_stage = ^{stage_push, stage_entry, stage_ahead};

  always #1 clk = !clk;

  kr_cube_pipe dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ctx_cfg    (ctx_cfg),
      .i_word_valid (word_valid),
      .o_word_ready (word_ready),
      .i_word       (word),
      .o_stage_push (stage_push),
      .o_stage_entry(stage_entry),
      .o_stage_ahead(stage_ahead),
      .i_stage_ready(stage_ready),
      .o_req_push   (req_push),
      .o_req_entry  (req_entry),
      .i_req_ready  (1'b1),
      .i_req_room   (req_room)
  );

  // Random back-pressure
  always_ff @(posedge clk) begin
    stage_ready <= ($urandom_range(99) < 70);
    req_room    <= ($urandom_range(99) < 80);
  end

  // ==========================================================================
  // Beat scoreboard
  // ==========================================================================

  // Every request must lie in the open frame's exponent or cube region. The
  // requests covering each cube beat are counted, and the whole region is
  // checked when the frame's last request leaves. The bound properties track
  // one beat of a random choice, and this check covers the rest.
  longint unsigned cube_base;
  longint unsigned cube_beats;
  longint unsigned row_bytes;
  longint unsigned rexp_base;
  longint unsigned rexp_end;
  byte unsigned    beat_writes[];
  logic            frame_checked;
  int              row_requests = 0;
  int              cut_rows = 0;
  int              exp_requests = 0;
  int              frame_ends = 0;
  int              errors = 0;

  function automatic int mant_of(input cube_mant_e mant);
    return (mant == MANT_8) ? 8 : ((mant == MANT_12) ? 12 : 16);
  endfunction

  task automatic open_region(input frame_t frame);
    longint unsigned region_bytes;
    region_bytes = (longint'(1) << ctx_cfg[frame.ctx].log2_nr) * (longint'(1) << frame.log2_nd) *
        longint'(frame.num_tx) * longint'(4 * mant_of(frame.mant));
    cube_base = longint'(ctx_cfg[frame.ctx].cube_page) << 12;
    rexp_base = longint'(ctx_cfg[frame.ctx].rexp_page) << 12;
    rexp_end = rexp_base + region_bytes / longint'(mant_of(frame.mant)) * 2;
    cube_beats = region_bytes / 32;
    row_bytes = ((frame.log2_nd == LOG2_ND_MAX) ? 4 : 8) * 4 * mant_of(frame.mant);
    beat_writes = new[int'(cube_beats)];
    frame_checked = (frame.reset_word < 0) && (frame.chirps == (1 << frame.log2_nd));
  endtask

  always @(posedge clk) begin
    if (rst_n && req_push) begin
      longint unsigned first;
      longint unsigned last;
      first = longint'(req_entry.req.addr) >> 5;
      last  = first + longint'(req_entry.req.len);
      if ((last * 32) / 4096 != (first * 32) / 4096) begin
        $display("ERROR request at 0x%0h, %0d beats, crosses 4 KB", req_entry.req.addr,
                 req_entry.req.len + 1);
        errors++;
      end
      if ((first >= rexp_base / 32) && (last < rexp_end / 32)) begin
        exp_requests <= exp_requests + 1;
      end else if ((first >= cube_base / 32) && (last < cube_base / 32 + cube_beats)) begin
        row_requests <= row_requests + 1;
        if (((first * 32 - cube_base) % row_bytes) != 0) cut_rows <= cut_rows + 1;
        for (longint unsigned beat = first; beat <= last; beat++) begin
          beat_writes[beat-cube_base/32]++;
        end
      end else begin
        $display("ERROR request at 0x%0h, %0d beats, outside both regions", req_entry.req.addr,
                 req_entry.req.len + 1);
        errors++;
      end
      if (req_entry.eof) begin
        frame_ends <= frame_ends + 1;
        if (frame_checked) begin
          int missing;
          int repeated;
          missing  = 0;
          repeated = 0;
          foreach (beat_writes[beat]) begin
            if (beat_writes[beat] == 0) missing++;
            if (beat_writes[beat] > 1) repeated++;
          end
          if ((missing != 0) || (repeated != 0)) begin
            $display("ERROR frame end: %0d beats unwritten, %0d written twice", missing,
                     repeated);
            errors++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Context pages, 4 KB apart from each other's regions by far
  initial begin
    ctx_cfg = '0;
    for (int c = 0; c < NCTX; c++) begin
      ctx_cfg[c].log2_nr   = 4'd7;
      ctx_cfg[c].log2_nd   = 4'd5;
      ctx_cfg[c].num_tx    = 4'd1;
      ctx_cfg[c].cube_page = PAGE_W'(28'h0010000 + 28'h0001000 * c);
      ctx_cfg[c].rexp_page = PAGE_W'(28'h0080000 + 28'h0000100 * c);
    end
  end

  // One word per call, held until accepted
  task automatic send_word(input rbin_word_t next);
    word    = next;
    word.iq = {16{32'($urandom)}};
    while ($urandom_range(99) < 20) @(posedge clk);
    word_valid = 1'b1;
    do @(posedge clk); while (!word_ready);
    #0.1 word_valid = 1'b0;
  endtask

  // One frame, closed early by eof after its chirp count, or cut by a reset
  task automatic send_frame(input frame_t frame);
    int nr;
    int count;
    rbin_word_t next;
    nr    = 1 << ctx_cfg[frame.ctx].log2_nr;
    count = 0;
    for (int n = 0; n < frame.chirps; n++) begin
      for (int t = 0; t < frame.num_tx; t++) begin
        for (int r = 0; r < nr; r++) begin
          if (count == frame.reset_word) begin
            rst_n = 1'b0;
            repeat (3) @(posedge clk);
            #0.1 rst_n = 1'b1;
            return;
          end
          next       = '0;
          next.bin   = 11'(r);
          next.tx    = 4'(t);
          next.chirp = 9'(n);
          next.eop   = (r == nr - 1);
          next.eof   = (r == nr - 1) && (t == frame.num_tx - 1) && (n == frame.chirps - 1);
          next.ctx   = CTX_W'(frame.ctx);
          send_word(next);
          count++;
        end
      end
    end
  endtask

  // The context of a frame is set while no frame of it is in the pipeline,
  // because the pipeline reads it only at its frame's first word
  initial begin
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      ctx_cfg[frames[f].ctx].log2_nd   = 4'(frames[f].log2_nd);
      ctx_cfg[frames[f].ctx].num_tx    = 4'(frames[f].num_tx);
      ctx_cfg[frames[f].ctx].cube_mant = frames[f].mant;
      open_region(frames[f]);
      send_frame(frames[f]);
      if (frames[f].reset_word < 0) begin
        int ends;
        ends = frame_ends;
        for (int wait_cycles = 0; (wait_cycles < 1000) && (frame_ends == ends); wait_cycles++) begin
          @(posedge clk);
        end
      end
    end
    repeat (40) @(posedge clk);
    if (frame_ends != NUM_FRAMES - 1) begin
      $display("FAIL tb_cube_pipe_sva: %0d frame ends, %0d expected", frame_ends, NUM_FRAMES - 1);
      $fatal(1);
    end
    if ((errors != 0) || (cut_rows == 0)) begin
      $display("FAIL tb_cube_pipe_sva: %0d errors, %0d second pieces of cut rows", errors, cut_rows);
      $fatal(1);
    end
    $display("PASS tb_cube_pipe_sva: %0d frames, %0d cube and %0d exponent requests, %0d cut rows",
             frame_ends, row_requests, exp_requests, cut_rows);
    $finish;
  end

endmodule
