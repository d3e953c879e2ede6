// ============================================================================
// kr_fft_sdf.sv : channel-interleaved radix-2^2 SDF FFT core
// ============================================================================

module kr_fft_sdf
  import kr_pkg::*;
#(
    parameter int LOG2_N_MAX  = 11,
    parameter int LOG2_CH_MAX = 3,
    parameter int LOG2_TOTAL  = 14,
    parameter int UNSCALED    = 3,
    parameter int USER_W      = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Size, taken once the pipeline registers are empty
    input  logic        [LOG2_SIZE_W-1:0] i_log2_n,
    input  logic        [  LOG2_CH_W-1:0] i_log2_ch,
    // Input in natural order, channel fastest
    input  logic                          i_valid,
    output logic                          o_ready,
    input  logic signed [      FFT_W-1:0] i_re,
    input  logic signed [      FFT_W-1:0] i_im,
    input  logic        [     USER_W-1:0] i_user,
    // Output in bit-reversed bin order, channel fastest
    output logic                          o_valid,
    input  logic                          i_ready,
    output logic signed [      FFT_W-1:0] o_re,
    output logic signed [      FFT_W-1:0] o_im,
    output logic        [ LOG2_N_MAX-1:0] o_bin,
    output logic        [LOG2_CH_MAX-1:0] o_ch,
    output logic        [     USER_W-1:0] o_user
);

  localparam int TW_INDEX_W = 11;
  localparam int POS_W = LOG2_TOTAL;
  localparam int WORD_W = 2 * (FFT_W + 1) + USER_W;

  // Delay memory k holds 2^(k + BASE_CH) words. With one more channel bit than
  // BASE_CH every stage moves up one memory, so the memories total about
  // 2^LOG2_TOTAL words for both channel settings.
  localparam int BASE_CH = LOG2_TOTAL - LOG2_N_MAX;

  // ==========================================================================
  // Sizes and restart
  // ==========================================================================

  logic                   run;
  logic                   accept;
  logic [LOG2_SIZE_W-1:0] log2_n_r;
  logic [  LOG2_CH_W-1:0] log2_ch_r;
  logic                   restart_r;
  logic                   shifted_r;
  logic                   size_pending;
  logic [ LOG2_N_MAX-1:0] stage_busy;
  logic                   out_valid_r;

  assign run          = !out_valid_r || i_ready;
  assign size_pending = (i_log2_n != log2_n_r) || (i_log2_ch != log2_ch_r);
  assign o_ready      = run && !size_pending && !restart_r;
  assign accept       = i_valid && o_ready;

  // A new size is taken once the pipeline registers are empty. The delay
  // memories still hold old data, which the restart makes unreachable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log2_n_r  <= i_log2_n;
      log2_ch_r <= i_log2_ch;
      shifted_r <= i_log2_ch > 3'(BASE_CH);
      restart_r <= 1'b1;
    end else begin
      restart_r <= 1'b0;
      if (size_pending && !restart_r && (stage_busy == '0)) begin
        log2_n_r  <= i_log2_n;
        log2_ch_r <= i_log2_ch;
        shifted_r <= i_log2_ch > 3'(BASE_CH);
        restart_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stage chain
  // ==========================================================================

  logic                     mem_en       [  LOG2_N_MAX];
  logic        [ POS_W-1:0] mem_wr_addr  [  LOG2_N_MAX];
  logic        [WORD_W-1:0] mem_wr_data  [  LOG2_N_MAX];
  logic                     mem_rd_load  [  LOG2_N_MAX];
  logic        [ POS_W-1:0] mem_rd_next  [  LOG2_N_MAX];
  logic        [WORD_W-1:0] mem_rd_data  [  LOG2_N_MAX];
  logic        [WORD_W-1:0] stage_rd_data[  LOG2_N_MAX];

  // Link p + 1 feeds stage p, and link LOG2_N_MAX is the core input
  logic                     link_valid   [LOG2_N_MAX+1];
  logic signed [ FFT_W-1:0] link_re      [LOG2_N_MAX+1];
  logic signed [ FFT_W-1:0] link_im      [LOG2_N_MAX+1];
  logic        [USER_W-1:0] link_user    [LOG2_N_MAX+1];

  assign link_valid[LOG2_N_MAX] = accept;
  assign link_re[LOG2_N_MAX]    = i_re;
  assign link_im[LOG2_N_MAX]    = i_im;
  assign link_user[LOG2_N_MAX]  = i_user;

  for (genvar p = LOG2_N_MAX - 1; p >= 0; p--) begin : g_stage
    logic                         bf_valid;
    logic signed [     FFT_W-1:0] bf_re;
    logic signed [     FFT_W-1:0] bf_im;
    logic        [    USER_W-1:0] bf_user;
    logic        [TW_INDEX_W-1:0] bf_tw_index;
    logic                         bf_busy;

    kr_fft_bf_stage #(
        .SPAN_LOG2 (p),
        .LOG2_TOTAL(LOG2_TOTAL),
        .UNSCALED  (UNSCALED),
        .USER_W    (USER_W),
        .TW_INDEX_W(TW_INDEX_W),
        .WORD_W    (WORD_W)
    ) u_bf (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (run),
        .i_restart    (restart_r),
        .i_log2_n     (log2_n_r),
        .i_log2_ch    (log2_ch_r),
        .i_valid      (link_valid[p+1]),
        .i_re         (link_re[p+1]),
        .i_im         (link_im[p+1]),
        .i_user       (link_user[p+1]),
        .o_valid      (bf_valid),
        .o_re         (bf_re),
        .o_im         (bf_im),
        .o_user       (bf_user),
        .o_tw_index   (bf_tw_index),
        .o_busy       (bf_busy),
        .o_mem_en     (mem_en[p]),
        .o_mem_wr_addr(mem_wr_addr[p]),
        .o_mem_wr_data(mem_wr_data[p]),
        .o_mem_rd_load(mem_rd_load[p]),
        .o_mem_rd_next(mem_rd_next[p]),
        .i_mem_rd_data(stage_rd_data[p])
    );

    if ((p % 2 == 0) && (p >= 2)) begin : g_twiddle
      logic mul_busy;

      kr_fft_twiddle_mul #(
          .USER_W    (USER_W),
          .TW_INDEX_W(TW_INDEX_W)
      ) u_mul (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_run     (run),
          .i_active  (log2_n_r > 4'(p)),
          .i_valid   (bf_valid),
          .i_re      (bf_re),
          .i_im      (bf_im),
          .i_user    (bf_user),
          .i_tw_index(bf_tw_index),
          .o_valid   (link_valid[p]),
          .o_re      (link_re[p]),
          .o_im      (link_im[p]),
          .o_user    (link_user[p]),
          .o_busy    (mul_busy)
      );

      assign stage_busy[p] = bf_busy || mul_busy;
    end else begin : g_direct
      assign link_valid[p] = bf_valid;
      assign link_re[p]    = bf_re;
      assign link_im[p]    = bf_im;
      assign link_user[p]  = bf_user;
      assign stage_busy[p] = bf_busy;
    end
  end

  // ==========================================================================
  // Delay memories
  // ==========================================================================

  // Delays deeper than 2^RAM_LOG2_MAX words are split over several RAMs, each
  // with its own port registers, so no address or data net reaches more than
  // one RAM. The registers of different RAMs load on different enables, which
  // keeps synthesis from merging them.
  localparam int RAM_LOG2_MAX = 12;

  // RAMs of at least 2^PAIR_LOG2_MIN words hold word pairs on one-port
  // macros. Smaller ones stay on the 1R1W wrapper, and from 2^REGFILE_LOG2_MIN
  // words they go on register files, which are smaller than their flops and
  // read multiplexer.
  localparam int PAIR_LOG2_MIN = 9;
  localparam int REGFILE_LOG2_MIN = 3;
  localparam int FLOP_DELAY_MAX_BITS = 4096;

  for (genvar k = 0; k < LOG2_N_MAX; k++) begin : g_memory
    localparam int DEPTH_LOG2 = k + BASE_CH;
    localparam int ADDR_W = (DEPTH_LOG2 > 0) ? DEPTH_LOG2 : 1;
    localparam int RAM_LOG2 = (ADDR_W > RAM_LOG2_MAX) ? RAM_LOG2_MAX : ADDR_W;
    localparam int RAMS = 1 << (ADDR_W - RAM_LOG2);
    localparam int SEL_W = (RAMS > 1) ? $clog2(RAMS) : 1;

    logic              ram_en;
    logic [ADDR_W-1:0] ram_wr_addr;
    logic [WORD_W-1:0] ram_wr_data;
    logic              ram_rd_load;
    logic [ADDR_W-1:0] ram_rd_next;

    if (k > 0) begin : g_shared
      assign ram_en      = shifted_r ? mem_en[k-1] : mem_en[k];
      assign ram_wr_addr = ADDR_W'(shifted_r ? mem_wr_addr[k-1] : mem_wr_addr[k]);
      assign ram_wr_data = shifted_r ? mem_wr_data[k-1] : mem_wr_data[k];
      assign ram_rd_load = shifted_r ? mem_rd_load[k-1] : mem_rd_load[k];
      assign ram_rd_next = ADDR_W'(shifted_r ? mem_rd_next[k-1] : mem_rd_next[k]);
    end else begin : g_own
      assign ram_en      = mem_en[k];
      assign ram_wr_addr = ADDR_W'(mem_wr_addr[k]);
      assign ram_wr_data = mem_wr_data[k];
      assign ram_rd_load = mem_rd_load[k];
      assign ram_rd_next = ADDR_W'(mem_rd_next[k]);
    end

    // RAM select
    logic [ SEL_W-1:0] wr_sel;
    logic [ SEL_W-1:0] rd_next_sel;
    logic [ SEL_W-1:0] rd_sel_r;
    logic [ SEL_W-1:0] out_sel_r;
    logic [WORD_W-1:0] ram_rd_data [RAMS];

    if (RAMS > 1) begin : g_split
      assign wr_sel      = ram_wr_addr[ADDR_W-1:RAM_LOG2];
      assign rd_next_sel = ram_rd_next[ADDR_W-1:RAM_LOG2];
    end else begin : g_whole
      assign wr_sel      = '0;
      assign rd_next_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_sel_r  <= '0;
        out_sel_r <= '0;
      end else begin
        if (ram_rd_load) rd_sel_r <= rd_next_sel;
        if (ram_en) out_sel_r <= rd_sel_r;
      end
    end

    for (genvar r = 0; r < RAMS; r++) begin : g_ram
      logic                wr_hit;
      logic                rd_hit;
      logic                wr_en_r;
      logic [RAM_LOG2-1:0] wr_addr_r;
      logic [  WORD_W-1:0] wr_data_r;
      logic [RAM_LOG2-1:0] rd_addr_r;
      logic                rd_en;

      assign wr_hit = ram_en && (wr_sel == SEL_W'(r));
      assign rd_hit = ram_rd_load && (rd_next_sel == SEL_W'(r));
      assign rd_en  = ram_en && (rd_sel_r == SEL_W'(r));

      // Port registers
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          wr_en_r   <= 1'b0;
          rd_addr_r <= '0;
        end else begin
          wr_en_r <= wr_hit;
          if (rd_hit) rd_addr_r <= RAM_LOG2'(ram_rd_next);
        end
      end

      always_ff @(posedge i_clk) begin
        if (wr_hit) begin
          wr_addr_r <= RAM_LOG2'(ram_wr_addr);
          wr_data_r <= ram_wr_data;
        end
      end

      // Reads and writes both step through the delay in order, and every
      // delay that reaches a pair RAM is long enough for a word to be in the
      // RAM or its pair register before it is read back.
      if (RAM_LOG2 >= PAIR_LOG2_MIN) begin : g_pair
        kr_ram_pair #(
            .DEPTH (1 << RAM_LOG2),
            .WIDTH (WORD_W),
            .ADDR_W(RAM_LOG2)
        ) u_delay (
            .i_clk    (i_clk),
            .i_rst_n  (i_rst_n),
            .i_wr_en  (wr_en_r),
            .i_wr_addr(wr_addr_r),
            .i_wr_data(wr_data_r),
            .i_rd_en  (rd_en),
            .i_rd_addr(rd_addr_r),
            .o_rd_data(ram_rd_data[r])
        );
      end else begin : g_1r1w
        kr_ram_1r1w #(
            .DEPTH        (1 << RAM_LOG2),
            .WIDTH        (WORD_W),
            .ADDR_W       (RAM_LOG2),
            .FLOP_MAX_BITS((RAM_LOG2 >= REGFILE_LOG2_MIN) ? 0 : FLOP_DELAY_MAX_BITS)
        ) u_delay (
            .i_clk    (i_clk),
            .i_wr_en  (wr_en_r),
            .i_wr_addr(wr_addr_r),
            .i_wr_data(wr_data_r),
            .i_rd_en  (rd_en),
            .i_rd_addr(rd_addr_r),
            .o_rd_data(ram_rd_data[r])
        );
      end

`ifndef SYNTHESIS
      a_read_clear_of_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(rd_en && wr_en_r && (rd_addr_r == wr_addr_r)));
`endif
    end

    assign mem_rd_data[k] = ram_rd_data[out_sel_r];

    if (k < LOG2_N_MAX - 1) begin : g_select
      assign stage_rd_data[k] = shifted_r ? mem_rd_data[k+1] : mem_rd_data[k];
    end else begin : g_top
      assign stage_rd_data[k] = mem_rd_data[k];
    end
  end

  // ==========================================================================
  // Output position and register
  // ==========================================================================

  // Outputs start (N-1) x C positions behind the input, and positions before
  // the first block are dropped.
  logic [     POS_W-1:0] out_pos_r;
  logic                  primed_r;
  logic [     POS_W-1:0] out_preset;
  logic [     POS_W-1:0] out_sample;
  logic [LOG2_N_MAX-1:0] out_reversed;

  assign out_preset = POS_W'((32'd1 << log2_ch_r) - (32'd1 << (5'(log2_n_r) + 5'(log2_ch_r))));
  assign out_sample = out_pos_r >> log2_ch_r;

  always_comb begin
    for (int i = 0; i < LOG2_N_MAX; i++) begin
      out_reversed[LOG2_N_MAX-1-i] = out_sample[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r   <= '0;
      primed_r    <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (restart_r) begin
        out_pos_r <= out_preset;
        primed_r  <= 1'b0;
      end else if (run && link_valid[0]) begin
        out_pos_r <= out_pos_r + POS_W'(1);
        if (out_pos_r == '1) primed_r <= 1'b1;
      end
      if (run) out_valid_r <= link_valid[0] && primed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run && link_valid[0]) begin
      o_re   <= link_re[0];
      o_im   <= link_im[0];
      o_user <= link_user[0];
      o_bin  <= out_reversed >> (4'(LOG2_N_MAX) - log2_n_r);
      o_ch   <= LOG2_CH_MAX'(out_pos_r & POS_W'((32'd1 << log2_ch_r) - 32'd1));
    end
  end

  assign o_valid = out_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      {o_re, o_im, o_bin, o_ch, o_user}
  ));
  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (log2_n_r >= 4'd2) && (log2_n_r <= 4'(LOG2_N_MAX)) && (log2_ch_r >= 3'd1) &&
                   (log2_ch_r <= 3'(LOG2_CH_MAX)) &&
                   (5'(log2_n_r) + 5'(log2_ch_r) <= 5'(LOG2_TOTAL)));
  a_no_accept_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) size_pending |-> !o_ready);
  a_channels_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log2_ch_r <= 3'(BASE_CH + 1));
  a_top_stage_idle_when_shifted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shifted_r |-> log2_n_r < 4'(LOG2_N_MAX));
  a_restart_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |-> (stage_busy == '0));
`endif

endmodule
