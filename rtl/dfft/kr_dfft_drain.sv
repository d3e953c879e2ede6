// ============================================================================
// kr_dfft_drain.sv : power rows and Doppler exponent entries per block
// ============================================================================

module kr_dfft_drain
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ACC_ADDR_W = 10,
    parameter int OUT_DEPTH  = 32,
    parameter int PW_DEPTH   = 8
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // Frame
    input  logic        [        LOG2_SIZE_W-1:0]              i_log2_nd,
    input  logic        [           LOG2_R_W-1:0]              i_log2_r,
    input  logic        [           NUM_TX_W-1:0]              i_num_tx,
    input  logic        [      BLOCK_COUNT_W-1:0]              i_num_blocks,
    input  logic                                               i_pmap_en,
    input  logic        [              CTX_W-1:0]              i_ctx,
    // Block completion from the lanes
    input  logic        [              NLANE-1:0]              i_power_block_done,
    input  logic        [              NLANE-1:0]              i_exp_block_done,
    output logic        [      BLOCK_COUNT_W-1:0]              o_power_blocks_out,
    output logic        [      BLOCK_COUNT_W-1:0]              o_exp_blocks_out,
    // Lane read ports
    output logic        [              NLANE-1:0]              o_acc_rd_en,
    output logic                                               o_acc_rd_bank,
    output logic        [         ACC_ADDR_W-1:0]              o_acc_rd_addr,
    input  logic        [              NLANE-1:0][POWER_W-1:0] i_acc_rd_data,
    output logic        [              NLANE-1:0]              o_xs_rd_en,
    output logic        [          XS_ADDR_W-1:0]              o_xs_rd_addr,
    input  logic        [              NLANE-1:0][   XS_W-1:0] i_xs_rd_data,
    // Power rows
    output logic                                               o_pw_valid,
    input  logic                                               i_pw_ready,
    output power_word_t                                        o_pw,
    output logic                                               o_pw_empty,
    // Beats to the writer
    input  logic        [$clog2(OUT_DEPTH+1)-1:0]              i_pmap_count,
    output logic                                               o_pmap_valid,
    output logic        [         AXI_DATA_W-1:0]              o_pmap_beat,
    input  logic        [$clog2(OUT_DEPTH+1)-1:0]              i_dexp_count,
    output logic                                               o_dexp_valid,
    output logic        [         AXI_DATA_W-1:0]              o_dexp_beat
);

  localparam int PW_W = $bits(power_word_t);
  localparam int PW_COUNT_W = $clog2(PW_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int BEAT_WORDS = AXI_DATA_W / POWER_W;
  localparam int WORD_SEL_W = $clog2(BEAT_WORDS);
  localparam int STEP_W = 2;

  logic [LOG2_R_MAX-1:0] last_rbin;
  logic [DBIN_W-1:0] last_bin;
  logic [LOG2_R_W-1:0] rl_bits;

  assign last_rbin = LOG2_R_MAX'((1 << i_log2_r) - 1);
  assign last_bin  = DBIN_W'((1 << i_log2_nd) - 1);
  assign rl_bits   = i_log2_r - 1'b1;

  // ==========================================================================
  // Block completions counted per lane
  // ==========================================================================

  logic [NLANE-1:0][BLOCK_COUNT_W-1:0] power_done_r;
  logic [NLANE-1:0][BLOCK_COUNT_W-1:0] exp_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_done_r <= '0;
      exp_done_r   <= '0;
    end else begin
      for (int l = 0; l < NLANE; l++) begin
        if (i_power_block_done[l]) power_done_r[l] <= power_done_r[l] + 1'b1;
        if (i_exp_block_done[l]) exp_done_r[l] <= exp_done_r[l] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Power rows
  // ==========================================================================

  logic [BLOCK_COUNT_W-1:0] pd_block_r;
  logic [   LOG2_R_MAX-1:0] pd_rbin_r;
  logic [       DBIN_W-1:0] pd_bin_r;
  logic                     pd_ready;
  logic                     pd_issue;
  logic                     pd_lane;
  logic [   PW_COUNT_W-1:0] pw_count;
  logic                     pw_in_ready;

  assign pd_ready = (pd_block_r < i_num_blocks) && (pd_block_r < power_done_r[0]) &&
                    (pd_block_r < power_done_r[1]);

  // Two words can be on their way into each output
  assign pd_issue = pd_ready && (pw_count <= PW_COUNT_W'(PW_DEPTH - 3)) &&
                    (!i_pmap_en || i_pmap_count <= OUT_COUNT_W'(OUT_DEPTH - 3));
  assign pd_lane = (pd_rbin_r >> rl_bits) != '0;

  assign o_acc_rd_en = {pd_issue && pd_lane, pd_issue && !pd_lane};
  assign o_acc_rd_bank = pd_block_r[0];
  assign o_acc_rd_addr = ACC_ADDR_W'(
      (BLOCK_COUNT_W'(pd_rbin_r & LOG2_R_MAX'((1 << rl_bits) - 1)) << i_log2_nd) | BLOCK_COUNT_W'(pd_bin_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_block_r <= '0;
      pd_rbin_r  <= '0;
      pd_bin_r   <= '0;
    end else if (pd_issue) begin
      pd_bin_r <= pd_bin_r + 1'b1;
      if (pd_bin_r == last_bin) begin
        pd_bin_r  <= '0;
        pd_rbin_r <= pd_rbin_r + 1'b1;
        if (pd_rbin_r == last_rbin) begin
          pd_rbin_r  <= '0;
          pd_block_r <= pd_block_r + 1'b1;
        end
      end
    end
  end

  assign o_power_blocks_out = pd_block_r;

  // Word returns one cycle after its read
  logic        pw_valid_r;
  logic        pw_lane_r;
  power_word_t pw_word;
  power_word_t pw_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_valid_r <= 1'b0;
    end else begin
      pw_valid_r <= pd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pd_issue) begin
      pw_lane_r <= pd_lane;
      pw_meta_r.power <= '0;
      pw_meta_r.rbin <= BLOCK_COUNT_W'((pd_block_r << i_log2_r) + BLOCK_COUNT_W'(pd_rbin_r));
      pw_meta_r.dbin <= pd_bin_r;
      pw_meta_r.eor <= (pd_bin_r == last_bin);
      pw_meta_r.eof  <= (pd_bin_r == last_bin) && (pd_rbin_r == last_rbin) &&
                        (pd_block_r == i_num_blocks - 1'b1);
      pw_meta_r.ctx <= i_ctx;
    end
  end

  always_comb begin
    pw_word       = pw_meta_r;
    pw_word.power = i_acc_rd_data[pw_lane_r];
  end

  logic [PW_W-1:0] pw_out;

  kr_fifo #(
      .DEPTH(PW_DEPTH),
      .WIDTH(PW_W)
  ) u_pw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pw_valid_r),
      .o_ready(pw_in_ready),
      .i_data (pw_word),
      .o_valid(o_pw_valid),
      .i_ready(i_pw_ready),
      .o_data (pw_out),
      .o_count(pw_count)
  );

  assign o_pw       = pw_out;
  assign o_pw_empty = (pw_count == '0) && !pw_valid_r;

  // Eight words make one power-map beat
  logic [BEAT_WORDS-2:0][POWER_W-1:0] pmap_words_r;

  always_ff @(posedge i_clk) begin
    if (pw_valid_r && pw_meta_r.dbin[WORD_SEL_W-1:0] != '1) begin
      pmap_words_r[pw_meta_r.dbin[WORD_SEL_W-1:0]] <= pw_word.power;
    end
  end

  assign o_pmap_valid = pw_valid_r && i_pmap_en && (pw_meta_r.dbin[WORD_SEL_W-1:0] == '1);
  assign o_pmap_beat  = {pw_word.power, pmap_words_r};

  // ==========================================================================
  // Doppler exponent entries
  // ==========================================================================

  // Beat k of an entry holds TX slots 2k and 2k + 1, beats 6 and 7 are zero
  logic [BLOCK_COUNT_W-1:0] xd_block_r;
  logic [   LOG2_R_MAX-1:0] xd_rbin_r;
  logic [     DGROUP_W-1:0] xd_group_r;
  logic [   BEAT_SEL_W-1:0] xd_beat_r;
  logic [       STEP_W-1:0] xd_step_r;
  logic                     xd_ready;
  logic                     xd_issue;
  logic                     xd_zero;
  logic                     xd_beat_end;
  logic                     xd_lane;
  logic [     NUM_TX_W-1:0] xd_tx;
  logic [     DGROUP_W-1:0] last_group;
  logic [   XS_LOCAL_W-1:0] xd_local;

  assign last_group = DGROUP_W'((1 << (i_log2_nd - LOG2_SIZE_W'(DGROUP_LOG2))) - 1);
  assign xd_ready    = (xd_block_r < i_num_blocks) && (xd_block_r < exp_done_r[0]) &&
                       (xd_block_r < exp_done_r[1]);
  assign xd_zero = xd_beat_r >= 3'd6;
  assign xd_beat_end = xd_zero || (xd_step_r == 2'd3);
  assign xd_issue = xd_ready && ((xd_step_r != '0) || i_dexp_count <= OUT_COUNT_W'(OUT_DEPTH - 4));
  assign xd_lane = (xd_rbin_r >> rl_bits) != '0;
  assign xd_tx = {xd_beat_r, xd_step_r[1]};

  assign o_xs_rd_en = {xd_issue && !xd_zero && xd_lane, xd_issue && !xd_zero && !xd_lane};
  // The top bit selects the store bank by block parity
  assign xd_local = (XS_LOCAL_W'(xd_tx) << XS_TX_LOG2) |
                    (XS_LOCAL_W'(xd_rbin_r & LOG2_R_MAX'((1 << rl_bits) - 1)) << (i_log2_nd - 4'd2)) |
                    (XS_LOCAL_W'(xd_group_r) << 1) | XS_LOCAL_W'(xd_step_r[0]);
  assign o_xs_rd_addr = {xd_block_r[0], xd_local};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xd_block_r <= '0;
      xd_rbin_r  <= '0;
      xd_group_r <= '0;
      xd_beat_r  <= '0;
      xd_step_r  <= '0;
    end else if (xd_issue) begin
      xd_step_r <= xd_step_r + 1'b1;
      if (xd_beat_end) begin
        xd_step_r <= '0;
        xd_beat_r <= xd_beat_r + 1'b1;
        if (xd_beat_r == 3'd7) begin
          xd_group_r <= xd_group_r + 1'b1;
          if (xd_group_r == last_group) begin
            xd_group_r <= '0;
            xd_rbin_r  <= xd_rbin_r + 1'b1;
            if (xd_rbin_r == last_rbin) begin
              xd_rbin_r  <= '0;
              xd_block_r <= xd_block_r + 1'b1;
            end
          end
        end
      end
    end
  end

  assign o_exp_blocks_out = xd_block_r;

  // Read in flight, two cycles because the lanes register the read port
  logic              xq_valid_r;
  logic              xq_zero_r;
  logic              xq_end_r;
  logic              xq_lane_r;
  logic              xq_used_r;
  logic [STEP_W-1:0] xq_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xq_valid_r <= 1'b0;
    end else begin
      xq_valid_r <= xd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xd_issue) begin
      xq_zero_r <= xd_zero;
      xq_end_r  <= xd_beat_end;
      xq_lane_r <= xd_lane;
      xq_step_r <= xd_step_r;
      xq_used_r <= xd_tx < i_num_tx;
    end
  end

  // Assemble 16 bytes per TX slot from two 8-RX reads
  logic                  xr_valid_r;
  logic                  xr_zero_r;
  logic                  xr_end_r;
  logic                  xr_lane_r;
  logic                  xr_used_r;
  logic [    STEP_W-1:0] xr_step_r;
  logic [AXI_DATA_W-1:0] xr_beat_r;
  logic [AXI_DATA_W-1:0] xr_merged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xr_valid_r <= 1'b0;
    end else begin
      xr_valid_r <= xq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xq_valid_r) begin
      xr_zero_r <= xq_zero_r;
      xr_end_r  <= xq_end_r;
      xr_lane_r <= xq_lane_r;
      xr_step_r <= xq_step_r;
      xr_used_r <= xq_used_r;
    end
  end

  always_comb begin
    xr_merged = xr_beat_r;
    for (int x = 0; x < 8; x++) begin
      xr_merged[8*(8*xr_step_r+x)+:8] =
          xr_used_r ? {3'd0, i_xs_rd_data[xr_lane_r][EXP_W*x+:EXP_W]} : 8'd0;
    end
    if (xr_zero_r) xr_merged = '0;
  end

  always_ff @(posedge i_clk) begin
    if (xr_valid_r) xr_beat_r <= xr_end_r ? '0 : xr_merged;
  end

  assign o_dexp_valid = xr_valid_r && xr_end_r;
  assign o_dexp_beat  = xr_merged;

  // Assertions
`ifndef SYNTHESIS
  a_pw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pw_valid_r |-> pw_in_ready);
  a_pmap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pmap_valid |-> i_pmap_count < OUT_COUNT_W'(OUT_DEPTH));
  a_dexp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dexp_valid |-> i_dexp_count < OUT_COUNT_W'(OUT_DEPTH));
  a_pw_eof_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pw_valid && o_pw.eof |-> o_pw.eor);
`endif

endmodule
