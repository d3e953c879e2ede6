// ============================================================================
// kr_cube_stage.sv : SECDED-protected staging FIFO
// ============================================================================

module kr_cube_stage
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Write side
    input  logic                             i_push,
    input  stage_entry_t                     i_entry,
    input  logic         [      AHEAD_W-1:0] i_ahead,
    output logic                             o_ready,
    // Read side, corrected
    output logic                             o_valid,
    input  logic                             i_pop,
    output stage_entry_t                     o_entry,
    output logic         [STAGE_COUNT_W-1:0] o_count,
    // ECC events of each entry read
    output logic                             o_ecc_valid,
    output logic         [        CTX_W-1:0] o_ecc_ctx,
    output logic         [  ECC_COUNT_W-1:0] o_ecc_corr,
    output logic         [  ECC_COUNT_W-1:0] o_ecc_uncorr
);

  localparam int TOP = ECC_WORDS - 1;

  // ==========================================================================
  // Encoder register
  // ==========================================================================

  logic        [   ECC_WORDS-1:0][SECDED_CHECK_W-1:0] check;
  logic                                               enc_valid_r;
  stage_word_t                                        enc_word_r;
  logic                                               fifo_ready;
  logic        [FIFO_COUNT_W-1:0]                     fifo_count;

  for (genvar word = 0; word < ECC_WORDS; word++) begin : g_enc
    localparam int WIDTH = (word == TOP) ? ECC_TOP_W : ECC_WORD_W;

    kr_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .i_data (i_entry[word*ECC_WORD_W+:WIDTH]),
        .o_check(check[word])
    );
  end

  // The entry reaches the RAM a cycle after it is pushed, so room is kept
  // for the one in the encoder register. Room is also kept for the entries
  // still in the packer, which cannot stall.
  logic room;

  assign room    = ((STAGE_COUNT_W'(fifo_count) + STAGE_COUNT_W'(enc_valid_r)) <
                    STAGE_COUNT_W'(STAGE_DEPTH));
  assign o_ready = ((STAGE_COUNT_W'(fifo_count) + STAGE_COUNT_W'(enc_valid_r) +
                     STAGE_COUNT_W'(i_ahead)) < STAGE_COUNT_W'(STAGE_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_valid_r <= 1'b0;
    end else begin
      enc_valid_r <= i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      enc_word_r.entry <= i_entry;
      enc_word_r.check <= check;
    end
  end

  // ==========================================================================
  // Staging FIFO
  // ==========================================================================

  logic        fifo_valid;
  logic        fifo_pop;
  stage_word_t fifo_word;

  kr_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(stage_word_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enc_valid_r),
      .o_ready(fifo_ready),
      .i_data (enc_word_r),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_word),
      .o_count(fifo_count)
  );

  // ==========================================================================
  // Decoder stages
  // ==========================================================================

  logic                 d1_valid_r;
  logic                 d1_load;
  logic                 d2_valid_r;
  logic                 d2_load;
  stage_entry_t         corrected;
  logic         [TOP:0] corr_flag;
  logic         [TOP:0] uncorr_flag;
  stage_entry_t         d2_entry_r;
  logic         [TOP:0] d2_corr_r;
  logic         [TOP:0] d2_uncorr_r;

  assign d2_load  = d1_valid_r && (!d2_valid_r || i_pop);
  assign fifo_pop = !d1_valid_r || d2_load;
  assign d1_load  = fifo_valid && fifo_pop;

  for (genvar word = 0; word < ECC_WORDS; word++) begin : g_dec
    localparam int WIDTH = (word == TOP) ? ECC_TOP_W : ECC_WORD_W;

    kr_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .i_clk        (i_clk),
        .i_load       (d1_load),
        .i_data       (fifo_word.entry[word*ECC_WORD_W+:WIDTH]),
        .i_check      (fifo_word.check[word]),
        .o_data       (corrected[word*ECC_WORD_W+:WIDTH]),
        .o_corrected  (corr_flag[word]),
        .o_uncorrected(uncorr_flag[word])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      if (d1_load) d1_valid_r <= 1'b1;
      else if (d2_load) d1_valid_r <= 1'b0;
      if (d2_load) d2_valid_r <= 1'b1;
      else if (i_pop) d2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_load) begin
      d2_entry_r  <= corrected;
      d2_corr_r   <= corr_flag;
      d2_uncorr_r <= uncorr_flag;
    end
  end

  assign o_valid = d2_valid_r;
  assign o_entry = d2_entry_r;
  assign o_count = STAGE_COUNT_W'(fifo_count) + STAGE_COUNT_W'(enc_valid_r) +
                   STAGE_COUNT_W'(d1_valid_r) + STAGE_COUNT_W'(d2_valid_r);

  // ==========================================================================
  // ECC event counts
  // ==========================================================================

  // An uncorrected top codeword leaves the context bits in doubt, so its
  // events go to the context of the entry before it.
  logic                   d2_new_r;
  logic [      CTX_W-1:0] event_ctx;
  logic [      CTX_W-1:0] prev_ctx_r;
  logic                   ecc_valid_r;
  logic [      CTX_W-1:0] ecc_ctx_r;
  logic [ECC_COUNT_W-1:0] ecc_corr_r;
  logic [ECC_COUNT_W-1:0] ecc_uncorr_r;
  logic [ECC_COUNT_W-1:0] corr_total;
  logic [ECC_COUNT_W-1:0] uncorr_total;

  assign event_ctx = d2_uncorr_r[TOP] ? prev_ctx_r : d2_entry_r.ctx;

  always_comb begin
    corr_total   = '0;
    uncorr_total = '0;
    for (int word = 0; word < ECC_WORDS; word++) begin
      corr_total   = corr_total + ECC_COUNT_W'(d2_corr_r[word]);
      uncorr_total = uncorr_total + ECC_COUNT_W'(d2_uncorr_r[word]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_new_r     <= 1'b0;
      prev_ctx_r   <= '0;
      ecc_valid_r  <= 1'b0;
      ecc_ctx_r    <= '0;
      ecc_corr_r   <= '0;
      ecc_uncorr_r <= '0;
    end else begin
      d2_new_r    <= d2_load;
      ecc_valid_r <= d2_new_r && ((d2_corr_r | d2_uncorr_r) != '0);
      if (d2_new_r) begin
        prev_ctx_r   <= event_ctx;
        ecc_ctx_r    <= event_ctx;
        ecc_corr_r   <= corr_total;
        ecc_uncorr_r <= uncorr_total;
      end
    end
  end

  assign o_ecc_valid  = ecc_valid_r;
  assign o_ecc_ctx    = ecc_ctx_r;
  assign o_ecc_corr   = ecc_corr_r;
  assign o_ecc_uncorr = ecc_uncorr_r;

  // Assertions
`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) !i_rst_n || !enc_valid_r || fifo_ready);
  a_push_room :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || room);
  a_pop_valid :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || d2_valid_r);
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_entry
  ));
  a_held_bound :
  assert property (@(posedge i_clk) !i_rst_n || (o_count <= STAGE_COUNT_W'(STAGE_DEPTH + 2)));
  a_flags_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || !d2_valid_r || ((d2_corr_r & d2_uncorr_r) == '0));
`endif

endmodule
