// ============================================================================
// kr_cube_pipe.sv : word order, address pipeline and exponent entries
// ============================================================================

module kr_cube_pipe
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  frame_cfg_t   [   NCTX-1:0] i_ctx_cfg,
    // From kr_rfft
    input  logic                       i_word_valid,
    output logic                       o_word_ready,
    input  rbin_word_t                 i_word,
    // Staging and request FIFO writes
    output logic                       o_stage_push,
    output stage_entry_t               o_stage_entry,
    output logic         [AHEAD_W-1:0] o_stage_ahead,
    input  logic                       i_stage_ready,
    output logic                       o_req_push,
    output req_entry_t                 o_req_entry,
    input  logic                       i_req_ready,
    input  logic                       i_req_room
);

  // ==========================================================================
  // Frame configuration, latched before the frame's first word
  // ==========================================================================

  // The first word waits while its context is captured and the context's
  // configuration is loaded a cycle later, which keeps the context select off
  // the input path. It costs two cycles per frame.
  logic                         frame_open_r;
  logic                         ctx_taken_r;
  logic                         cfg_loaded_r;
  logic       [      CTX_W-1:0] ctx_r;
  logic       [LOG2_SIZE_W-1:0] log2_nr_r;
  logic       [LOG2_SIZE_W-1:0] log2_nd_r;
  logic       [       TX_W-1:0] num_tx_r;
  logic                         r8_r;
  logic       [     PAGE_W-1:0] cube_page_r;
  logic       [     PAGE_W-1:0] rexp_page_r;
  cube_mant_e                   mant_r;
  logic       [ROW_ENTRY_W-1:0] row_entries_r;
  logic       [            1:0] scale_shift_r;
  logic                         scale_add_r;
  logic       [      BIN_W-1:0] bin_last_r;
  logic       [    CHIRP_W-1:0] chirp_last_r;
  logic                         accept;
  logic                         first_word;
  logic                         pipe_empty;
  logic                         exp_pending_r;

  // Words go straight into the packer, and the request FIFO keeps room for
  // the requests of the words still in the address pipeline.
  assign o_word_ready = i_stage_ready && i_req_room && !exp_pending_r &&
                        (frame_open_r || (pipe_empty && cfg_loaded_r));
  assign accept = i_word_valid && o_word_ready;
  assign first_word = accept && !frame_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      ctx_taken_r  <= 1'b0;
      cfg_loaded_r <= 1'b0;
      ctx_r        <= '0;
    end else begin
      if (accept) frame_open_r <= !i_word.eof;
      if (first_word) begin
        ctx_taken_r  <= 1'b0;
        cfg_loaded_r <= 1'b0;
      end else if (!frame_open_r && !ctx_taken_r && i_word_valid && pipe_empty) begin
        ctx_taken_r <= 1'b1;
        ctx_r       <= i_word.ctx;
      end else if (ctx_taken_r) begin
        cfg_loaded_r <= 1'b1;
      end
    end
  end

  // A row is R x M / 16 entries of 64 bytes: a shift, plus a second shifted
  // term at M = 12 (6 = 4 + 2, 3 = 2 + 1)
  logic                   cfg_r8;
  logic                   cfg_m12;
  logic                   cfg_m8;
  logic [ROW_ENTRY_W-1:0] cfg_row_entries;
  logic [            1:0] cfg_scale_shift;

  assign cfg_r8 = (i_ctx_cfg[ctx_r].log2_nd != LOG2_SIZE_W'(LOG2_ND_MAX));
  assign cfg_m12 = (i_ctx_cfg[ctx_r].cube_mant == MANT_12);
  assign cfg_m8 = (i_ctx_cfg[ctx_r].cube_mant == MANT_8);
  assign cfg_scale_shift = 2'(cfg_r8) + 2'd1 + 2'(!cfg_m12 && !cfg_m8);

  always_comb begin
    if (cfg_m12) cfg_row_entries = cfg_r8 ? ROW_ENTRY_W'(6) : ROW_ENTRY_W'(3);
    else if (cfg_m8) cfg_row_entries = cfg_r8 ? ROW_ENTRY_W'(4) : ROW_ENTRY_W'(2);
    else cfg_row_entries = cfg_r8 ? ROW_ENTRY_W'(8) : ROW_ENTRY_W'(4);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log2_nr_r     <= '0;
      log2_nd_r     <= '0;
      num_tx_r      <= '0;
      r8_r          <= 1'b0;
      cube_page_r   <= '0;
      rexp_page_r   <= '0;
      mant_r        <= MANT_16;
      row_entries_r <= '0;
      scale_shift_r <= '0;
      scale_add_r   <= 1'b0;
      bin_last_r    <= '0;
      chirp_last_r  <= '0;
    end else if (ctx_taken_r && !cfg_loaded_r) begin
      log2_nr_r <= i_ctx_cfg[ctx_r].log2_nr;
      log2_nd_r <= i_ctx_cfg[ctx_r].log2_nd;
      num_tx_r <= i_ctx_cfg[ctx_r].num_tx;
      r8_r <= cfg_r8;
      cube_page_r <= i_ctx_cfg[ctx_r].cube_page;
      rexp_page_r <= i_ctx_cfg[ctx_r].rexp_page;
      mant_r <= i_ctx_cfg[ctx_r].cube_mant;
      row_entries_r <= cfg_row_entries;
      scale_shift_r <= cfg_scale_shift;
      scale_add_r <= cfg_m12;
      bin_last_r <= BIN_W'((1 << i_ctx_cfg[ctx_r].log2_nr) - 1);
      chirp_last_r <= CHIRP_W'((1 << i_ctx_cfg[ctx_r].log2_nd) - 1);
    end
  end

  // ==========================================================================
  // Word counters
  // ==========================================================================

  logic [       BIN_W-1:0] bin_r;
  logic [        TX_W-1:0] tx_r;
  logic [     CHIRP_W-1:0] chirp_r;
  logic [BLOCK_SLOT_W-1:0] block_slot_r;
  logic [BLOCK_SLOT_W-1:0] block_slot_now;
  logic                    row_start;
  logic                    bin_end;

  assign row_start = r8_r ? (bin_r[2:0] == '0) : (bin_r[1:0] == '0);
  assign bin_end   = (bin_r == bin_last_r);

  // Row index b x T + t, stepped by T at every row of the chirp
  always_comb begin
    if (bin_r == '0) block_slot_now = BLOCK_SLOT_W'(tx_r);
    else if (row_start) block_slot_now = block_slot_r + BLOCK_SLOT_W'(num_tx_r);
    else block_slot_now = block_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r   <= '0;
      tx_r    <= '0;
      chirp_r <= '0;
      block_slot_r <= '0;
    end else if (accept) begin
      block_slot_r <= block_slot_now;
      if (i_word.eof) begin
        bin_r   <= '0;
        tx_r    <= '0;
        chirp_r <= '0;
      end else if (bin_end) begin
        bin_r <= '0;
        if (tx_r == num_tx_r - 1'b1) begin
          tx_r    <= '0;
          chirp_r <= chirp_r + 1'b1;
        end else begin
          tx_r <= tx_r + 1'b1;
        end
      end else begin
        bin_r <= bin_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Staging writes and exponent entries
  // ==========================================================================

  logic [            3:0][NRX-1:0][EXP_W-1:0] exp_acc_r;
  logic                                       exp_push;
  logic                                       row_last;
  logic                                       group_last;
  logic [    ENTRY_W-1:0]                     exp_data;
  logic                                       row_cut_r;
  logic [ROW_ENTRY_W-1:0]                     row_cut_entry_r;
  logic                                       pack_valid;
  logic [    ENTRY_W-1:0]                     pack_data;
  logic                                       pack_busy;
  logic                                       pack_exp_busy;

  assign row_last   = r8_r ? (bin_r[2:0] == 3'd7) : (bin_r[1:0] == 2'd3);
  assign group_last = (bin_r[2:0] == 3'd7);
  assign exp_push   = exp_pending_r && i_stage_ready;

  // The exponent entry takes the packer input in the cycle after its group's
  // last word, which also leaves a bubble in the address pipeline for its
  // request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_pending_r <= 1'b0;
    end else if (accept && group_last) begin
      exp_pending_r <= 1'b1;
    end else if (exp_push) begin
      exp_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !bin_r[0]) exp_acc_r[bin_r[2:1]] <= i_word.rexp;
  end

  always_comb begin
    exp_data = '0;
    for (int pair = 0; pair < 4; pair++) begin
      for (int rx = 0; rx < NRX; rx++) begin
        exp_data[EXP_BYTE_W*(NRX*pair+rx)+:EXP_BYTE_W] = EXP_BYTE_W'(exp_acc_r[pair][rx]);
      end
    end
  end

  assign pack_valid = accept || exp_push;
  assign pack_data  = exp_pending_r ? exp_data : i_word.iq;

  kr_cube_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (pack_valid),
      .i_exp      (exp_pending_r),
      .i_data     (pack_data),
      .i_row_last (row_last),
      .i_ctx      (ctx_r),
      .i_mant     (mant_r),
      .i_cut      (row_cut_r),
      .i_cut_entry(row_cut_entry_r),
      .o_push     (o_stage_push),
      .o_entry    (o_stage_entry),
      .o_ahead    (o_stage_ahead),
      .o_busy     (pack_busy),
      .o_exp_busy (pack_exp_busy)
  );

  // ==========================================================================
  // Stage A: row index
  // ==========================================================================

  logic                    a_valid_r;
  logic [       BIN_W-1:0] a_bin_r;
  logic [        TX_W-1:0] a_tx_r;
  logic [     CHIRP_W-1:0] a_chirp_r;
  logic [BLOCK_SLOT_W-1:0] a_block_slot_r;
  logic                    a_eof_r;

  always_ff @(posedge i_clk) begin
    a_bin_r        <= bin_r;
    a_tx_r         <= tx_r;
    a_chirp_r      <= chirp_r;
    a_block_slot_r <= block_slot_now;
    a_eof_r        <= i_word.eof;
  end

  // ==========================================================================
  // Stage B: tile units and the cut of the row
  // ==========================================================================

  logic                  b_valid_r;
  logic [     BIN_W-1:0] b_bin_r;
  logic [      TX_W-1:0] b_tx_r;
  logic [   CHIRP_W-1:0] b_chirp_r;
  logic                  b_eof_r;
  logic [ROW_UNIT_W-1:0] b_row_unit_r;
  logic [EXP_UNIT_W-1:0] b_exp_unit_r;
  logic [ROW_UNIT_W-1:0] a_row_unit;
  logic                  a_row_start;
  logic [           5:0] a_page_entry;
  logic [           6:0] a_row_end;

  assign a_row_unit = (ROW_UNIT_W'(a_block_slot_r) << log2_nd_r) | ROW_UNIT_W'(a_chirp_r);
  assign a_row_start = r8_r ? (a_bin_r[2:0] == '0) : (a_bin_r[1:0] == '0);

  // Entry of the row start inside its 4 KB page, from the low bits of the
  // scaled row index. The cube base is page aligned.
  assign a_page_entry = (a_row_unit[5:0] << scale_shift_r) +
                        (scale_add_r ? (a_row_unit[5:0] << (scale_shift_r - 1'b1)) : 6'd0);
  assign a_row_end = 7'(a_page_entry) + 7'(row_entries_r);

  always_ff @(posedge i_clk) begin
    b_bin_r <= a_bin_r;
    b_tx_r <= a_tx_r;
    b_chirp_r <= a_chirp_r;
    b_eof_r <= a_eof_r;
    b_row_unit_r <= a_row_unit;
    b_exp_unit_r <= (((EXP_UNIT_W'(a_tx_r) << (log2_nr_r - LOG2_SIZE_W'(3))) | EXP_UNIT_W'(a_bin_r >> 3))
                     << log2_nd_r) | EXP_UNIT_W'(a_chirp_r);
  end

  // The cut is held for the whole row, because the packer emits the row's
  // entries up to two cycles after its words enter stage A.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_cut_r       <= 1'b0;
      row_cut_entry_r <= '0;
    end else if (a_valid_r && a_row_start) begin
      row_cut_r       <= (a_row_end > 7'(PAGE_ENTRIES));
      row_cut_entry_r <= ROW_ENTRY_W'(~a_page_entry);
    end
  end

  // ==========================================================================
  // Stage S: row index scaled to 64-byte entries
  // ==========================================================================

  logic                    s_valid_r;
  logic [       BIN_W-1:0] s_bin_r;
  logic [        TX_W-1:0] s_tx_r;
  logic [     CHIRP_W-1:0] s_chirp_r;
  logic                    s_eof_r;
  logic [ROW_SCALED_W-1:0] s_row_scaled_r;
  logic [  EXP_UNIT_W-1:0] s_exp_unit_r;

  always_ff @(posedge i_clk) begin
    s_bin_r <= b_bin_r;
    s_tx_r <= b_tx_r;
    s_chirp_r <= b_chirp_r;
    s_eof_r <= b_eof_r;
    s_row_scaled_r <= (ROW_SCALED_W'(b_row_unit_r) << scale_shift_r) +
                      (scale_add_r ? (ROW_SCALED_W'(b_row_unit_r) << (scale_shift_r - 1'b1)) :
                                     ROW_SCALED_W'(0));
    s_exp_unit_r <= b_exp_unit_r;
  end

  // ==========================================================================
  // Stage C: byte addresses
  // ==========================================================================

  logic                  c_valid_r;
  logic [     BIN_W-1:0] c_bin_r;
  logic [      TX_W-1:0] c_tx_r;
  logic [   CHIRP_W-1:0] c_chirp_r;
  logic                  c_eof_r;
  logic [AXI_ADDR_W-1:0] c_row_addr_r;
  logic [AXI_ADDR_W-1:0] c_exp_addr_r;
  logic                  c_row_last;
  logic                  c_group_last;

  always_ff @(posedge i_clk) begin
    c_bin_r      <= s_bin_r;
    c_tx_r       <= s_tx_r;
    c_chirp_r    <= s_chirp_r;
    c_eof_r      <= s_eof_r;
    c_row_addr_r <= {cube_page_r + PAGE_W'(s_row_scaled_r >> 6), s_row_scaled_r[5:0], 6'b0};
    c_exp_addr_r <= {rexp_page_r + PAGE_W'(s_exp_unit_r >> 6), s_exp_unit_r[5:0], 6'b0};
  end

  assign c_row_last   = r8_r ? (c_bin_r[2:0] == 3'd7) : (c_bin_r[1:0] == 2'd3);
  assign c_group_last = (c_bin_r[2:0] == 3'd7);

  // ==========================================================================
  // Stage D: row requests cut at a 4 KB boundary
  // ==========================================================================

  // A row that runs past the end of its page is written as two bursts, the
  // second one from the start of the next page. Rows start on 64-byte
  // entries, so both pieces are whole entries.
  logic                   row_push;
  logic [            6:0] c_page_room;
  logic                   c_cut;
  logic                   d_valid_r;
  logic                   d_cut_r;
  logic [ AXI_ADDR_W-1:0] d_addr_r;
  logic [BURST_LEN_W-1:0] d_len_r;
  logic [BURST_LEN_W-1:0] d_rest_len_r;
  logic [     PAGE_W-1:0] d_next_page_r;
  logic                   piece_valid_r;
  logic [ AXI_ADDR_W-1:0] piece_addr_r;
  logic [BURST_LEN_W-1:0] piece_len_r;

  logic [            6:0] c_first_entries;
  logic [            6:0] c_rest_entries;

  assign row_push        = c_valid_r && c_row_last;
  assign c_page_room     = 7'(PAGE_ENTRIES) - 7'(c_row_addr_r[11:6]);
  assign c_cut           = (7'(row_entries_r) > c_page_room);
  assign c_first_entries = c_cut ? c_page_room : 7'(row_entries_r);
  assign c_rest_entries  = 7'(row_entries_r) - c_page_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r     <= 1'b0;
      piece_valid_r <= 1'b0;
    end else begin
      d_valid_r     <= row_push;
      piece_valid_r <= d_valid_r && d_cut_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_push) begin
      d_cut_r       <= c_cut;
      d_addr_r      <= c_row_addr_r;
      d_len_r       <= {3'(c_first_entries - 7'd1), 1'b1};
      d_rest_len_r  <= {3'(c_rest_entries - 7'd1), 1'b1};
      d_next_page_r <= c_row_addr_r[AXI_ADDR_W-1:12] + 1'b1;
    end
    if (d_valid_r && d_cut_r) begin
      piece_addr_r <= {d_next_page_r, 12'b0};
      piece_len_r  <= d_rest_len_r;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                  exp_req_pending_r;
  logic [AXI_ADDR_W-1:0] exp_addr_r;
  logic                  exp_eof_r;
  logic                  exp_req_push;

  // The exponent request waits until its entry is staged and for the row
  // requests of its group, so the requests keep the order of the staged data.
  assign exp_req_push = exp_req_pending_r && !exp_pending_r && !pack_exp_busy && !d_valid_r &&
                        !piece_valid_r;
  assign pipe_empty   = !a_valid_r && !b_valid_r && !s_valid_r && !c_valid_r && !d_valid_r &&
                        !piece_valid_r && !exp_pending_r && !exp_req_pending_r && !pack_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r         <= 1'b0;
      b_valid_r         <= 1'b0;
      s_valid_r         <= 1'b0;
      c_valid_r         <= 1'b0;
      exp_req_pending_r <= 1'b0;
    end else begin
      a_valid_r <= accept;
      b_valid_r <= a_valid_r;
      s_valid_r <= b_valid_r;
      c_valid_r <= s_valid_r;
      if (c_valid_r && c_group_last) exp_req_pending_r <= 1'b1;
      else if (exp_req_push) exp_req_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && c_group_last) begin
      exp_addr_r <= c_exp_addr_r;
      exp_eof_r  <= c_eof_r;
    end
  end

  always_comb begin
    o_req_entry         = '0;
    o_req_entry.req.ctx = ctx_r;
    if (piece_valid_r) begin
      o_req_entry.req.addr = piece_addr_r;
      o_req_entry.req.len  = piece_len_r;
    end else if (d_valid_r) begin
      o_req_entry.req.addr = d_addr_r;
      o_req_entry.req.len  = d_len_r;
    end else begin
      o_req_entry.req.addr = exp_addr_r;
      o_req_entry.req.len  = BURST_LEN_W'(1);
      o_req_entry.eof      = exp_eof_r;
    end
  end

  assign o_req_push = d_valid_r || piece_valid_r || exp_req_push;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic [AXI_ADDR_W-1:0] row_address(
      input logic [BIN_W-1:0] bin, input logic [TX_W-1:0] tx, input logic [CHIRP_W-1:0] chirp);
    longint unsigned tile_rows;
    longint unsigned row_bins;
    longint unsigned mant;
    row_bins  = r8_r ? 8 : 4;
    mant      = longint'(mant_bits(mant_r));
    tile_rows = (64'(bin) / row_bins) * 64'(num_tx_r) + 64'(tx);
    return AXI_ADDR_W'((64'(cube_page_r) << 12) +
                       ((tile_rows << log2_nd_r) + 64'(chirp)) * row_bins * 4 * mant);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] exp_address(
      input logic [BIN_W-1:0] bin, input logic [TX_W-1:0] tx, input logic [CHIRP_W-1:0] chirp);
    longint unsigned groups;
    groups = (64'(tx) << (log2_nr_r - 3)) + (64'(bin) >> 3);
    return AXI_ADDR_W'((64'(rexp_page_r) << 12) + ((groups << log2_nd_r) + 64'(chirp)) * 64);
  endfunction

  logic [   TX_W-1:0] exp_tx_check_r;
  logic [  BIN_W-1:0] exp_bin_check_r;
  logic [CHIRP_W-1:0] exp_chirp_check_r;

  always_ff @(posedge i_clk) begin
    if (c_valid_r && c_group_last) begin
      exp_bin_check_r   <= c_bin_r;
      exp_tx_check_r    <= c_tx_r;
      exp_chirp_check_r <= c_chirp_r;
    end
  end

  logic [AXI_ADDR_W-1:0] row_expected;
  logic [AXI_ADDR_W-1:0] exp_expected;

  assign row_expected = row_address(c_bin_r, c_tx_r, c_chirp_r);
  assign exp_expected = exp_address(exp_bin_check_r, exp_tx_check_r, exp_chirp_check_r);

  // Beats staged and not yet requested
  logic [OWED_W-1:0] beat_balance_r;
  logic [OWED_W-1:0] req_beats;
  logic [      12:0] req_end;

  assign req_beats = OWED_W'(o_req_entry.req.len) + 1'b1;
  assign req_end   = 13'(o_req_entry.req.addr[11:0]) + (13'(req_beats) << 5);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_balance_r <= '0;
    end else begin
      beat_balance_r <= beat_balance_r + (o_stage_push ? OWED_W'(2) : OWED_W'(0)) -
                        (o_req_push ? req_beats : OWED_W'(0));
    end
  end

  // Each property is one expression, so formal tools can take it unchanged
  a_word_bin :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.bin == bin_r));
  a_word_tx :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.tx == tx_r));
  a_word_chirp :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.chirp == chirp_r));
  a_word_ctx :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.ctx == ctx_r));
  a_word_mant :
  assert property (@(posedge i_clk) !i_rst_n || !accept ||
                   (i_ctx_cfg[i_word.ctx].cube_mant == mant_r));
  a_mant_code :
  assert property (@(posedge i_clk) !i_rst_n || !ctx_taken_r || cfg_loaded_r ||
                   (i_ctx_cfg[ctx_r].cube_mant != cube_mant_e'(2'd3)));
  a_eop_at_chirp_end :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.eop == bin_end));
  a_eof_at_chirp_end :
  assert property (@(posedge i_clk) !i_rst_n || !accept || !i_word.eof || bin_end);
  a_frame_closed :
  assert property (@(posedge i_clk) !i_rst_n || !accept || !bin_end ||
                   (tx_r != num_tx_r - 1'b1) || (chirp_r != chirp_last_r) || i_word.eof);
  a_bin_in_frame :
  assert property (@(posedge i_clk) !i_rst_n || !frame_open_r || (bin_r <= bin_last_r));
  a_tx_in_frame :
  assert property (@(posedge i_clk) !i_rst_n || !frame_open_r || (tx_r < num_tx_r));
  a_row_layout :
  assert property (@(posedge i_clk) !i_rst_n || !row_push || (c_row_addr_r == row_expected));
  a_exp_layout :
  assert property (@(posedge i_clk) !i_rst_n || !exp_req_push || (exp_addr_r == exp_expected));
  a_one_request :
  assert property (@(posedge i_clk) !i_rst_n || !d_valid_r || !piece_valid_r);
  a_no_4k_crossing :
  assert property (@(posedge i_clk) !i_rst_n || !o_req_push || (req_end <= 13'd4096));
  a_cut_contiguous :
  assert property (@(posedge i_clk) !i_rst_n || !piece_valid_r ||
                   (piece_addr_r == d_addr_r + ((AXI_ADDR_W'(d_len_r) + 1'b1) << 5)));
  a_cut_whole_row :
  assert property (@(posedge i_clk) !i_rst_n || !piece_valid_r ||
                   ((5'(d_len_r) + 5'(piece_len_r) + 5'd2) == (5'(row_entries_r) << 1)));
  a_cut_at_page :
  assert property (@(posedge i_clk) !i_rst_n || !piece_valid_r || (piece_addr_r[11:0] == '0));
  a_requests_behind_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_req_push || (req_beats <= beat_balance_r));
  a_beats_match_data :
  assert property (@(posedge i_clk) !i_rst_n || frame_open_r || !pipe_empty ||
                   (beat_balance_r == '0));
  a_request_fits :
  assert property (@(posedge i_clk) !i_rst_n || !o_req_push || i_req_ready);
`endif

endmodule
