// ============================================================================
// kr_rfft_lane.sv : range FFT lane with flush and reorder buffer
// ============================================================================

module kr_rfft_lane
  import kr_pkg::*;
#(
    parameter  int NR_MAX    = kr_pkg::NR_MAX,
    parameter  int ADDR_W    = $clog2(NR_MAX),
    localparam int LOG2_NR_W = $clog2(LOG2_NR_MAX + 1),
    localparam int CHIRP_W   = $clog2(ND_MAX)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  frame_cfg_t [           NCTX-1:0] i_ctx_cfg,
    // Samples from kr_ingress
    input  logic                             i_smp_valid,
    output logic                             o_smp_ready,
    input  lane_smp_t                        i_smp,
    // Complete chirp and its tags
    output logic                             o_pending,
    output logic       [      LOG2_NR_W-1:0] o_tag_log2_nr,
    output logic       [           TX_W-1:0] o_tag_tx,
    output logic       [        CHIRP_W-1:0] o_tag_chirp,
    output logic                             o_tag_eof,
    output logic       [          CTX_W-1:0] o_tag_ctx,
    // Reader
    input  logic                             i_read_done,
    input  logic       [           ADDR_W:0] i_read_count,
    output logic                             o_wr_busy,
    input  logic                             i_rd_en,
    input  logic       [         ADDR_W-1:0] i_rd_addr,
    output logic       [LANE_CH*2*FFT_W-1:0] o_rd_data
);

  localparam int SMP_W = 2 * FFT_W;
  localparam int WORD_W = LANE_CH * SMP_W;
  localparam int LOG2_LANE_CH = $clog2(LANE_CH);
  localparam int LOG2_NR_LIMIT = $clog2(NR_MAX);
  localparam int FLUSH_W = LOG2_NR_LIMIT + LOG2_LANE_CH + 1;
  localparam int FLUSH_SHIFT_W = LOG2_NR_W + 1;
  localparam int TAG_W = TX_W + CHIRP_W + 1 + CTX_W;
  localparam int TAG_DEPTH = 4;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  // ==========================================================================
  // Input register
  // ==========================================================================

  // A sample goes straight into the first butterfly add of the core, so it is
  // taken from a local register rather than from the port.
  logic      smp_valid;
  logic      smp_ready;
  lane_smp_t smp;

  kr_skid #(
      .WIDTH($bits(lane_smp_t))
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_smp_valid),
      .o_ready(o_smp_ready),
      .i_data (i_smp),
      .o_valid(smp_valid),
      .i_ready(smp_ready),
      .o_data (smp)
  );

  // ==========================================================================
  // Frame size and flush
  // ==========================================================================

  logic                 in_frame_r;
  logic                 flushing_r;
  logic [LOG2_NR_W-1:0] log2_nr_r;
  logic [  FLUSH_W-1:0] flush_left_r;
  logic [LOG2_NR_W-1:0] head_log2_nr;
  logic [LOG2_NR_W-1:0] smp_log2_nr;
  logic [LOG2_NR_W-1:0] core_log2_n;
  logic                 core_in_ready;
  logic                 tags_ready;
  logic                 take;
  logic                 flush_step;

  assign head_log2_nr = i_ctx_cfg[smp.ctx].log2_nr;
  assign smp_log2_nr  = in_frame_r ? log2_nr_r : head_log2_nr;
  assign core_log2_n  = (in_frame_r || flushing_r || !smp_valid) ? log2_nr_r : head_log2_nr;
  assign smp_ready    = !flushing_r && core_in_ready && tags_ready;
  assign take         = smp_valid && smp_ready;
  assign flush_step   = flushing_r && core_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r   <= 1'b0;
      flushing_r   <= 1'b0;
      log2_nr_r    <= LOG2_NR_W'(LOG2_NR_MIN);
      flush_left_r <= '0;
    end else begin
      if (take) begin
        log2_nr_r  <= smp_log2_nr;
        in_frame_r <= !smp.eof;
        if (smp.eof) begin
          flushing_r <= 1'b1;
          flush_left_r <= FLUSH_W'((32'd1 << (FLUSH_SHIFT_W'(smp_log2_nr) + FLUSH_SHIFT_W'(LOG2_LANE_CH))) - 32'd1);
        end
      end
      if (flush_step) begin
        flush_left_r <= flush_left_r - FLUSH_W'(1);
        if (flush_left_r == '0) flushing_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // FFT core
  // ==========================================================================

  logic                            core_out_valid;
  logic                            core_out_ready;
  logic signed [        FFT_W-1:0] core_out_re;
  logic signed [        FFT_W-1:0] core_out_im;
  logic        [LOG2_NR_LIMIT-1:0] core_out_bin;
  logic        [ LOG2_LANE_CH-1:0] core_out_ch;
  logic                            core_out_flush;

  kr_fft_sdf #(
      .LOG2_N_MAX (LOG2_NR_LIMIT),
      .LOG2_CH_MAX(LOG2_LANE_CH),
      .LOG2_TOTAL (LOG2_NR_LIMIT + LOG2_LANE_CH),
      .UNSCALED   (3),
      .USER_W     (1)
  ) u_core (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_log2_n (core_log2_n),
      .i_log2_ch(3'(LOG2_LANE_CH)),
      .i_valid  (flushing_r || smp_valid),
      .o_ready  (core_in_ready),
      .i_re     (flushing_r ? '0 : FFT_W'(smp.re)),
      .i_im     (flushing_r ? '0 : FFT_W'(smp.im)),
      .i_user   (flushing_r),
      .o_valid  (core_out_valid),
      .i_ready  (core_out_ready),
      .o_re     (core_out_re),
      .o_im     (core_out_im),
      .o_bin    (core_out_bin),
      .o_ch     (core_out_ch),
      .o_user   (core_out_flush)
  );

  // ==========================================================================
  // Chirp tags
  // ==========================================================================

  // The size is needed from the chirp's first output, which leaves the core
  // before the chirp's last sample has entered, so it has its own FIFO.
  logic                   size_ready;
  logic                   size_valid;
  logic [  LOG2_NR_W-1:0] size_head;
  logic                   tag_ready;
  logic                   tag_valid;
  logic [      TAG_W-1:0] tag_head;
  logic                   chirp_done;
  logic [TAG_COUNT_W-1:0] size_count;
  logic [TAG_COUNT_W-1:0] tag_count;

  assign tags_ready = size_ready && tag_ready;

  kr_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(LOG2_NR_W)
  ) u_size_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take && smp.sop),
      .o_ready(size_ready),
      .i_data (smp_log2_nr),
      .o_valid(size_valid),
      .i_ready(chirp_done),
      .o_data (size_head),
      .o_count(size_count)
  );

  kr_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take && smp.eop),
      .o_ready(tag_ready),
      .i_data ({smp.tx, smp.chirp, smp.eof, smp.ctx}),
      .o_valid(tag_valid),
      .i_ready(chirp_done),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  // ==========================================================================
  // Writer
  // ==========================================================================

  logic [    SMP_W-1:0] gather_r          [LANE_CH-1];
  logic [   ADDR_W-1:0] word_r;
  logic                 write_mode_r;
  logic                 pending_r;
  logic [    TAG_W-1:0] pending_tag_r;
  logic [LOG2_NR_W-1:0] pending_log2_nr_r;
  logic                 real_out;
  logic                 last_channel;
  logic                 write_ok;
  logic                 write_en;
  logic [   ADDR_W-1:0] write_addr;
  logic [   WORD_W-1:0] write_word;
  logic [   ADDR_W-1:0] last_word;

  assign real_out = core_out_valid && !core_out_flush;
  assign last_channel = core_out_ch == LOG2_LANE_CH'(LANE_CH - 1);
  assign last_word = ADDR_W'((32'd1 << size_head) - 32'd1);

  // The next chirp follows the reader only at the same size, because the two
  // address orders line up only then.
  assign write_ok = !pending_r ||
      ((ADDR_W + 1)'(word_r) < i_read_count) && (pending_log2_nr_r == size_head);
  assign core_out_ready = core_out_flush || !last_channel || write_ok;
  assign write_en = real_out && last_channel && write_ok;
  assign chirp_done = write_en && (word_r == last_word);
  assign write_addr = write_mode_r ? word_r : ADDR_W'(core_out_bin);

  always_comb begin
    for (int ch = 0; ch < LANE_CH - 1; ch++) begin
      write_word[ch*SMP_W+:SMP_W] = gather_r[ch];
    end
    write_word[WORD_W-1-:SMP_W] = {core_out_im, core_out_re};
  end

  always_ff @(posedge i_clk) begin
    if (real_out && !last_channel) begin
      gather_r[core_out_ch] <= {core_out_im, core_out_re};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r       <= '0;
      write_mode_r <= 1'b0;
      pending_r    <= 1'b0;
    end else begin
      if (write_en) word_r <= word_r + ADDR_W'(1);
      if (chirp_done) begin
        word_r       <= '0;
        write_mode_r <= !write_mode_r;
        pending_r    <= 1'b1;
      end else if (i_read_done) begin
        pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (chirp_done) begin
      pending_tag_r     <= tag_head;
      pending_log2_nr_r <= size_head;
    end
  end

  assign o_pending = pending_r;
  assign o_tag_log2_nr = pending_log2_nr_r;
  assign {o_tag_tx, o_tag_chirp, o_tag_eof, o_tag_ctx} = pending_tag_r;

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================

  // The buffer has one port. A word is written at most every eighth cycle,
  // from a port register, and the reader skips the cycle of the write. The
  // register also delays each write by a cycle, which keeps the writer
  // behind the reader's address.
  logic              buf_wr_en_r;
  logic [ADDR_W-1:0] buf_wr_addr_r;
  logic [WORD_W-1:0] buf_wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_en_r <= 1'b0;
    end else begin
      buf_wr_en_r <= write_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_en) begin
      buf_wr_addr_r <= write_addr;
      buf_wr_data_r <= write_word;
    end
  end

  assign o_wr_busy = buf_wr_en_r;

  kr_ram_1rw #(
      .DEPTH (NR_MAX),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_reorder (
      .i_clk    (i_clk),
      .i_en     (buf_wr_en_r || i_rd_en),
      .i_wr     (buf_wr_en_r),
      .i_addr   (buf_wr_en_r ? buf_wr_addr_r : i_rd_addr),
      .i_wr_data(buf_wr_data_r),
      .o_rd_data(o_rd_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_size_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) real_out |-> size_valid);
  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chirp_done |-> tag_valid);
  a_tags_balanced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_count <= size_count);
  a_done_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_done |-> pending_r);
  a_chirp_starts_at_channel_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && smp.sop |-> smp.ch == '0);
  a_read_not_in_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(buf_wr_en_r && i_rd_en));
  a_flush_no_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushing_r |-> !smp_ready);
`endif

endmodule
