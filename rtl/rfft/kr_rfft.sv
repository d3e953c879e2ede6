// ============================================================================
// kr_rfft.sv : two range FFT lanes merged into 16-RX range-bin words
// ============================================================================

module kr_rfft
  import kr_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  frame_cfg_t [ NCTX-1:0] i_ctx_cfg,
    // From kr_ingress
    input  logic       [NPORT-1:0] i_smp_valid,
    output logic       [NPORT-1:0] o_smp_ready,
    input  lane_smp_t  [NPORT-1:0] i_smp,
    // To kr_cube
    output logic                   o_word_valid,
    input  logic                   i_word_ready,
    output rbin_word_t             o_word
);

  localparam int ADDR_W = $clog2(NR_MAX);
  localparam int LANE_W = LANE_CH * 2 * FFT_W;
  localparam int OUT_DEPTH = 16;
  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FLIGHT_W = COUNT_W + 1;
  localparam int LOG2_NR_W = $clog2(LOG2_NR_MAX + 1);
  localparam int CHIRP_W = $clog2(ND_MAX);

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [    NPORT-1:0] lane_pending;
  logic [LOG2_NR_W-1:0] lane_log2_nr [NPORT];
  logic [     TX_W-1:0] lane_tx      [NPORT];
  logic [  CHIRP_W-1:0] lane_chirp   [NPORT];
  logic [    NPORT-1:0] lane_eof;
  logic [    NPORT-1:0] lane_wr_busy;
  logic [    CTX_W-1:0] lane_ctx     [NPORT];
  logic [   LANE_W-1:0] lane_rd_data [NPORT];
  logic                 read_done;
  logic [     ADDR_W:0] read_count_r;
  logic [   ADDR_W-1:0] read_addr_r;
  logic                 issue;

  for (genvar port = 0; port < NPORT; port++) begin : g_lane
    kr_rfft_lane #(
        .NR_MAX(NR_MAX),
        .ADDR_W(ADDR_W)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_ctx_cfg    (i_ctx_cfg),
        .i_smp_valid  (i_smp_valid[port]),
        .o_smp_ready  (o_smp_ready[port]),
        .i_smp        (i_smp[port]),
        .o_pending    (lane_pending[port]),
        .o_tag_log2_nr(lane_log2_nr[port]),
        .o_tag_tx     (lane_tx[port]),
        .o_tag_chirp  (lane_chirp[port]),
        .o_tag_eof    (lane_eof[port]),
        .o_tag_ctx    (lane_ctx[port]),
        .i_read_done  (read_done),
        .i_read_count (read_count_r),
        .o_wr_busy    (lane_wr_busy[port]),
        .i_rd_en      (issue),
        .i_rd_addr    (read_addr_r),
        .o_rd_data    (lane_rd_data[port])
    );
  end

  // ==========================================================================
  // Lockstep reader
  // ==========================================================================

  logic [  ADDR_W-1:0] read_bin;
  logic [  ADDR_W-1:0] next_bin;
  logic [  ADDR_W-1:0] next_reversed;
  logic [  ADDR_W-1:0] next_addr;
  logic [  ADDR_W-1:0] last_bin;
  logic                read_mode_r;
  logic [FLIGHT_W-1:0] in_flight_r;
  logic [ COUNT_W-1:0] fifo_count;
  logic                pack_valid;

  assign read_bin = ADDR_W'(read_count_r);
  assign last_bin = ADDR_W'((32'd1 << lane_log2_nr[0]) - 32'd1);
  assign issue = (lane_pending == '1) && (lane_wr_busy == '0) &&
      (FLIGHT_W'(in_flight_r) + FLIGHT_W'(fifo_count) < FLIGHT_W'(OUT_DEPTH));
  assign read_done = issue && (read_bin == last_bin);

  // The next read address is computed a cycle early and held in a register,
  // because the address fans out to every reorder macro of both lanes. The
  // first bin of a chirp is 0 in both orders.
  assign next_bin = read_bin + ADDR_W'(1);

  always_comb begin
    for (int i = 0; i < ADDR_W; i++) begin
      next_reversed[ADDR_W-1-i] = next_bin[i];
    end
  end

  assign next_addr = read_mode_r ? (next_reversed >> (LOG2_NR_W'(ADDR_W) - lane_log2_nr[0])) : next_bin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_count_r <= '0;
      read_mode_r  <= 1'b0;
      read_addr_r  <= '0;
      in_flight_r  <= '0;
    end else begin
      if (read_done) begin
        read_count_r <= '0;
        read_mode_r  <= !read_mode_r;
        read_addr_r  <= '0;
      end else if (issue) begin
        read_count_r <= read_count_r + (ADDR_W + 1)'(1);
        read_addr_r  <= next_addr;
      end
      in_flight_r <= in_flight_r + FLIGHT_W'(issue) - FLIGHT_W'(pack_valid);
    end
  end

  // ==========================================================================
  // Read data and tags
  // ==========================================================================

  logic                     fetch_valid_r;
  logic       [ ADDR_W-1:0] fetch_bin_r;
  logic                     fetch_eop_r;
  logic                     fetch_eof_r;
  logic       [   TX_W-1:0] fetch_tx_r;
  logic       [CHIRP_W-1:0] fetch_chirp_r;
  logic       [  CTX_W-1:0] fetch_ctx_r;
  rbin_word_t               pack_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      fetch_bin_r   <= read_bin;
      fetch_eop_r   <= read_done;
      fetch_eof_r   <= read_done && lane_eof[0];
      fetch_tx_r    <= lane_tx[0];
      fetch_chirp_r <= lane_chirp[0];
      fetch_ctx_r   <= lane_ctx[0];
    end
  end

  kr_rfft_pack #(
      .BIN_W(ADDR_W)
  ) u_pack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_ctx_cfg(i_ctx_cfg),
      .i_valid  (fetch_valid_r),
      .i_data   ({lane_rd_data[1], lane_rd_data[0]}),
      .i_bin    (fetch_bin_r),
      .i_tx     (fetch_tx_r),
      .i_chirp  (fetch_chirp_r),
      .i_eop    (fetch_eop_r),
      .i_eof    (fetch_eof_r),
      .i_ctx    (fetch_ctx_r),
      .o_valid  (pack_valid),
      .o_word   (pack_word)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  logic fifo_ready;

  kr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rbin_word_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pack_valid),
      .o_ready(fifo_ready),
      .i_data (pack_word),
      .o_valid(o_word_valid),
      .i_ready(i_word_ready),
      .o_data (o_word),
      .o_count(fifo_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ADDR_W-1:0] read_reversed;
  logic [ADDR_W-1:0] read_addr;

  always_comb begin
    for (int i = 0; i < ADDR_W; i++) begin
      read_reversed[ADDR_W-1-i] = read_bin[i];
    end
  end

  assign read_addr = read_mode_r ? (read_reversed >> (LOG2_NR_W'(ADDR_W) - lane_log2_nr[0])) : read_bin;

  a_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> read_addr_r == read_addr);
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pack_valid |-> fifo_ready);
  a_lanes_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue |-> (lane_log2_nr[0] == lane_log2_nr[1]) &&
                   (lane_tx[0] == lane_tx[1]) && (lane_chirp[0] == lane_chirp[1]) &&
                   (lane_eof[0] == lane_eof[1]) && (lane_ctx[0] == lane_ctx[1]));
  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));
`endif

endmodule
