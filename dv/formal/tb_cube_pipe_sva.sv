// ============================================================================
// tb_cube_pipe_sva.sv : cube address pipeline under its bound properties
// ============================================================================

module tb_cube_pipe_sva;
  import kr_pkg::*;
  import kr_cube_pkg::*;

  localparam int NUM_FRAMES = 8;
  localparam int RESET_FRAME = 5;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  frame_cfg_t   [NCTX-1:0] ctx_cfg;
  logic                    word_valid = 1'b0;
  logic                    word_ready;
  rbin_word_t              word;
  logic                    stage_push;
  stage_entry_t            stage_entry;
  logic                    stage_ready = 1'b0;
  logic                    req_push;
  req_entry_t              req_entry;
  logic                    req_room = 1'b0;
  int                      row_requests = 0;
  int                      frame_ends = 0;
  logic                    unused_stage;

  assign unused_stage = ^{stage_push, stage_entry};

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

  always_ff @(posedge clk) begin
    if (req_push && !req_entry.eof && (req_entry.req.len != BURST_LEN_W'(1))) begin
      row_requests <= row_requests + 1;
    end
    if (req_push && req_entry.eof) frame_ends <= frame_ends + 1;
  end

  // Frame sizes of the four contexts: Nr 128 with Nd 32 and 512, T 1 to 3
  initial begin
    ctx_cfg = '0;
    for (int c = 0; c < NCTX; c++) begin
      ctx_cfg[c].log2_nr   = 4'd7;
      ctx_cfg[c].log2_nd   = (c == 2) ? 4'd9 : 4'd5;
      ctx_cfg[c].num_tx    = 4'((c % 3) + 1);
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

  // One frame, closed early by eof after a given chirp count, or cut by a reset
  task automatic send_frame(input int ctx, input int chirps, input int reset_word);
    int nr;
    int nt;
    int count;
    rbin_word_t next;
    nr    = 1 << ctx_cfg[ctx].log2_nr;
    nt    = int'(ctx_cfg[ctx].num_tx);
    count = 0;
    for (int n = 0; n < chirps; n++) begin
      for (int t = 0; t < nt; t++) begin
        for (int r = 0; r < nr; r++) begin
          if (count == reset_word) begin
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
          next.eof   = (r == nr - 1) && (t == nt - 1) && (n == chirps - 1);
          next.ctx   = CTX_W'(ctx);
          send_word(next);
          count++;
        end
      end
    end
  endtask

  // Full frames of every context, one frame closed early and one cut by reset
  initial begin
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      int ctx;
      int chirps;
      ctx    = f % NCTX;
      chirps = 1 << ctx_cfg[ctx].log2_nd;
      if (f == 3) chirps = 5;
      send_frame(ctx, chirps, (f == RESET_FRAME) ? 1000 : -1);
    end
    repeat (40) @(posedge clk);
    if (frame_ends != NUM_FRAMES - 1) begin
      $display("FAIL tb_cube_pipe_sva: %0d frame ends, %0d expected", frame_ends, NUM_FRAMES - 1);
      $fatal(1);
    end
    $display("PASS tb_cube_pipe_sva: %0d frames, %0d row requests", frame_ends, row_requests);
    $finish;
  end

endmodule
