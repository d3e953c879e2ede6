// ============================================================================
// kr_cube_pipe.sv : word order, address pipeline and exponent entries
// ============================================================================

module kr_cube_pipe
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  frame_cfg_t   [NCTX-1:0] i_ctx_cfg,
    // From kr_rfft
    input  logic                    i_word_valid,
    output logic                    o_word_ready,
    input  rbin_word_t              i_word,
    // Staging and request FIFO writes
    output logic                    o_stage_push,
    output stage_entry_t            o_stage_entry,
    input  logic                    i_stage_ready,
    output logic                    o_req_push,
    output req_entry_t              o_req_entry,
    input  logic                    i_req_ready,
    input  logic                    i_req_room
);

  // ==========================================================================
  // Frame configuration, latched before the frame's first word
  // ==========================================================================

  // The first word waits while its context is captured and the context's
  // configuration is loaded a cycle later, which keeps the context select off
  // the input path. It costs two cycles per frame.
  logic                   frame_open_r;
  logic                   ctx_taken_r;
  logic                   cfg_loaded_r;
  logic [      CTX_W-1:0] ctx_r;
  logic [LOG2_SIZE_W-1:0] log2_nr_r;
  logic [LOG2_SIZE_W-1:0] log2_nd_r;
  logic [       TX_W-1:0] num_tx_r;
  logic                   r8_r;
  logic [     PAGE_W-1:0] cube_page_r;
  logic [     PAGE_W-1:0] rexp_page_r;
  logic [      BIN_W-1:0] bin_last_r;
  logic [    CHIRP_W-1:0] chirp_last_r;
  logic                   accept;
  logic                   first_word;
  logic                   pipe_empty;
  logic                   exp_pending_r;

  // Words go straight into the staging FIFO, and the request FIFO keeps room
  // for the requests of the words still in the address pipeline.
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log2_nr_r    <= '0;
      log2_nd_r    <= '0;
      num_tx_r     <= '0;
      r8_r         <= 1'b0;
      cube_page_r  <= '0;
      rexp_page_r  <= '0;
      bin_last_r   <= '0;
      chirp_last_r <= '0;
    end else if (ctx_taken_r && !cfg_loaded_r) begin
      log2_nr_r    <= i_ctx_cfg[ctx_r].log2_nr;
      log2_nd_r    <= i_ctx_cfg[ctx_r].log2_nd;
      num_tx_r     <= i_ctx_cfg[ctx_r].num_tx;
      r8_r         <= (i_ctx_cfg[ctx_r].log2_nd != LOG2_SIZE_W'(LOG2_ND_MAX));
      cube_page_r  <= i_ctx_cfg[ctx_r].cube_page;
      rexp_page_r  <= i_ctx_cfg[ctx_r].rexp_page;
      bin_last_r   <= BIN_W'((1 << i_ctx_cfg[ctx_r].log2_nr) - 1);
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

  logic [3:0][NRX-1:0][EXP_W-1:0] exp_acc_r;
  logic                           exp_push;
  logic                           row_last;
  logic                           group_last;

  assign row_last   = r8_r ? (bin_r[2:0] == 3'd7) : (bin_r[1:0] == 2'd3);
  assign group_last = (bin_r[2:0] == 3'd7);
  assign exp_push   = exp_pending_r && i_stage_ready;

  // The exponent entry takes the write port in the cycle after its group's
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
    o_stage_entry     = '0;
    o_stage_entry.ctx = ctx_r;
    if (exp_pending_r) begin
      for (int pair = 0; pair < 4; pair++) begin
        for (int rx = 0; rx < NRX; rx++) begin
          o_stage_entry.data[EXP_BYTE_W*(NRX*pair+rx)+:EXP_BYTE_W] = EXP_BYTE_W'(exp_acc_r[pair][rx]);
        end
      end
      o_stage_entry.last = 1'b1;
    end else begin
      o_stage_entry.data = i_word.iq;
      o_stage_entry.last = row_last;
    end
  end

  assign o_stage_push = accept || exp_push;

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
  // Stage B: tile units
  // ==========================================================================

  logic                  b_valid_r;
  logic [     BIN_W-1:0] b_bin_r;
  logic [      TX_W-1:0] b_tx_r;
  logic [   CHIRP_W-1:0] b_chirp_r;
  logic                  b_eof_r;
  logic [ROW_UNIT_W-1:0] b_row_unit_r;
  logic [EXP_UNIT_W-1:0] b_exp_unit_r;

  always_ff @(posedge i_clk) begin
    b_bin_r <= a_bin_r;
    b_tx_r <= a_tx_r;
    b_chirp_r <= a_chirp_r;
    b_eof_r <= a_eof_r;
    b_row_unit_r <= (ROW_UNIT_W'(a_block_slot_r) << log2_nd_r) | ROW_UNIT_W'(a_chirp_r);
    b_exp_unit_r <= (((EXP_UNIT_W'(a_tx_r) << (log2_nr_r - LOG2_SIZE_W'(3))) | EXP_UNIT_W'(a_bin_r >> 3))
                     << log2_nd_r) | EXP_UNIT_W'(a_chirp_r);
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
    c_bin_r   <= b_bin_r;
    c_tx_r    <= b_tx_r;
    c_chirp_r <= b_chirp_r;
    c_eof_r   <= b_eof_r;
    if (r8_r) begin
      c_row_addr_r <= {cube_page_r + PAGE_W'(b_row_unit_r >> 3), b_row_unit_r[2:0], 9'b0};
    end else begin
      c_row_addr_r <= {cube_page_r + PAGE_W'(b_row_unit_r >> 4), b_row_unit_r[3:0], 8'b0};
    end
    c_exp_addr_r <= {rexp_page_r + PAGE_W'(b_exp_unit_r >> 6), b_exp_unit_r[5:0], 6'b0};
  end

  assign c_row_last   = r8_r ? (c_bin_r[2:0] == 3'd7) : (c_bin_r[1:0] == 2'd3);
  assign c_group_last = (c_bin_r[2:0] == 3'd7);

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                  exp_req_pending_r;
  logic [AXI_ADDR_W-1:0] exp_addr_r;
  logic                  exp_eof_r;
  logic                  row_push;
  logic                  exp_req_push;

  assign row_push = c_valid_r && c_row_last;
  assign exp_req_push = exp_req_pending_r && !exp_pending_r;
  assign pipe_empty   = !a_valid_r && !b_valid_r && !c_valid_r && !exp_pending_r &&
                        !exp_req_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r         <= 1'b0;
      b_valid_r         <= 1'b0;
      c_valid_r         <= 1'b0;
      exp_req_pending_r <= 1'b0;
    end else begin
      a_valid_r <= accept;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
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
    if (exp_req_push) begin
      o_req_entry.req.addr = exp_addr_r;
      o_req_entry.req.len  = BURST_LEN_W'(1);
      o_req_entry.eof      = exp_eof_r;
    end else begin
      o_req_entry.req.addr = c_row_addr_r;
      o_req_entry.req.len  = r8_r ? BURST_LEN_W'(15) : BURST_LEN_W'(7);
    end
  end

  assign o_req_push = row_push || exp_req_push;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic [AXI_ADDR_W-1:0] row_address(
      input logic [BIN_W-1:0] bin, input logic [TX_W-1:0] tx, input logic [CHIRP_W-1:0] chirp);
    longint unsigned tile_rows;
    longint unsigned row_bins;
    row_bins  = r8_r ? 8 : 4;
    tile_rows = (64'(bin) / row_bins) * 64'(num_tx_r) + 64'(tx);
    return AXI_ADDR_W'((64'(cube_page_r) << 12) +
                       ((tile_rows << log2_nd_r) + 64'(chirp)) * row_bins * 64);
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

  // Each property is one expression, so formal tools can take it unchanged
  a_word_bin :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.bin == bin_r));
  a_word_tx :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.tx == tx_r));
  a_word_chirp :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.chirp == chirp_r));
  a_word_ctx :
  assert property (@(posedge i_clk) !i_rst_n || !accept || (i_word.ctx == ctx_r));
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
  assert property (@(posedge i_clk) !i_rst_n || !row_push || !exp_req_push);
  a_stage_fits :
  assert property (@(posedge i_clk) !i_rst_n || !o_stage_push || i_stage_ready);
  a_request_fits :
  assert property (@(posedge i_clk) !i_rst_n || !o_req_push || i_req_ready);
`endif

endmodule
