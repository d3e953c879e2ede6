// ============================================================================
// kr_dfft_lane_out.sv : output buffer, Doppler exponents and packing
// ============================================================================

module kr_dfft_lane_out
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ND_MAX     = kr_pkg::ND_MAX,
    parameter int BEAT_DEPTH = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Frame
    input  logic        [  LOG2_SIZE_W-1:0] i_log2_nd,
    input  logic        [     LOG2_R_W-1:0] i_log2_r,
    input  logic        [     NUM_TX_W-1:0] i_num_tx,
    input  cube_mant_e                      i_mant,
    // Job exponents from the reader
    input  logic                            i_exp_valid,
    input  logic        [    JOB_EXP_W-1:0] i_exp,
    output logic                            o_exp_space,
    // SDF core output
    input  logic                            i_valid,
    output logic                            o_ready,
    input  logic signed [        FFT_W-1:0] i_re,
    input  logic signed [        FFT_W-1:0] i_im,
    input  logic        [       DBIN_W-1:0] i_bin,
    input  logic        [    LANE_CH_W-1:0] i_ch,
    input  logic                            i_flush,
    // Channel samples to the power path
    input  logic        [BLOCK_COUNT_W-1:0] i_power_blocks_out,
    output logic                            o_pw_valid,
    output logic signed [        FFT_W-1:0] o_pw_re,
    output logic signed [        FFT_W-1:0] o_pw_im,
    output logic        [        EXP_W-1:0] o_pw_exp,
    output logic        [    LANE_CH_W-1:0] o_pw_ch,
    output logic        [       DBIN_W-1:0] o_pw_bin,
    output logic                            o_pw_first_tx,
    output logic                            o_pw_last_tx,
    output logic                            o_pw_bank,
    output logic                            o_pw_job_end,
    // Half elements, M-bit values sign-extended in 16-bit fields
    output logic                            o_beat_valid,
    input  logic                            i_beat_ready,
    output logic        [   AXI_DATA_W-1:0] o_beat,
    // Doppler exponent store
    input  logic        [BLOCK_COUNT_W-1:0] i_exp_blocks_out,
    output logic                            o_exp_block_done,
    input  logic                            i_xs_rd_en,
    input  logic        [    XS_ADDR_W-1:0] i_xs_rd_addr,
    output logic        [         XS_W-1:0] o_xs_rd_data
);

  localparam int WORDS_MAX = (ND_MAX >= 256) ? 2048 : 8 * ND_MAX;
  localparam int WORD_ADDR_W = $clog2(WORDS_MAX);
  localparam int WORD_W = BEAT_SAMPLES * 2 * FFT_W;
  localparam int ETAB_DEPTH = WORDS_MAX / 8;
  localparam int ETAB_ADDR_W = $clog2(ETAB_DEPTH);
  localparam int ETAB_W = BEAT_SAMPLES * DOP_EXP_W;
  localparam int XS_BANK = NTX_MAX << XS_TX_LOG2;
  localparam int NSLOT = 4;
  localparam int SLOT_W = $clog2(NSLOT);
  localparam int SLOT_COUNT_W = $clog2(NSLOT + 1);
  localparam int NBANK = 2;
  localparam int READ_WAIT = 2;
  localparam int WAIT_W = $clog2(READ_WAIT + 1);
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);

  logic [  JOB_LEN_W-1:0] job_len;
  logic [JOB_WORDS_W-1:0] job_words;
  logic [  LOG2_CH_W-1:0] log2_ch;

  assign log2_ch   = 3'(i_log2_r) + 3'd3;
  assign job_len   = 15'(1) << (4'(i_log2_nd) + 4'(log2_ch));
  assign job_words = 12'(1) << (4'(i_log2_nd) + 4'(i_log2_r));

  function automatic logic [DBIN_W-1:0] bit_reverse(input logic [DBIN_W-1:0] value,
                                                    input logic [LOG2_SIZE_W-1:0] width);
    logic [DBIN_W-1:0] mirrored;
    for (int i = 0; i < DBIN_W; i++) mirrored[i] = value[DBIN_W-1-i];
    return mirrored >> (LOG2_SIZE_W'(DBIN_W) - width);
  endfunction

  // Exponent of a 24-bit value packed to M bits, max(0, bits - M)
  function automatic logic [DOP_EXP_W-1:0] value_exp(input logic signed [FFT_W-1:0] value,
                                                     input int width);
    logic [FFT_W-2:0] magnitude;
    logic [DOP_EXP_W-1:0] exponent;
    magnitude = value[FFT_W-1] ? ~value[FFT_W-2:0] : value[FFT_W-2:0];
    exponent  = '0;
    for (int b = width - 1; b < FFT_W - 1; b++) begin
      if (magnitude[b]) exponent = DOP_EXP_W'(b - (width - 2));
    end
    return exponent;
  endfunction

  function automatic logic [DOP_EXP_W-1:0] mant_exp(input logic signed [FFT_W-1:0] value,
                                                    input cube_mant_e mode);
    case (mode)
      MANT_12: return value_exp(value, 12);
      MANT_8:  return value_exp(value, 8);
      default: return value_exp(value, PACK_W);
    endcase
  endfunction

  // Mantissa width, registered next to its users
  cube_mant_e mant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mant_r <= MANT_16;
    end else begin
      mant_r <= i_mant;
    end
  end

  // ==========================================================================
  // Job exponent ring
  // ==========================================================================

  logic [       NSLOT-1:0][JOB_EXP_W-1:0] ring_r;
  logic [      SLOT_W-1:0]                ring_wr_r;
  logic [SLOT_COUNT_W-1:0]                ring_count_r;
  logic                                   read_job_done;

  assign o_exp_space = ring_count_r < SLOT_COUNT_W'(NSLOT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wr_r    <= '0;
      ring_count_r <= '0;
    end else begin
      if (i_exp_valid) ring_wr_r <= ring_wr_r + 1'b1;
      ring_count_r <= ring_count_r + SLOT_COUNT_W'(i_exp_valid) - SLOT_COUNT_W'(read_job_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_exp_valid) ring_r[ring_wr_r] <= i_exp;
  end

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic [ LANE_TOTAL_W-1:0]                wr_count_r;
  logic [     NUM_TX_W-1:0]                wr_tx_r;
  logic [      BLOCK_W-1:0]                wr_block_r;
  logic                                    wr_mode_r;
  logic [       SLOT_W-1:0]                wr_slot_r;
  logic [ BEAT_SAMPLES-2:0][  2*FFT_W-1:0] word_r;
  logic [ BEAT_SAMPLES-2:0][DOP_EXP_W-1:0] word_exp_r;

  logic                                    rd_busy_r;
  logic [  JOB_WORDS_W-1:0]                rd_seq_r;

  logic [   WORD_SEQ_W-1:0]                wr_word;
  logic [       DBIN_W-1:0]                wr_pos;
  logic [       DBIN_W-1:0]                wr_bin;
  logic [WORD_IN_BIN_W-1:0]                wr_word_in_bin;
  logic                                    wr_ok;
  logic                                    power_ok;
  logic                                    take;
  logic                                    take_data;
  logic                                    word_done;
  logic                                    job_done;
  logic [    DOP_EXP_W-1:0]                sample_exp;

  assign wr_word        = 11'(wr_count_r >> 3);
  assign wr_pos         = 9'(wr_count_r >> log2_ch);
  assign wr_bin         = bit_reverse(wr_pos, i_log2_nd);
  assign wr_word_in_bin = 3'(i_ch >> 3);

  // A word may be written once the job being read has read its address
  assign wr_ok          = !rd_busy_r || (12'(wr_word) < rd_seq_r);
  assign power_ok       = (wr_tx_r != '0) || (11'(wr_block_r) < i_power_blocks_out + 11'd2);
  assign o_ready        = i_flush || (wr_ok && power_ok);
  assign take           = i_valid && o_ready;
  assign take_data      = take && !i_flush;
  assign word_done      = take_data && (i_ch[BEAT_SEL_W-1:0] == '1);
  assign job_done       = take_data && (15'(wr_count_r) == job_len - 1'b1);

  assign sample_exp     = (mant_exp(i_re, mant_r) > mant_exp(i_im, mant_r)) ?
                          mant_exp(i_re, mant_r) : mant_exp(i_im, mant_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_count_r <= '0;
      wr_tx_r    <= '0;
      wr_block_r <= '0;
      wr_mode_r  <= 1'b0;
      wr_slot_r  <= '0;
    end else if (take_data) begin
      wr_count_r <= wr_count_r + 1'b1;
      if (job_done) begin
        wr_count_r <= '0;
        wr_mode_r  <= !wr_mode_r;
        wr_slot_r  <= wr_slot_r + 1'b1;
        if (wr_tx_r == i_num_tx - 1'b1) begin
          wr_tx_r    <= '0;
          wr_block_r <= wr_block_r + 1'b1;
        end else begin
          wr_tx_r <= wr_tx_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_data && i_ch[BEAT_SEL_W-1:0] != '1) begin
      word_r[i_ch[BEAT_SEL_W-1:0]]     <= {i_im, i_re};
      word_exp_r[i_ch[BEAT_SEL_W-1:0]] <= sample_exp;
    end
  end

  // Even jobs are stored in bin order, odd jobs in output order. The write
  // port is registered, so a word lands a cycle after it is complete, which
  // is still before the read of the next job starts.
  logic                   buf_wr_en;
  logic [WORD_ADDR_W-1:0] buf_wr_addr;
  logic [     WORD_W-1:0] buf_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_en <= 1'b0;
    end else begin
      buf_wr_en <= word_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_done) begin
      buf_wr_addr <= WORD_ADDR_W'(((wr_mode_r ? 12'(wr_pos) : 12'(wr_bin)) << i_log2_r) |
                                  12'(wr_word_in_bin));
      buf_wr_data <= {i_im, i_re, word_r};
    end
  end

  // ==========================================================================
  // Doppler block exponent, read-modify-write per group of 8 bins
  // ==========================================================================

  logic                                   et_valid_r;
  logic                                   et_first_r;
  logic                                   et_bank_r;
  logic [ ETAB_ADDR_W-1:0]                et_addr_r;
  logic [BEAT_SAMPLES-1:0][DOP_EXP_W-1:0] et_new_r;
  logic [ ETAB_ADDR_W-1:0]                et_addr;

  assign et_addr = ETAB_ADDR_W'((12'(wr_bin >> 3) << i_log2_r) | 12'(wr_word_in_bin));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      et_valid_r <= 1'b0;
    end else begin
      et_valid_r <= word_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_done) begin
      et_first_r <= (wr_bin[DGROUP_LOG2-1:0] == '0);
      et_bank_r  <= wr_mode_r;
      et_addr_r  <= et_addr;
      et_new_r   <= {sample_exp, word_exp_r};
    end
  end

  // One table per bank, so the job being written and the job being read
  // never share a read port
  logic [       NBANK-1:0]                  et_rd_en;
  logic [       NBANK-1:0][ETAB_ADDR_W-1:0] et_rd_addr;
  logic [       NBANK-1:0][     ETAB_W-1:0] et_rd_data;
  logic [       NBANK-1:0]                  et_wr_en;
  logic [BEAT_SAMPLES-1:0][  DOP_EXP_W-1:0] et_merged;
  logic                                     rd_issue;
  logic                                     rd_mode_r;
  logic [ ETAB_ADDR_W-1:0]                  rd_et_addr;

  always_comb begin
    for (int k = 0; k < BEAT_SAMPLES; k++) begin
      logic [DOP_EXP_W-1:0] old_exp;
      old_exp      = et_rd_data[et_bank_r][DOP_EXP_W*k+:DOP_EXP_W];
      et_merged[k] = (et_first_r || et_new_r[k] > old_exp) ? et_new_r[k] : old_exp;
    end
  end

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_etab
    assign et_rd_en[bank]   = (word_done && wr_mode_r == 1'(bank)) ||
                              (rd_issue && rd_mode_r == 1'(bank));
    assign et_rd_addr[bank] = (rd_issue && rd_mode_r == 1'(bank)) ? rd_et_addr : et_addr;
    assign et_wr_en[bank] = et_valid_r && et_bank_r == 1'(bank);

    kr_ram_1r1w #(
        .DEPTH(ETAB_DEPTH),
        .WIDTH(ETAB_W)
    ) u_etab (
        .i_clk    (i_clk),
        .i_wr_en  (et_wr_en[bank]),
        .i_wr_addr(et_addr_r),
        .i_wr_data(et_merged),
        .i_rd_en  (et_rd_en[bank]),
        .i_rd_addr(et_rd_addr[bank]),
        .o_rd_data(et_rd_data[bank])
    );
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  // One port serves both sides. A word is written at most every eighth
  // cycle, and a read is held back in that cycle, so the write needs no
  // buffer and the read side keeps seven cycles in eight.
  logic [WORD_ADDR_W-1:0] buf_rd_addr;
  logic [     WORD_W-1:0] buf_rd_data;

  kr_ram_1rw #(
      .DEPTH(WORDS_MAX),
      .WIDTH(WORD_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_en     (buf_wr_en || rd_issue),
      .i_wr     (buf_wr_en),
      .i_addr   (buf_wr_en ? buf_wr_addr : buf_rd_addr),
      .i_wr_data(buf_wr_data),
      .o_rd_data(buf_rd_data)
  );

  // ==========================================================================
  // Read side
  // ==========================================================================

  logic [       WAIT_W-1:0] rd_wait_r;
  logic [     NUM_TX_W-1:0] rd_tx_r;
  logic [      BLOCK_W-1:0] rd_block_r;
  logic [       SLOT_W-1:0] rd_slot_r;
  logic [       DBIN_W-1:0] rd_bin;
  logic [WORD_IN_BIN_W-1:0] rd_word_in_bin;
  logic [ BEAT_COUNT_W-1:0] beat_count;
  logic                     credit;
  logic                     exp_bank_free;

  assign rd_bin = 9'(rd_seq_r >> i_log2_r);
  assign rd_word_in_bin = 3'(rd_seq_r & ((12'd1 << i_log2_r) - 1'b1));
  // The buffer address of the next read is computed a cycle ahead and held in
  // a register, because it drives every macro of the output buffer. Word 0 of
  // a job has address 0 in both orders.
  logic [JOB_WORDS_W-1:0] next_seq;
  logic [DBIN_W-1:0] next_bin;
  logic [WORD_IN_BIN_W-1:0] next_word_in_bin;
  logic [WORD_ADDR_W-1:0] next_buf_rd_addr;
  logic [WORD_ADDR_W-1:0] buf_rd_addr_r;

  assign next_seq = rd_seq_r + 12'd1;
  assign next_bin = 9'(next_seq >> i_log2_r);
  assign next_word_in_bin = 3'(next_seq & ((12'd1 << i_log2_r) - 1'b1));
  assign next_buf_rd_addr = WORD_ADDR_W'(((rd_mode_r ? 12'(bit_reverse(
      next_bin, i_log2_nd
  )) : 12'(next_bin)) << i_log2_r) | 12'(next_word_in_bin));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_rd_addr_r <= '0;
    end else if (job_done) begin
      buf_rd_addr_r <= '0;
    end else if (rd_issue) begin
      buf_rd_addr_r <= next_buf_rd_addr;
    end
  end

  assign buf_rd_addr = buf_rd_addr_r;
  assign rd_et_addr = ETAB_ADDR_W'((12'(rd_bin >> 3) << i_log2_r) | 12'(rd_word_in_bin));

  // Three words can be in the read pipeline
  assign credit = beat_count <= BEAT_COUNT_W'(BEAT_DEPTH - 4);
  assign exp_bank_free = 11'(rd_block_r) < i_exp_blocks_out + 11'd2;
  assign rd_issue = rd_busy_r && (rd_wait_r == '0) && credit && exp_bank_free && !buf_wr_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_seq_r   <= '0;
      rd_wait_r  <= '0;
      rd_mode_r  <= 1'b0;
      rd_tx_r    <= '0;
      rd_block_r <= '0;
      rd_slot_r  <= '0;
    end else begin
      if (rd_wait_r != '0) rd_wait_r <= rd_wait_r - 1'b1;
      if (rd_issue) begin
        rd_seq_r <= rd_seq_r + 1'b1;
        if (rd_seq_r == job_words - 1'b1) rd_busy_r <= 1'b0;
      end

      // The block exponent table settles two cycles after the last sample
      if (job_done) begin
        rd_busy_r  <= 1'b1;
        rd_seq_r   <= '0;
        rd_wait_r  <= WAIT_W'(READ_WAIT);
        rd_mode_r  <= wr_mode_r;
        rd_tx_r    <= wr_tx_r;
        rd_block_r <= wr_block_r;
        rd_slot_r  <= wr_slot_r;
      end
    end
  end

  // RAM data stage
  logic                     r1_valid_r;
  logic [       DBIN_W-1:0] r1_bin_r;
  logic [WORD_IN_BIN_W-1:0] r1_word_r;
  logic                     r1_mode_r;
  logic                     r1_bank_r;
  logic                     r1_last_r;
  logic                     r1_last_tx_r;
  logic [     NUM_TX_W-1:0] r1_tx_r;
  logic [       SLOT_W-1:0] r1_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= rd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      r1_bin_r     <= rd_bin;
      r1_word_r    <= rd_word_in_bin;
      r1_mode_r    <= rd_mode_r;
      r1_bank_r    <= rd_block_r[0];
      r1_last_r    <= (rd_seq_r == job_words - 1'b1);
      r1_last_tx_r <= (rd_tx_r == i_num_tx - 1'b1);
      r1_tx_r      <= rd_tx_r;
      r1_slot_r    <= rd_slot_r;
    end
  end

  // Shift with rounding flag and Doppler exponent X = min(31, E + e_d)
  logic                                          p1_valid_r;
  logic [BEAT_SAMPLES-1:0][      1:0][FFT_W-1:0] p1_floor_r;
  logic [BEAT_SAMPLES-1:0][      1:0]            p1_up_r;
  logic [BEAT_SAMPLES-1:0][EXP_W-1:0]            p1_x_r;
  logic                                          p1_first_r;
  logic [   XS_ADDR_W-1:0]                       p1_xs_addr_r;
  logic                                          p1_last_r;
  logic                                          p1_last_tx_r;

  // The value is shifted before it is rounded, so no carry chain follows
  // the table read. It rounds up where the dropped fraction is over one half,
  // or exactly one half below an odd result.
  function automatic logic round_up(input logic signed [FFT_W-1:0] value,
                                    input logic [DOP_EXP_W-1:0] amount);
    logic [FFT_W-1:0] below_half;
    if (amount == '0) return 1'b0;
    below_half = value & ~({FFT_W{1'b1}} << (amount - 1'b1));
    return value[5'(amount-1'b1)] && (below_half != '0 || value[5'(amount)]);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= r1_valid_r;
    end
  end

  // Store address within a bank, whose top bit is the block parity
  logic [XS_LOCAL_W-1:0] r1_xs_local;

  assign r1_xs_local = (12'(r1_tx_r) << 8) | (12'(r1_word_r >> 1) << (i_log2_nd - 4'd2)) |
                       (12'(r1_bin_r >> 3) << 1) | 12'(r1_word_r[0]);

  // E of RX x in local pair lp sits at entry lp x 16 + x of the ring slot
  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      for (int k = 0; k < 8; k++) begin
        logic [DOP_EXP_W-1:0] doppler_exp;
        logic [    EXP_W-1:0] range_exp;
        logic [      EXP_W:0] total;
        doppler_exp = et_rd_data[r1_mode_r][DOP_EXP_W*k+:DOP_EXP_W];
        range_exp   = ring_r[r1_slot_r][EXP_W*{r1_word_r[2], r1_word_r[0], 3'(k)}+:EXP_W];
        total       = 6'(range_exp) + 6'(doppler_exp);
        p1_x_r[k]        <= (total > 6'd31) ? 5'd31 : 5'(total);
        p1_floor_r[k][0] <= $signed(buf_rd_data[2*FFT_W*k+:FFT_W]) >>> doppler_exp;
        p1_floor_r[k][1] <= $signed(buf_rd_data[2*FFT_W*k+FFT_W+:FFT_W]) >>> doppler_exp;
        p1_up_r[k][0]    <= round_up(buf_rd_data[2*FFT_W*k+:FFT_W], doppler_exp);
        p1_up_r[k][1]    <= round_up(buf_rd_data[2*FFT_W*k+FFT_W+:FFT_W], doppler_exp);
      end
      p1_first_r <= (r1_bin_r[DGROUP_LOG2-1:0] == '0);
      p1_xs_addr_r <= {r1_bank_r, r1_xs_local};
      p1_last_r <= r1_last_r;
      p1_last_tx_r <= r1_last_tx_r;
    end
  end

  // Round and saturate to M bits, sign-extended to 16. Only a result in
  // range is incremented, so the add is 16 bits wide.
  function automatic logic [PACK_W-1:0] pack_value(input logic signed [FFT_W-1:0] floor_value,
                                                   input logic up, input int width);
    logic signed [FFT_W-1:0] top;
    logic signed [FFT_W-1:0] bottom;
    top    = FFT_W'((1 << (width - 1)) - 1);
    bottom = FFT_W'(-(1 << (width - 1)));
    if (floor_value > top || (floor_value == top && up)) return PACK_W'(top);
    if (floor_value < bottom) return PACK_W'(bottom);
    return floor_value[PACK_W-1:0] + PACK_W'(up);
  endfunction

  function automatic logic [PACK_W-1:0] mant_pack(input logic signed [FFT_W-1:0] floor_value,
                                                  input logic up, input cube_mant_e mode);
    case (mode)
      MANT_12: return pack_value(floor_value, up, 12);
      MANT_8:  return pack_value(floor_value, up, 8);
      default: return pack_value(floor_value, up, PACK_W);
    endcase
  endfunction

  logic                  p2_valid_r;
  logic [AXI_DATA_W-1:0] p2_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      for (int k = 0; k < 8; k++) begin
        p2_beat_r[32*k+:PACK_W]        <= mant_pack(p1_floor_r[k][0], p1_up_r[k][0], mant_r);
        p2_beat_r[32*k+PACK_W+:PACK_W] <= mant_pack(p1_floor_r[k][1], p1_up_r[k][1], mant_r);
      end
    end
  end

  // Job and block completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_job_done    <= 1'b0;
      o_exp_block_done <= 1'b0;
    end else begin
      read_job_done    <= p1_valid_r && p1_last_r;
      o_exp_block_done <= p1_valid_r && p1_last_r && p1_last_tx_r;
    end
  end

  // ==========================================================================
  // Doppler exponent store, two blocks
  // ==========================================================================

  // The read port is registered here, next to the RAM, because the drain
  // drives one address to both lanes. The drain allows for the extra cycle.
  logic                 xs_rd_en_r;
  logic [XS_ADDR_W-1:0] xs_rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xs_rd_en_r <= 1'b0;
    end else begin
      xs_rd_en_r <= i_xs_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_xs_rd_en) xs_rd_addr_r <= i_xs_rd_addr;
  end

  // The address top bit is the block parity. The drain reads a block only
  // once it is complete, and the writer is then at most one block ahead, so
  // a read and a write never meet in one bank and each bank has one port.
  logic                       xs_wr_en;
  logic                       xs_rd_bank_r;
  logic [NBANK-1:0][XS_W-1:0] xs_bank_rd_data;

  assign xs_wr_en = p1_valid_r && p1_first_r;

  always_ff @(posedge i_clk) begin
    if (xs_rd_en_r) xs_rd_bank_r <= xs_rd_addr_r[XS_LOCAL_W];
  end

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_exp_store
    logic wr_here;
    logic rd_here;

    assign wr_here = xs_wr_en && (p1_xs_addr_r[XS_LOCAL_W] == 1'(bank));
    assign rd_here = xs_rd_en_r && (xs_rd_addr_r[XS_LOCAL_W] == 1'(bank));

    kr_ram_1rw #(
        .DEPTH(XS_BANK),
        .WIDTH(XS_W)
    ) u_exp_store (
        .i_clk    (i_clk),
        .i_en     (wr_here || rd_here),
        .i_wr     (wr_here),
        .i_addr   (wr_here ? p1_xs_addr_r[XS_LOCAL_W-1:0] : xs_rd_addr_r[XS_LOCAL_W-1:0]),
        .i_wr_data(p1_x_r),
        .o_rd_data(xs_bank_rd_data[bank])
    );

`ifndef SYNTHESIS
    a_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_here && rd_here));
`endif
  end

  assign o_xs_rd_data = xs_bank_rd_data[xs_rd_bank_r];

  // ==========================================================================
  // Beat FIFO
  // ==========================================================================

  logic fifo_in_ready;

  // The FIFO is held on register files, though under the flop limit, because
  // it sees one push and one pop per cycle and its flops would be larger
  kr_fifo #(
      .DEPTH        (BEAT_DEPTH),
      .WIDTH        (AXI_DATA_W),
      .FLOP_MAX_BITS(0)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p2_valid_r),
      .o_ready(fifo_in_ready),
      .i_data (p2_beat_r),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count(beat_count)
  );

  // ==========================================================================
  // Channel samples to the power path
  // ==========================================================================

  assign o_pw_valid    = take_data;
  assign o_pw_re       = i_re;
  assign o_pw_im       = i_im;
  assign o_pw_exp      = ring_r[wr_slot_r][EXP_W*{i_ch[LANE_CH_W-1], i_ch[RX_W-1:0]}+:EXP_W];
  assign o_pw_ch       = i_ch;
  assign o_pw_bin      = wr_bin;
  assign o_pw_first_tx = (wr_tx_r == '0);
  assign o_pw_last_tx  = (wr_tx_r == i_num_tx - 1'b1);
  assign o_pw_bank     = wr_block_r[0];
  assign o_pw_job_end  = job_done;

  // Assertions
`ifndef SYNTHESIS
  // Every packed I and Q is an M-bit value sign-extended to 16 bits
  function automatic logic fits_mant(input logic [AXI_DATA_W-1:0] beat, input cube_mant_e mode);
    for (int v = 0; v < 2 * BEAT_SAMPLES; v++) begin
      logic signed [PACK_W-1:0] value;
      value = $signed(beat[PACK_W*v+:PACK_W]);
      if (value > $signed(PACK_W'((1 << (mant_bits(mode) - 1)) - 1)) ||
          value < -$signed(PACK_W'(1 << (mant_bits(mode) - 1)))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_bin_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_data |-> i_bin == wr_bin);
  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_data |-> i_ch == 6'(wr_count_r & ((14'd1 << log2_ch) - 1'b1)));
  a_read_done_before_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_done |-> !rd_busy_r);
  a_exp_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_data |-> ring_count_r != '0);
  a_exp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exp_valid |-> o_exp_space);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r |-> fifo_in_ready);
  a_buffer_read_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_issue |-> buf_rd_addr_r == WORD_ADDR_W'(((rd_mode_r ? 12'(bit_reverse(
      rd_bin, i_log2_nd
  )) : 12'(rd_bin)) << i_log2_r) | 12'(rd_word_in_bin)));
  a_one_buffer_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(buf_wr_en && rd_issue));
  a_packed_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r |-> fits_mant(p2_beat_r, mant_r));
  a_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_done && rd_issue |-> wr_mode_r != rd_mode_r);
`endif

endmodule
