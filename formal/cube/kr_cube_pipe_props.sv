// ============================================================================
// kr_cube_pipe_props.sv : exactly-once cube addressing properties
// ============================================================================

module kr_cube_pipe_props
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_accept,
    input logic                          i_eof,
    input logic                          i_bin_end,
    input logic       [             3:0] i_tx,
    input logic       [     CHIRP_W-1:0] i_chirp,
    input logic       [             3:0] i_num_tx,
    input logic       [     CHIRP_W-1:0] i_chirp_last,
    input logic       [       BIN_W-1:0] i_bin_last,
    input logic       [             3:0] i_log2_nr,
    input logic       [             3:0] i_log2_nd,
    input logic                          i_r8,
    input cube_mant_e                    i_mant,
    input cube_mant_e                    i_ctx_mant,
    input logic       [      PAGE_W-1:0] i_cube_page,
    input logic       [      PAGE_W-1:0] i_rexp_page,
    // Final request stream
    input logic                          i_req_push,
    input logic                          i_row_req,
    input logic                          i_exp_req_push,
    input req_entry_t                    i_req,
    // Pipeline state for the induction lemmas
    input logic                          i_frame_open,
    input logic                          i_ctx_taken,
    input logic                          i_cfg_loaded,
    input logic       [       BIN_W-1:0] i_bin,
    input logic       [BLOCK_SLOT_W-1:0] i_block_slot,
    input logic                          i_exp_pending,
    input logic                          i_exp_req_pending,
    input logic                          i_exp_eof,
    input logic       [  AXI_ADDR_W-1:0] i_exp_addr,
    input logic                          i_a_valid,
    input logic       [       BIN_W-1:0] i_a_bin,
    input logic       [             3:0] i_a_tx,
    input logic       [     CHIRP_W-1:0] i_a_chirp,
    input logic       [BLOCK_SLOT_W-1:0] i_a_block_slot,
    input logic                          i_a_eof,
    input logic                          i_b_valid,
    input logic       [       BIN_W-1:0] i_b_bin,
    input logic       [             3:0] i_b_tx,
    input logic       [     CHIRP_W-1:0] i_b_chirp,
    input logic                          i_b_eof,
    input logic       [  ROW_UNIT_W-1:0] i_b_row_unit,
    input logic       [  EXP_UNIT_W-1:0] i_b_exp_unit,
    input logic                          i_s_valid,
    input logic       [       BIN_W-1:0] i_s_bin,
    input logic       [             3:0] i_s_tx,
    input logic       [     CHIRP_W-1:0] i_s_chirp,
    input logic                          i_s_eof,
    input logic       [ROW_SCALED_W-1:0] i_s_row_scaled,
    input logic       [  EXP_UNIT_W-1:0] i_s_exp_unit,
    input logic                          i_c_valid,
    input logic       [       BIN_W-1:0] i_c_bin,
    input logic       [             3:0] i_c_tx,
    input logic       [     CHIRP_W-1:0] i_c_chirp,
    input logic                          i_c_eof,
    input logic       [  AXI_ADDR_W-1:0] i_c_row_addr,
    input logic       [  AXI_ADDR_W-1:0] i_c_exp_addr,
    input logic                          i_row_push,
    input logic                          i_d_valid,
    input logic                          i_d_cut,
    input logic       [  AXI_ADDR_W-1:0] i_d_addr,
    input logic       [ BURST_LEN_W-1:0] i_d_len,
    input logic       [ BURST_LEN_W-1:0] i_d_rest_len,
    input logic       [      PAGE_W-1:0] i_d_next_page,
    input logic                          i_piece_valid,
    input logic       [  AXI_ADDR_W-1:0] i_piece_addr,
    input logic       [ BURST_LEN_W-1:0] i_piece_len
);

  localparam int SPAN_W = AXI_ADDR_W + 1;
  localparam int BEAT_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam int BEAT_W = SPAN_W - BEAT_SHIFT;
  localparam int PAGE_BEATS_W = 12 - BEAT_SHIFT;

  // ==========================================================================
  // Tracked beat
  // ==========================================================================

  // The raw values hold whatever they start with, so a proof tracks a beat
  // of the solver's choice and a simulation a random one. The beat is named
  // by its row (range block, TX slot, chirp) and its place in the row, which
  // reaches every beat of the cube region.
  logic [  BIN_W-1:0] cell_bin_raw_r;
  logic [CHIRP_W-1:0] cell_chirp_raw_r;
  logic [        3:0] cell_tx_raw_r;
  logic [        4:0] row_beat_raw_r;

  always_ff @(posedge i_clk) begin
    cell_bin_raw_r   <= cell_bin_raw_r;
    cell_chirp_raw_r <= cell_chirp_raw_r;
    cell_tx_raw_r    <= cell_tx_raw_r;
    row_beat_raw_r   <= row_beat_raw_r;
  end

  // ==========================================================================
  // Reference layout
  // ==========================================================================

  // R = 8 or 4 range bins and C = 8 / R chirps to a tile, and a row of R
  // elements of 4M bytes, which is 2, 3, 4, 6 or 8 entries of 64 bytes
  logic [      1:0] log2_r;
  logic [      3:0] row_entries;
  logic [      4:0] row_beats;
  logic [BIN_W-1:0] r_mask;

  assign log2_r = i_r8 ? 2'd3 : 2'd2;
  assign r_mask = i_r8 ? BIN_W'(7) : BIN_W'(3);

  always_comb begin
    case (i_mant)
      MANT_8:  row_entries = i_r8 ? 4'd4 : 4'd2;
      MANT_12: row_entries = i_r8 ? 4'd6 : 4'd3;
      default: row_entries = i_r8 ? 4'd8 : 4'd4;
    endcase
  end

  assign row_beats = {row_entries, 1'b0};

  // Product by the row entries, by shift and add
  function automatic logic [SPAN_W-1:0] by_row_entries(input logic [SPAN_W-1:0] value);
    case (row_entries)
      4'd2:    return value << 1;
      4'd3:    return (value << 1) + value;
      4'd4:    return value << 2;
      4'd6:    return (value << 2) + (value << 1);
      default: return value << 3;
    endcase
  endfunction

  // Range block times T, by shift and add, T being at most 12
  function automatic logic [BLOCK_SLOT_W-1:0] block_slot(input logic [BIN_W-1:0] bin,
                                                         input logic [3:0] tx);
    logic [BLOCK_SLOT_W-1:0] sum;
    sum = BLOCK_SLOT_W'(tx);
    for (int k = 0; k < 4; k++) begin
      if (i_num_tx[k]) sum = sum + (BLOCK_SLOT_W'(bin >> log2_r) << k);
    end
    return sum;
  endfunction

  function automatic logic [ROW_UNIT_W-1:0] row_unit(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return (ROW_UNIT_W'(block_slot(bin, tx)) << i_log2_nd) | ROW_UNIT_W'(chirp);
  endfunction

  function automatic logic [EXP_UNIT_W-1:0] exp_unit(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return (((EXP_UNIT_W'(tx) << (i_log2_nr - 4'd3)) | EXP_UNIT_W'(bin >> 3)) << i_log2_nd) |
        EXP_UNIT_W'(chirp);
  endfunction

  logic [SPAN_W-1:0] cube_base;
  logic [SPAN_W-1:0] rexp_base;
  logic [SPAN_W-1:0] cube_end;
  logic [SPAN_W-1:0] rexp_end;

  // The cube region is Nr / R x T x Nd rows
  assign cube_base = {1'b0, i_cube_page, 12'h000};
  assign rexp_base = {1'b0, i_rexp_page, 12'h000};
  assign cube_end = cube_base + (by_row_entries(
      SPAN_W'(i_num_tx) << (5'(i_log2_nr) + 5'(i_log2_nd) - 5'(log2_r))
  ) << 6);
  assign rexp_end = rexp_base + (SPAN_W'(i_num_tx) << (5'(i_log2_nr) + 5'(i_log2_nd) + 5'd3));

  function automatic logic [AXI_ADDR_W-1:0] row_address(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return AXI_ADDR_W'(cube_base + (by_row_entries(SPAN_W'(row_unit(bin, tx, chirp))) << 6));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] exp_address(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return AXI_ADDR_W'(rexp_base + (SPAN_W'(exp_unit(bin, tx, chirp)) << 6));
  endfunction

  // Beats of a row before the 4 KB boundary that cuts it, or all of them
  function automatic logic [4:0] first_beats(input logic [AXI_ADDR_W-1:0] addr);
    logic [PAGE_BEATS_W:0] room;
    room = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W) - (PAGE_BEATS_W + 1)'(addr[11:BEAT_SHIFT]);
    return ((PAGE_BEATS_W + 1)'(row_beats) > room) ? 5'(room) : row_beats;
  endfunction

  // ==========================================================================
  // Tracked beat in the current frame's layout
  // ==========================================================================

  // Coordinates outside the frame are folded into it: bin and chirp masked to
  // the frame size, a TX slot of T or more and a beat past the row taken as 0.
  // The cells tasks track the first beat of the element of the tracked bin.
  logic [     BIN_W-1:0] cell_bin;
  logic [   CHIRP_W-1:0] cell_chirp;
  logic [           3:0] cell_tx;
  logic [           4:0] row_beat;
  logic [     BIN_W-1:0] cell_row_end;
  logic [AXI_ADDR_W-1:0] cell_row_addr;
  logic [    BEAT_W-1:0] beat;
  logic                  beat_in_first;

  assign cell_bin   = cell_bin_raw_r & i_bin_last;
  assign cell_chirp = cell_chirp_raw_r & i_chirp_last;
  assign cell_tx    = (cell_tx_raw_r < i_num_tx) ? cell_tx_raw_r : '0;
`ifdef KR_FORMAL_CELLS
  logic unused_row_beat;

  assign unused_row_beat = ^row_beat_raw_r;
  assign row_beat = 5'(cell_bin & r_mask) << 1;
`else
  assign row_beat = (row_beat_raw_r < row_beats) ? row_beat_raw_r : '0;
`endif

  assign cell_row_end  = cell_bin | r_mask;
  assign cell_row_addr = row_address(cell_bin, cell_tx, cell_chirp);
  assign beat          = BEAT_W'({1'b0, cell_row_addr} >> BEAT_SHIFT) + BEAT_W'(row_beat);
  assign beat_in_first = (row_beat < first_beats(cell_row_addr));

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic [SPAN_W-1:0] req_addr;
  logic [SPAN_W-1:0] req_end;
  logic [BEAT_W-1:0] req_first;
  logic [BEAT_W-1:0] req_last;
  logic              covers;

  assign req_addr  = {1'b0, i_req.req.addr};
  assign req_end   = req_addr + ((SPAN_W'(i_req.req.len) + 1'b1) << BEAT_SHIFT);
  assign req_first = BEAT_W'(req_addr >> BEAT_SHIFT);
  assign req_last  = req_first + BEAT_W'(i_req.req.len);
  assign covers    = (req_first <= beat) && (beat <= req_last);

  // ==========================================================================
  // Writes of the tracked beat in the current frame
  // ==========================================================================

  logic       frame_last;
  logic       frame_end;
  logic [1:0] count_r;
  logic       short_r;

  assign frame_last = i_bin_end && (i_tx == i_num_tx - 1'b1) && (i_chirp == i_chirp_last);
  assign frame_end  = i_exp_req_push && i_req.eof;

  // A frame closed early by eof leaves later beats unwritten by design
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      short_r <= 1'b0;
    end else begin
      if (frame_end) count_r <= '0;
      else if (i_row_req && covers && (count_r != 2'd3)) count_r <= count_r + 1'b1;
      if (i_accept && i_eof && !frame_last) short_r <= 1'b1;
      else if (frame_end) short_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // A word position is (chirp, TX slot, bin), ordered in that order
  function automatic logic in_frame(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                    input logic [CHIRP_W-1:0] chirp);
    return (bin <= i_bin_last) && (tx < i_num_tx) && (chirp <= i_chirp_last);
  endfunction

  function automatic logic is_last(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                   input logic [CHIRP_W-1:0] chirp);
    return (bin == i_bin_last) && (tx == i_num_tx - 1'b1) && (chirp == i_chirp_last);
  endfunction

  function automatic logic is_next(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                   input logic [CHIRP_W-1:0] chirp,
                                   input logic [BIN_W-1:0] next_bin, input logic [3:0] next_tx,
                                   input logic [CHIRP_W-1:0] next_chirp);
    if (bin != i_bin_last) begin
      return (next_bin == bin + 1'b1) && (next_tx == tx) && (next_chirp == chirp);
    end
    if (tx != i_num_tx - 1'b1) begin
      return (next_bin == '0) && (next_tx == tx + 1'b1) && (next_chirp == chirp);
    end
    return (next_bin == '0) && (next_tx == '0) && (next_chirp == chirp + 1'b1);
  endfunction

  function automatic logic precedes(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                    input logic [CHIRP_W-1:0] chirp,
                                    input logic [BIN_W-1:0] later_bin, input logic [3:0] later_tx,
                                    input logic [CHIRP_W-1:0] later_chirp);
    if (chirp != later_chirp) return chirp < later_chirp;
    if (tx != later_tx) return tx < later_tx;
    return bin < later_bin;
  endfunction

  // Coordinates of the pending exponent request and of the rows in stage D
  // and in the second piece, each the row's last word
  logic [  BIN_W-1:0] exp_bin_r;
  logic [        3:0] exp_tx_r;
  logic [CHIRP_W-1:0] exp_chirp_r;
  logic [  BIN_W-1:0] d_bin_r;
  logic [        3:0] d_tx_r;
  logic [CHIRP_W-1:0] d_chirp_r;
  logic               d_eof_r;
  logic [  BIN_W-1:0] piece_bin_r;
  logic [        3:0] piece_tx_r;
  logic [CHIRP_W-1:0] piece_chirp_r;
  logic               piece_eof_r;

  always_ff @(posedge i_clk) begin
    if (i_c_valid && (i_c_bin[2:0] == 3'd7)) begin
      exp_bin_r   <= i_c_bin;
      exp_tx_r    <= i_c_tx;
      exp_chirp_r <= i_c_chirp;
    end
    if (i_row_push) begin
      d_bin_r   <= i_c_bin;
      d_tx_r    <= i_c_tx;
      d_chirp_r <= i_c_chirp;
      d_eof_r   <= i_c_eof;
    end
    if (i_d_valid && i_d_cut) begin
      piece_bin_r   <= d_bin_r;
      piece_tx_r    <= d_tx_r;
      piece_chirp_r <= d_chirp_r;
      piece_eof_r   <= d_eof_r;
    end
  end

  // The proof assumes eof exactly at the frame's last word. A simulation may
  // close a frame early, so there eof is only required on the last word.
`ifdef FORMAL
  localparam bit EOF_EXACT = 1'b1;
`else
  localparam bit EOF_EXACT = 1'b0;
`endif

  function automatic logic eof_matches(input logic eof, input logic last);
    return EOF_EXACT ? (eof == last) : (eof || !last);
  endfunction

  // Youngest position after each stage, and the oldest word not yet past C
  logic               after_b_open;
  logic [  BIN_W-1:0] after_b_bin;
  logic [        3:0] after_b_tx;
  logic [CHIRP_W-1:0] after_b_chirp;
  logic               after_s_open;
  logic [  BIN_W-1:0] after_s_bin;
  logic [        3:0] after_s_tx;
  logic [CHIRP_W-1:0] after_s_chirp;
  logic               after_c_open;
  logic [  BIN_W-1:0] after_c_bin;
  logic [        3:0] after_c_tx;
  logic [CHIRP_W-1:0] after_c_chirp;
  logic               oldest_open;
  logic [  BIN_W-1:0] oldest_bin;
  logic [        3:0] oldest_tx;
  logic [CHIRP_W-1:0] oldest_chirp;
  logic [  BIN_W-1:0] oldest_row_start;

  always_comb begin
    after_b_open  = i_a_valid || i_frame_open;
    after_b_bin   = i_a_valid ? i_a_bin : i_bin;
    after_b_tx    = i_a_valid ? i_a_tx : i_tx;
    after_b_chirp = i_a_valid ? i_a_chirp : i_chirp;
    after_s_open  = i_b_valid || after_b_open;
    after_s_bin   = i_b_valid ? i_b_bin : after_b_bin;
    after_s_tx    = i_b_valid ? i_b_tx : after_b_tx;
    after_s_chirp = i_b_valid ? i_b_chirp : after_b_chirp;
    after_c_open  = i_s_valid || after_s_open;
    after_c_bin   = i_s_valid ? i_s_bin : after_s_bin;
    after_c_tx    = i_s_valid ? i_s_tx : after_s_tx;
    after_c_chirp = i_s_valid ? i_s_chirp : after_s_chirp;
    oldest_open   = i_c_valid || after_c_open;
    oldest_bin    = i_c_valid ? i_c_bin : after_c_bin;
    oldest_tx     = i_c_valid ? i_c_tx : after_c_tx;
    oldest_chirp  = i_c_valid ? i_c_chirp : after_c_chirp;
  end

  assign oldest_row_start = oldest_bin & ~r_mask;

  // The second piece is the row just before the oldest word's row, or the
  // frame's last row once every word has passed stage C
  function automatic logic row_before_oldest(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                             input logic [CHIRP_W-1:0] chirp, input logic eof);
    return eof ? !oldest_open : (oldest_open && is_next(
        bin, tx, chirp, oldest_row_start, oldest_tx, oldest_chirp
    ));
  endfunction

  // Layout of a row request, first piece and second piece
  function automatic logic first_piece_ok(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                          input logic [CHIRP_W-1:0] chirp);
    logic [AXI_ADDR_W-1:0] addr;
    logic [           4:0] beats;
    addr  = row_address(bin, tx, chirp);
    beats = first_beats(addr);
    return (i_d_addr == addr) && (i_d_cut == (beats != row_beats)) &&
        (5'(i_d_len) == beats - 5'd1) &&
        (!i_d_cut || ((5'(i_d_rest_len) == row_beats - beats - 5'd1) &&
                      (i_d_next_page == addr[AXI_ADDR_W-1:12] + 1'b1)));
  endfunction

  function automatic logic second_piece_ok(input logic [BIN_W-1:0] bin, input logic [3:0] tx,
                                           input logic [CHIRP_W-1:0] chirp);
    logic [AXI_ADDR_W-1:0] addr;
    logic [           4:0] beats;
    addr  = row_address(bin, tx, chirp);
    beats = first_beats(addr);
    return (beats != row_beats) && (i_piece_addr == {addr[AXI_ADDR_W-1:12] + 1'b1, 12'h000}) &&
        (5'(i_piece_len) == row_beats - beats - 5'd1);
  endfunction

  logic l_counters_idle;
  logic l_counters_in_frame;
  logic l_block_slot;
  logic l_stage_a;
  logic l_stage_b;
  logic l_stage_s;
  logic l_stage_c;
  logic l_stage_d;
  logic l_piece;
  logic l_exp_request;
  logic l_config_idle;
  logic l_count;

  assign l_counters_idle = i_frame_open || ((i_bin == '0) && (i_tx == '0) && (i_chirp == '0));
  assign l_counters_in_frame = !i_frame_open || in_frame(i_bin, i_tx, i_chirp);
  assign l_block_slot = !i_frame_open || (i_bin == '0) || (i_block_slot == block_slot(
      i_bin - 1'b1, i_tx
  ));

  assign l_stage_a = !i_a_valid || (in_frame(
      i_a_bin, i_a_tx, i_a_chirp
  ) && eof_matches(
      i_a_eof, is_last(i_a_bin, i_a_tx, i_a_chirp)
  ) && (i_a_block_slot == block_slot(
      i_a_bin, i_a_tx
  )) && (i_a_eof ? !i_frame_open : (i_frame_open && is_next(
      i_a_bin, i_a_tx, i_a_chirp, i_bin, i_tx, i_chirp
  ))));

  assign l_stage_b = !i_b_valid || (in_frame(
      i_b_bin, i_b_tx, i_b_chirp
  ) && eof_matches(
      i_b_eof, is_last(i_b_bin, i_b_tx, i_b_chirp)
  ) && (i_b_row_unit == row_unit(
      i_b_bin, i_b_tx, i_b_chirp
  )) && (i_b_exp_unit == exp_unit(
      i_b_bin, i_b_tx, i_b_chirp
  )) && (i_b_eof ? !after_b_open : (after_b_open && is_next(
      i_b_bin, i_b_tx, i_b_chirp, after_b_bin, after_b_tx, after_b_chirp
  ))));

  assign l_stage_s = !i_s_valid || (in_frame(
      i_s_bin, i_s_tx, i_s_chirp
  ) && eof_matches(
      i_s_eof, is_last(i_s_bin, i_s_tx, i_s_chirp)
  ) && (SPAN_W'(i_s_row_scaled) == by_row_entries(
      SPAN_W'(row_unit(i_s_bin, i_s_tx, i_s_chirp))
  )) && (i_s_exp_unit == exp_unit(
      i_s_bin, i_s_tx, i_s_chirp
  )) && (i_s_eof ? !after_s_open : (after_s_open && is_next(
      i_s_bin, i_s_tx, i_s_chirp, after_s_bin, after_s_tx, after_s_chirp
  ))));

  assign l_stage_c = !i_c_valid || (in_frame(
      i_c_bin, i_c_tx, i_c_chirp
  ) && eof_matches(
      i_c_eof, is_last(i_c_bin, i_c_tx, i_c_chirp)
  ) && (i_c_row_addr == row_address(
      i_c_bin, i_c_tx, i_c_chirp
  )) && (i_c_exp_addr == exp_address(
      i_c_bin, i_c_tx, i_c_chirp
  )) && (i_c_eof ? !after_c_open : (after_c_open && is_next(
      i_c_bin, i_c_tx, i_c_chirp, after_c_bin, after_c_tx, after_c_chirp
  ))));

  // Stage D pushes a row's first piece, and the second piece follows in the
  // next cycle, before the next row reaches stage D
  assign l_stage_d = !i_d_valid || (in_frame(
      d_bin_r, d_tx_r, d_chirp_r
  ) && ((d_bin_r & r_mask) == r_mask) && eof_matches(
      d_eof_r, is_last(d_bin_r, d_tx_r, d_chirp_r)
  ) && !i_piece_valid && first_piece_ok(
      d_bin_r, d_tx_r, d_chirp_r
  ) && (d_eof_r ? !oldest_open : (oldest_open && is_next(
      d_bin_r, d_tx_r, d_chirp_r, oldest_bin, oldest_tx, oldest_chirp
  ))));

  assign l_piece = !i_piece_valid || (in_frame(
      piece_bin_r, piece_tx_r, piece_chirp_r
  ) && ((piece_bin_r & r_mask) == r_mask) && eof_matches(
      piece_eof_r, is_last(piece_bin_r, piece_tx_r, piece_chirp_r)
  ) && !(i_c_valid && ((i_c_bin & r_mask) == r_mask)) && second_piece_ok(
      piece_bin_r, piece_tx_r, piece_chirp_r
  ) && row_before_oldest(
      piece_bin_r, piece_tx_r, piece_chirp_r, piece_eof_r
  ));

  // A pending exponent request holds its group's address, and once it
  // carries eof no word of the frame is left before stage D
  assign l_exp_request = !i_exp_req_pending || (in_frame(
      exp_bin_r, exp_tx_r, exp_chirp_r
  ) && (exp_bin_r[2:0] == 3'd7) && (i_exp_addr == exp_address(
      exp_bin_r, exp_tx_r, exp_chirp_r
  )) && eof_matches(
      i_exp_eof, is_last(exp_bin_r, exp_tx_r, exp_chirp_r)
  ) && (!i_exp_eof || !oldest_open));

  assign l_config_idle = !(i_ctx_taken || i_cfg_loaded) ||
      (!oldest_open && !i_d_valid && !i_piece_valid && !i_exp_pending && !i_exp_req_pending);

  // The tracked beat has been written exactly when its row is older than
  // every word before stage D, or the frame's last request is pending, less
  // the row in stage D and the second piece of a cut row.
  logic       in_d_row;
  logic       in_piece_row;
  logic [1:0] count_expected;

  assign in_d_row = i_d_valid && (d_bin_r == cell_row_end) && (d_tx_r == cell_tx) &&
      (d_chirp_r == cell_chirp);
  assign in_piece_row = i_piece_valid && (piece_bin_r == cell_row_end) &&
      (piece_tx_r == cell_tx) && (piece_chirp_r == cell_chirp);

  always_comb begin
    if (in_d_row) count_expected = 2'd0;
    else if (in_piece_row) count_expected = 2'(beat_in_first);
    else if (oldest_open) count_expected = 2'(precedes(
        cell_row_end, cell_tx, cell_chirp, oldest_bin, oldest_tx, oldest_chirp
    ));
    else count_expected = 2'(i_exp_req_pending && i_exp_eof);
  end

  assign l_count = short_r || (count_r == count_expected);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Mode read from the captured context in the load cycle
  logic       load_r;
  cube_mant_e load_mant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= i_ctx_taken && !i_cfg_loaded;
    end
    load_mant_r <= i_ctx_mant;
  end

  logic mode_loaded;
  logic beat_once;
  logic beat_written;
  logic row_in_region;
  logic exp_in_region;
  logic in_page;
  logic one_request;

  assign mode_loaded   = !load_r || (i_mant == load_mant_r);
  assign beat_once     = !(i_row_req && covers) || (count_r == '0);
  assign beat_written  = !frame_end || short_r || (count_r == 2'd1);
  assign row_in_region = !i_row_req || ((req_addr >= cube_base) && (req_end <= cube_end));
  assign exp_in_region = !i_exp_req_push || ((req_addr >= rexp_base) && (req_end <= rexp_end));
  assign in_page       = !i_req_push || ((13'(i_req.req.addr[11:0]) +
      ((13'(i_req.req.len) + 1'b1) << BEAT_SHIFT)) <= 13'h1000);
  assign one_request   = (32'(i_row_req) + 32'(i_exp_req_push) <= 1) &&
      (i_req_push == (i_row_req || i_exp_req_push));

`ifdef FORMAL

  // ==========================================================================
  // Proved form
  // ==========================================================================

  // Input contract of the unit: eof marks exactly the frame's last word
  e_eof_at_frame_end :
  assume property (@(posedge i_clk) !(i_rst_n && i_accept) || (i_eof == frame_last));

  // Lemmas, proved with the properties
  f_counters_idle :
  assert property (@(posedge i_clk) !i_rst_n || l_counters_idle);
  f_counters_in_frame :
  assert property (@(posedge i_clk) !i_rst_n || l_counters_in_frame);
  f_block_slot :
  assert property (@(posedge i_clk) !i_rst_n || l_block_slot);
  f_stage_a :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_a);
  f_stage_b :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_b);
  f_stage_s :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_s);
  f_stage_c :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_c);
  f_stage_d :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_d);
  f_piece :
  assert property (@(posedge i_clk) !i_rst_n || l_piece);
  f_exp_request :
  assert property (@(posedge i_clk) !i_rst_n || l_exp_request);
  f_config_idle :
  assert property (@(posedge i_clk) !i_rst_n || l_config_idle);
  f_never_short :
  assert property (@(posedge i_clk) !i_rst_n || !short_r);
  f_mode_loaded :
  assert property (@(posedge i_clk) !i_rst_n || mode_loaded);

  // The count and the region checks are proved in separate tasks
`ifdef KR_FORMAL_REGIONS
  logic unused_count;

  assign unused_count = ^{beat_once, beat_written, l_count};

  f_row_in_region :
  assert property (@(posedge i_clk) !i_rst_n || row_in_region);
  f_exp_in_region :
  assert property (@(posedge i_clk) !i_rst_n || exp_in_region);
  f_in_page :
  assert property (@(posedge i_clk) !i_rst_n || in_page);
`else
  logic unused_regions;

  assign unused_regions = ^{row_in_region, exp_in_region, in_page};

  f_count :
  assert property (@(posedge i_clk) !i_rst_n || l_count);
  f_beat_once :
  assert property (@(posedge i_clk) !i_rst_n || beat_once);
  f_beat_written :
  assert property (@(posedge i_clk) !i_rst_n || beat_written);
  f_one_request :
  assert property (@(posedge i_clk) !i_rst_n || one_request);
  f_frame_checked :
  cover property (@(posedge i_clk) i_rst_n && frame_end && !short_r && (count_r == 2'd1));
`endif

`elsif SYNTHESIS
`else

  // ==========================================================================
  // Simulation form
  // ==========================================================================

  a_beat_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_req && covers |-> count_r == '0);
  a_beat_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   frame_end && !short_r |-> count_r == 2'd1);
  a_row_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_row_req |-> req_addr >= cube_base && req_end <= cube_end);
  a_exp_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_exp_req_push |-> req_addr >= rexp_base && req_end <= rexp_end);
  a_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_push |-> in_page);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_request);
  a_mode_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r |-> i_mant == load_mant_r);

  a_counters_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_counters_idle);
  a_counters_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_counters_in_frame);
  a_block_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_block_slot);
  a_stage_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_a);
  a_stage_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_b);
  a_stage_s :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_s);
  a_stage_c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_c);
  a_stage_d :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_d);
  a_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_piece);
  a_exp_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_exp_request);
  a_config_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_config_idle);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_count);

  c_beat_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && count_r == 2'd1);

`endif

endmodule
