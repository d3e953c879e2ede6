// ============================================================================
// kr_dfft_power.sv : channel power and per-cell power accumulation
// ============================================================================

module kr_dfft_power
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ND_MAX     = kr_pkg::ND_MAX,
    parameter int ACC_ADDR_W = $clog2((ND_MAX >= 256) ? 1024 : 4 * ND_MAX)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [LOG2_SIZE_W-1:0] i_log2_nd,
    input  logic        [   LOG2_R_W-1:0] i_log2_r,
    // Channel samples, never stalled
    input  logic                          i_valid,
    input  logic signed [      FFT_W-1:0] i_re,
    input  logic signed [      FFT_W-1:0] i_im,
    input  logic        [      EXP_W-1:0] i_exp,
    input  logic        [  LANE_CH_W-1:0] i_ch,
    input  logic        [     DBIN_W-1:0] i_bin,
    input  logic                          i_first_tx,
    input  logic                          i_last_tx,
    input  logic                          i_bank,
    input  logic                          i_job_end,
    // Pulse when a range block has its last TX slot added
    output logic                          o_block_done,
    // Drain read port
    input  logic                          i_drain_rd_en,
    input  logic                          i_drain_bank,
    input  logic        [ ACC_ADDR_W-1:0] i_drain_addr,
    output logic        [    POWER_W-1:0] o_drain_data
);

  localparam int ACC_DEPTH = 1 << ACC_ADDR_W;
  localparam int MAG_W = FFT_W;
  localparam int HALF_W = 12;
  localparam int SQ_W = 2 * HALF_W + 1;
  localparam int S_W = 50;
  localparam int MSB_W = 6;
  localparam int TR_DEPTH = 128;
  localparam int TR_ADDR_W = $clog2(TR_DEPTH);
  localparam int MID_SHIFT = HALF_W + 1;
  localparam int NHALF = 2;
  localparam int NBANK = 2;
  localparam int RL_W = LOG2_R_MAX - 1;
  localparam int LANE_RBINS = 1 << RL_W;

  // Side information that travels with a sample
  typedef struct packed {
    logic [EXP_W-1:0]     exp;
    logic [LANE_CH_W-1:0] ch;
    logic [DBIN_W-1:0]    bin;
    logic                 first_tx;
    logic                 last_tx;
    logic                 bank;
    logic                 job_end;
  } side_t;

  localparam int NSTAGE = 8;

  logic  [NSTAGE-1:0] valid_r;
  side_t [NSTAGE-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[NSTAGE-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= '{i_exp, i_ch, i_bin, i_first_tx, i_last_tx, i_bank, i_job_end};
    for (int s = 1; s < NSTAGE; s++) side_r[s] <= side_r[s-1];
  end

  // ==========================================================================
  // Squared magnitude from 12 x 12 partial products
  // ==========================================================================

  logic [MAG_W-1:0] abs_re_r;
  logic [MAG_W-1:0] abs_im_r;

  always_ff @(posedge i_clk) begin
    abs_re_r <= i_re[FFT_W-1] ? MAG_W'(-i_re) : MAG_W'(i_re);
    abs_im_r <= i_im[FFT_W-1] ? MAG_W'(-i_im) : MAG_W'(i_im);
  end

  logic [2*HALF_W-1:0] re_hh_r;
  logic [2*HALF_W-1:0] re_hl_r;
  logic [2*HALF_W-1:0] re_ll_r;
  logic [2*HALF_W-1:0] im_hh_r;
  logic [2*HALF_W-1:0] im_hl_r;
  logic [2*HALF_W-1:0] im_ll_r;

  always_ff @(posedge i_clk) begin
    re_hh_r <= abs_re_r[MAG_W-1:HALF_W] * abs_re_r[MAG_W-1:HALF_W];
    re_hl_r <= abs_re_r[MAG_W-1:HALF_W] * abs_re_r[HALF_W-1:0];
    re_ll_r <= abs_re_r[HALF_W-1:0] * abs_re_r[HALF_W-1:0];
    im_hh_r <= abs_im_r[MAG_W-1:HALF_W] * abs_im_r[MAG_W-1:HALF_W];
    im_hl_r <= abs_im_r[MAG_W-1:HALF_W] * abs_im_r[HALF_W-1:0];
    im_ll_r <= abs_im_r[HALF_W-1:0] * abs_im_r[HALF_W-1:0];
  end

  logic [SQ_W-1:0] high_r;
  logic [SQ_W-1:0] mid_r;
  logic [SQ_W-1:0] low_r;

  always_ff @(posedge i_clk) begin
    high_r <= SQ_W'(re_hh_r) + SQ_W'(im_hh_r);
    mid_r  <= SQ_W'(re_hl_r) + SQ_W'(im_hl_r);
    low_r  <= SQ_W'(re_ll_r) + SQ_W'(im_ll_r);
  end

  // s = high x 2^24 + mid x 2^13 + low, added in two narrow steps
  logic [SQ_W:0] part_r;
  logic [SQ_W-1:0] part_high_r;
  logic [MID_SHIFT-1:0] part_low_r;

  always_ff @(posedge i_clk) begin
    part_r      <= (SQ_W + 1)'(mid_r) + (SQ_W + 1)'(low_r >> MID_SHIFT);
    part_high_r <= high_r;
    part_low_r  <= low_r[MID_SHIFT-1:0];
  end

  logic [S_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    square_r <= {
      (S_W - 2 * HALF_W)'(part_high_r) + (S_W - 2 * HALF_W)'(part_r >> (2 * HALF_W - MID_SHIFT)),
      part_r[2*HALF_W-MID_SHIFT-1:0],
      part_low_r
    };
  end

  // ==========================================================================
  // Conversion to a power word
  // ==========================================================================

  logic [  S_W-1:0] norm_square_r;
  logic [MSB_W-1:0] msb_r;
  logic             zero_r;

  always_ff @(posedge i_clk) begin
    norm_square_r <= square_r;
    zero_r        <= (square_r == '0);
    msb_r         <= '0;
    for (int b = 0; b < S_W; b++) begin
      if (square_r[b]) msb_r <= MSB_W'(b);
    end
  end

  // Exponent of P = s x 2^(2E) and the shift that leaves 26 bits
  logic [      S_W-1:0] shift_square_r;
  logic                 shift_left_r;
  logic [    MSB_W-1:0] shift_amount_r;
  logic [POWER_EXP_W:0] shift_exp_r;
  logic                 shift_zero_r;

  always_ff @(posedge i_clk) begin
    logic [POWER_EXP_W:0] top;
    top = 7'(msb_r) + 7'({side_r[5].exp, 1'b0});
    shift_square_r <= norm_square_r;
    shift_zero_r   <= zero_r;
    if (top <= 7'd25) begin
      shift_exp_r    <= '0;
      shift_left_r   <= 1'b1;
      shift_amount_r <= 6'({side_r[5].exp, 1'b0});
    end else begin
      shift_exp_r <= top - 7'd25;
      if (msb_r >= 6'd25) begin
        shift_left_r   <= 1'b0;
        shift_amount_r <= msb_r - 6'd25;
      end else begin
        shift_left_r   <= 1'b1;
        shift_amount_r <= 6'd25 - msb_r;
      end
    end
  end

  logic [POWER_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    logic [POWER_MANT_W-1:0] mantissa;
    mantissa = POWER_MANT_W'(shift_left_r ? (shift_square_r << shift_amount_r) :
                                            (shift_square_r >> shift_amount_r));
    if (shift_zero_r) word_r <= '0;
    else if (shift_exp_r > 7'd63) word_r <= '1;
    else word_r <= {shift_exp_r[POWER_EXP_W-1:0], mantissa};
  end

  // ==========================================================================
  // Transpose per Doppler bin, RX major
  // ==========================================================================

  logic                  word_valid;
  side_t                 word_side;
  logic  [LANE_CH_W-1:0] last_ch;

  assign word_valid = valid_r[NSTAGE-1];
  assign word_side  = side_r[NSTAGE-1];
  assign last_ch    = LANE_CH_W'((1 << (LOG2_CH_W'(i_log2_r) + LOG2_CH_W'(BEAT_SEL_W))) - 1);

  logic  [    NHALF-1:0] half_full_r;
  logic                  half_wr_r;
  logic                  half_rd_r;
  side_t [    NHALF-1:0] half_side_r;
  logic  [LANE_CH_W-1:0] tr_count_r;
  logic                  tr_read;
  logic  [TR_ADDR_W-1:0] tr_rd_addr;
  logic  [  POWER_W-1:0] tr_rd_data;
  logic  [     RL_W-1:0] rl_count;
  logic  [ LOG2_R_W-1:0] rl_bits;

  assign rl_bits = i_log2_r - 1'b1;
  assign tr_read = half_full_r[half_rd_r];
  assign rl_count = RL_W'(tr_count_r & ((LANE_CH_W'(1) << rl_bits) - 1'b1));

  // Entry rl x 16 + x is read in the order x, then rl
  assign tr_rd_addr = {half_rd_r, rl_count, RX_W'(tr_count_r >> rl_bits)};

  // One register file, though under the flop limit. Writes fill one half
  // while reads empty the other, so a read never meets the word being written.
  kr_ram_1r1w #(
      .DEPTH        (TR_DEPTH),
      .WIDTH        (POWER_W),
      .FLOP_MAX_BITS(0)
  ) u_transpose (
      .i_clk    (i_clk),
      .i_wr_en  (word_valid),
      .i_wr_addr({half_wr_r, word_side.ch}),
      .i_wr_data(word_r),
      .i_rd_en  (tr_read),
      .i_rd_addr(tr_rd_addr),
      .o_rd_data(tr_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_full_r <= '0;
      half_wr_r   <= 1'b0;
      half_rd_r   <= 1'b0;
      tr_count_r  <= '0;
    end else begin
      if (word_valid && word_side.ch == last_ch) begin
        half_full_r[half_wr_r] <= 1'b1;
        half_wr_r              <= !half_wr_r;
      end
      if (tr_read) begin
        tr_count_r <= tr_count_r + 1'b1;
        if (tr_count_r == last_ch) begin
          tr_count_r             <= '0;
          half_full_r[half_rd_r] <= 1'b0;
          half_rd_r              <= !half_rd_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_valid && word_side.ch == last_ch) half_side_r[half_wr_r] <= word_side;
  end

  // ==========================================================================
  // Accumulation, two-cycle loop per cell
  // ==========================================================================

  logic                               t1_first_tx_r;
  logic                               t1_last_tx_r;
  logic                               t1_bank_r;
  logic                               t1_job_end_r;
  logic                               t1_valid_r;
  logic [      RL_W-1:0]              t1_rl_r;
  logic                               t1_first_rx_r;
  logic                               t1_last_rx_r;
  logic                               t1_last_r;
  logic [ACC_ADDR_W-1:0]              t1_addr_r;
  logic [ACC_ADDR_W-1:0]              acc_addr;
  logic [     NBANK-1:0]              acc_rd_en;
  logic [     NBANK-1:0][POWER_W-1:0] acc_rd_data;

  assign acc_addr = ACC_ADDR_W'((11'(rl_count) << i_log2_nd) | 11'(half_side_r[half_rd_r].bin));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= tr_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tr_read) begin
      t1_first_tx_r <= half_side_r[half_rd_r].first_tx;
      t1_last_tx_r  <= half_side_r[half_rd_r].last_tx;
      t1_bank_r     <= half_side_r[half_rd_r].bank;
      t1_job_end_r  <= half_side_r[half_rd_r].job_end;
      t1_rl_r       <= rl_count;
      t1_first_rx_r <= (tr_count_r >> rl_bits) == '0;
      t1_last_rx_r  <= (tr_count_r >> rl_bits) == LANE_CH_W'(NRX - 1);
      t1_last_r     <= (tr_count_r == last_ch);
      t1_addr_r     <= acc_addr;
    end
  end

  // Stage 1 orders the operands by exponent and aligns the smaller one. Both
  // differences and both shifts are formed before the pick, to keep the loop
  // through acc_r to one subtract and one shifter.
  logic [  LANE_RBINS-1:0][POWER_W-1:0] acc_r;
  logic [     POWER_W-1:0]              acc_in;
  logic [ POWER_EXP_W-1:0]              acc_exp;
  logic [ POWER_EXP_W-1:0]              word_exp;
  logic [   POWER_EXP_W:0]              acc_minus_word;
  logic [ POWER_EXP_W-1:0]              word_minus_acc;
  logic                                 acc_larger;
  logic [POWER_MANT_W-1:0]              acc_aligned;
  logic [POWER_MANT_W-1:0]              word_aligned;

  always_comb begin
    if (!t1_first_rx_r) acc_in = acc_r[t1_rl_r];
    else if (t1_first_tx_r) acc_in = '0;
    else acc_in = acc_rd_data[t1_bank_r];
  end

  assign acc_exp        = acc_in[POWER_W-1-:POWER_EXP_W];
  assign word_exp       = tr_rd_data[POWER_W-1-:POWER_EXP_W];
  assign acc_minus_word = {1'b0, acc_exp} - {1'b0, word_exp};
  assign word_minus_acc = word_exp - acc_exp;
  assign acc_larger     = !acc_minus_word[POWER_EXP_W];
  assign acc_aligned    = acc_in[POWER_MANT_W-1:0] >> word_minus_acc;
  assign word_aligned   = tr_rd_data[POWER_MANT_W-1:0] >> acc_minus_word[POWER_EXP_W-1:0];

  logic                    s1_valid_r;
  logic [ POWER_EXP_W-1:0] s1_exp_r;
  logic [ POWER_EXP_W-1:0] s1_exp_next_r;
  logic                    s1_exp_max_r;
  logic [POWER_MANT_W-1:0] s1_big_r;
  logic [POWER_MANT_W-1:0] s1_small_r;
  logic [        RL_W-1:0] s1_rl_r;
  logic                    s1_write_r;
  logic                    s1_done_r;
  logic                    s1_bank_r;
  logic [  ACC_ADDR_W-1:0] s1_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= t1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      if (acc_larger) begin
        s1_exp_r      <= acc_exp;
        s1_exp_next_r <= acc_exp + 1'b1;
        s1_exp_max_r  <= acc_exp == '1;
        s1_big_r      <= acc_in[POWER_MANT_W-1:0];
        s1_small_r    <= word_aligned;
      end else begin
        s1_exp_r      <= word_exp;
        s1_exp_next_r <= word_exp + 1'b1;
        s1_exp_max_r  <= word_exp == '1;
        s1_big_r      <= tr_rd_data[POWER_MANT_W-1:0];
        s1_small_r    <= acc_aligned;
      end
      s1_rl_r    <= t1_rl_r;
      s1_write_r <= t1_last_rx_r;
      s1_done_r  <= t1_last_r && t1_job_end_r && t1_last_tx_r;
      s1_bank_r  <= t1_bank_r;
      s1_addr_r  <= t1_addr_r;
    end
  end

  // Stage 2 adds and renormalizes a carry
  logic [POWER_MANT_W:0] sum;
  logic [POWER_W-1:0] result;

  always_comb begin
    sum = (POWER_MANT_W + 1)'(s1_big_r) + (POWER_MANT_W + 1)'(s1_small_r);
    if (!sum[POWER_MANT_W]) result = {s1_exp_r, sum[POWER_MANT_W-1:0]};
    else if (s1_exp_max_r) result = '1;
    else result = {s1_exp_next_r, sum[POWER_MANT_W:1]};
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) acc_r[s1_rl_r] <= result;
  end

  // Registered accumulator write, so that the macro load stays off the loop.
  // The block completes a cycle later to match.
  logic                  wr_en_r;
  logic                  wr_done_r;
  logic                  wr_bank_r;
  logic [ACC_ADDR_W-1:0] wr_addr_r;
  logic [   POWER_W-1:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r      <= 1'b0;
      wr_done_r    <= 1'b0;
      o_block_done <= 1'b0;
    end else begin
      wr_en_r      <= s1_valid_r && s1_write_r;
      wr_done_r    <= s1_valid_r && s1_done_r;
      o_block_done <= wr_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_write_r) begin
      wr_bank_r <= s1_bank_r;
      wr_addr_r <= s1_addr_r;
      wr_data_r <= result;
    end
  end

  // ==========================================================================
  // Accumulator banks
  // ==========================================================================

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_acc
    logic                  drain_here;
    logic                  fetch_here;
    logic [ACC_ADDR_W-1:0] rd_addr;

    assign drain_here = i_drain_rd_en && i_drain_bank == 1'(bank);
    assign fetch_here = tr_read && (tr_count_r >> rl_bits) == '0 &&
                        !half_side_r[half_rd_r].first_tx &&
                        half_side_r[half_rd_r].bank == 1'(bank);
    assign acc_rd_en[bank] = drain_here || fetch_here;
    assign rd_addr = drain_here ? i_drain_addr : acc_addr;

    kr_ram_1r1w #(
        .DEPTH(ACC_DEPTH),
        .WIDTH(POWER_W)
    ) u_acc (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r && wr_bank_r == 1'(bank)),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_data_r),
        .i_rd_en  (acc_rd_en[bank]),
        .i_rd_addr(rd_addr),
        .o_rd_data(acc_rd_data[bank])
    );

    // Assertions
`ifndef SYNTHESIS
    a_no_port_clash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drain_here && fetch_here));
`endif
  end

  // The drain reads the bank it names on the following cycle
  logic drain_bank_r;

  always_ff @(posedge i_clk) begin
    if (i_drain_rd_en) drain_bank_r <= i_drain_bank;
  end

  assign o_drain_data = acc_rd_data[drain_bank_r];

  // Assertions
`ifndef SYNTHESIS
  a_transpose_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_valid |-> !half_full_r[half_wr_r]);
`endif

endmodule
