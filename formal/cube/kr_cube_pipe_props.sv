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
    input logic       [      PAGE_W-1:0] i_cube_page,
    input logic       [      PAGE_W-1:0] i_rexp_page,
    input logic                          i_row_push,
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
    input logic                          i_c_valid,
    input logic       [       BIN_W-1:0] i_c_bin,
    input logic       [             3:0] i_c_tx,
    input logic       [     CHIRP_W-1:0] i_c_chirp,
    input logic                          i_c_eof,
    input logic       [  AXI_ADDR_W-1:0] i_c_row_addr,
    input logic       [  AXI_ADDR_W-1:0] i_c_exp_addr
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int SPAN_W = AXI_ADDR_W + 1;

  // ==========================================================================
  // Tracked cell
  // ==========================================================================

  // The raw coordinates hold whatever value they start with, so a proof
  // tracks a cell of the solver's choice and a simulation a random one.
  logic [  BIN_W-1:0] cell_bin_raw_r;
  logic [CHIRP_W-1:0] cell_chirp_raw_r;
  logic [        3:0] cell_tx_raw_r;

  always_ff @(posedge i_clk) begin
    cell_bin_raw_r   <= cell_bin_raw_r;
    cell_chirp_raw_r <= cell_chirp_raw_r;
    cell_tx_raw_r    <= cell_tx_raw_r;
  end

  logic [  BIN_W-1:0] cell_bin;
  logic [CHIRP_W-1:0] cell_chirp;
  logic [        3:0] cell_tx;

  assign cell_bin   = cell_bin_raw_r & i_bin_last;
  assign cell_chirp = cell_chirp_raw_r & i_chirp_last;
  assign cell_tx    = (cell_tx_raw_r < i_num_tx) ? cell_tx_raw_r : '0;

  // ==========================================================================
  // Reference layout
  // ==========================================================================

  // Cell address from the tile layout, with R = 8 or 4 and C = 8 / R
  logic [       1:0] log2_r;
  logic [       1:0] log2_c;
  logic [SPAN_W-1:0] block_slots;
  logic [SPAN_W-1:0] tile;
  logic [SPAN_W-1:0] cube_base;
  logic [SPAN_W-1:0] rexp_base;
  logic [SPAN_W-1:0] cube_end;
  logic [SPAN_W-1:0] rexp_end;
  logic [SPAN_W-1:0] cell_addr;
  logic [SPAN_W-1:0] req_addr;
  logic [SPAN_W-1:0] req_end;

  assign log2_r = i_r8 ? 2'd3 : 2'd2;
  assign log2_c = 2'd3 - log2_r;

  // Range block times T by shift and add, T being at most 12
  always_comb begin
    block_slots = '0;
    for (int k = 0; k < 4; k++) begin
      if (i_num_tx[k]) block_slots = block_slots + (SPAN_W'(cell_bin >> log2_r) << k);
    end
  end

  assign tile = ((block_slots + SPAN_W'(cell_tx)) << (i_log2_nd - 4'(log2_c))) +
      SPAN_W'(cell_chirp >> log2_c);
  assign cube_base = {1'b0, i_cube_page, 12'h000};
  assign rexp_base = {1'b0, i_rexp_page, 12'h000};
  assign cube_end = cube_base + (SPAN_W'(i_num_tx) << (5'(i_log2_nr) + 5'(i_log2_nd) + 5'd6));
  assign rexp_end = rexp_base + (SPAN_W'(i_num_tx) << (5'(i_log2_nr) + 5'(i_log2_nd) + 5'd3));
  assign cell_addr = cube_base + (tile << 9) + ((((SPAN_W'(cell_chirp) & ((SPAN_W'(1) << log2_c) - 1'b1)) << log2_r) +
       (SPAN_W'(cell_bin) & ((SPAN_W'(1) << log2_r) - 1'b1))) << 6);
  assign req_addr = {1'b0, i_req.req.addr};
  assign req_end = req_addr + ((SPAN_W'(i_req.req.len) + 1'b1) << $clog2(BEAT_BYTES));

  // ==========================================================================
  // Writes of the tracked cell in the current frame
  // ==========================================================================

  logic       frame_last;
  logic       covers;
  logic       frame_end;
  logic [1:0] count_r;
  logic       short_r;

  assign frame_last = i_bin_end && (i_tx == i_num_tx - 1'b1) && (i_chirp == i_chirp_last);
  assign covers     = (req_addr <= cell_addr) && (cell_addr < req_end);
  assign frame_end  = i_exp_req_push && i_req.eof;

  // A frame closed early by eof leaves later cells unwritten by design
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      short_r <= 1'b0;
    end else begin
      if (frame_end) count_r <= '0;
      else if (i_row_push && covers && (count_r != 2'd3)) count_r <= count_r + 1'b1;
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

  // Row index (bin / R) x T + t, by shift and add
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

  function automatic logic [AXI_ADDR_W-1:0] row_address(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return AXI_ADDR_W'(cube_base + (SPAN_W'(row_unit(bin, tx, chirp)) << (4'd6 + 4'(log2_r))));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] exp_address(
      input logic [BIN_W-1:0] bin, input logic [3:0] tx, input logic [CHIRP_W-1:0] chirp);
    return AXI_ADDR_W'(rexp_base + (SPAN_W'(exp_unit(bin, tx, chirp)) << 6));
  endfunction

  // Coordinates of the pending exponent request
  logic [  BIN_W-1:0] exp_bin_r;
  logic [        3:0] exp_tx_r;
  logic [CHIRP_W-1:0] exp_chirp_r;

  always_ff @(posedge i_clk) begin
    if (i_c_valid && (i_c_bin[2:0] == 3'd7)) begin
      exp_bin_r   <= i_c_bin;
      exp_tx_r    <= i_c_tx;
      exp_chirp_r <= i_c_chirp;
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

  // Youngest position after each stage, and the oldest word not yet pushed
  logic               after_c_open;
  logic [  BIN_W-1:0] after_c_bin;
  logic [        3:0] after_c_tx;
  logic [CHIRP_W-1:0] after_c_chirp;
  logic               after_b_open;
  logic [  BIN_W-1:0] after_b_bin;
  logic [        3:0] after_b_tx;
  logic [CHIRP_W-1:0] after_b_chirp;
  logic               oldest_open;
  logic [  BIN_W-1:0] oldest_bin;
  logic [        3:0] oldest_tx;
  logic [CHIRP_W-1:0] oldest_chirp;
  logic [  BIN_W-1:0] cell_row_end;

  always_comb begin
    after_b_open  = i_a_valid || i_frame_open;
    after_b_bin   = i_a_valid ? i_a_bin : i_bin;
    after_b_tx    = i_a_valid ? i_a_tx : i_tx;
    after_b_chirp = i_a_valid ? i_a_chirp : i_chirp;
    after_c_open  = i_b_valid || after_b_open;
    after_c_bin   = i_b_valid ? i_b_bin : after_b_bin;
    after_c_tx    = i_b_valid ? i_b_tx : after_b_tx;
    after_c_chirp = i_b_valid ? i_b_chirp : after_b_chirp;
    oldest_open   = i_c_valid || after_c_open;
    oldest_bin    = i_c_valid ? i_c_bin : after_c_bin;
    oldest_tx     = i_c_valid ? i_c_tx : after_c_tx;
    oldest_chirp  = i_c_valid ? i_c_chirp : after_c_chirp;
  end

  assign cell_row_end = cell_bin | (i_r8 ? BIN_W'(7) : BIN_W'(3));

  logic l_counters_idle;
  logic l_counters_in_frame;
  logic l_block_slot;
  logic l_stage_a;
  logic l_stage_b;
  logic l_stage_c;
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

  // A pending exponent request is pushed before the next group reaches
  // stage C, and while its own entry waits no later word is accepted.
  assign l_exp_request = !i_exp_req_pending ||
      (!i_c_valid && (!i_exp_pending || (!i_a_valid && !i_b_valid)) &&
       in_frame(
      exp_bin_r, exp_tx_r, exp_chirp_r
  ) && (exp_bin_r[2:0] == 3'd7) && (i_exp_addr == exp_address(
      exp_bin_r, exp_tx_r, exp_chirp_r
  )) && eof_matches(
      i_exp_eof, is_last(exp_bin_r, exp_tx_r, exp_chirp_r)
  ) && (!i_exp_eof || !oldest_open));

  assign l_config_idle = !(i_ctx_taken || i_cfg_loaded) ||
      (!oldest_open && !i_exp_pending && !i_exp_req_pending);

  // The tracked row has been pushed exactly when it is older than every word
  // still in the pipeline, or when the frame's last request is pending.
  assign l_count = short_r || (count_r == (oldest_open ? 2'(precedes(
      cell_row_end, cell_tx, cell_chirp, oldest_bin, oldest_tx, oldest_chirp
  )) : 2'(i_exp_req_pending && i_exp_eof)));

`ifdef FORMAL

  // ==========================================================================
  // Proved form
  // ==========================================================================

  // Input contract of the unit: eof marks exactly the frame's last word
  e_eof_at_frame_end :
  assume property (@(posedge i_clk) !(i_rst_n && i_accept) || (i_eof == frame_last));

  // The count and the region checks are proved in separate tasks
`ifdef KR_FORMAL_CELLS
  logic unused_regions;

  assign unused_regions = ^{cube_end, rexp_end};
`endif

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
  f_stage_c :
  assert property (@(posedge i_clk) !i_rst_n || l_stage_c);
  f_exp_request :
  assert property (@(posedge i_clk) !i_rst_n || l_exp_request);
  f_config_idle :
  assert property (@(posedge i_clk) !i_rst_n || l_config_idle);
  f_never_short :
  assert property (@(posedge i_clk) !i_rst_n || !short_r);

`ifndef KR_FORMAL_REGIONS
  logic cell_once;
  logic cell_written;
  logic one_request;

  assign cell_once    = !(i_row_push && covers) || (count_r == '0);
  assign cell_written = !frame_end || short_r || (count_r == 2'd1);
  assign one_request  = !(i_row_push && i_exp_req_push);

  f_count :
  assert property (@(posedge i_clk) !i_rst_n || l_count);
  f_cell_once :
  assert property (@(posedge i_clk) !i_rst_n || cell_once);
  f_cell_written :
  assert property (@(posedge i_clk) !i_rst_n || cell_written);
  f_one_request :
  assert property (@(posedge i_clk) !i_rst_n || one_request);
  f_frame_checked :
  cover property (@(posedge i_clk) i_rst_n && frame_end && !short_r && (count_r == 2'd1));
`endif
`ifndef KR_FORMAL_CELLS
  logic row_in_region;
  logic exp_in_region;

  assign row_in_region = !i_row_push || ((req_addr >= cube_base) && (req_end <= cube_end));
  assign exp_in_region = !i_exp_req_push || ((req_addr >= rexp_base) && (req_end <= rexp_end));

  f_row_in_region :
  assert property (@(posedge i_clk) !i_rst_n || row_in_region);
  f_exp_in_region :
  assert property (@(posedge i_clk) !i_rst_n || exp_in_region);
`endif

`elsif SYNTHESIS
`else

  // ==========================================================================
  // Simulation form
  // ==========================================================================

  a_cell_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_push && covers |-> count_r == '0);
  a_cell_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   frame_end && !short_r |-> count_r == 2'd1);
  a_row_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_row_push |-> req_addr >= cube_base && req_end <= cube_end);
  a_exp_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_exp_req_push |-> req_addr >= rexp_base && req_end <= rexp_end);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_row_push && i_exp_req_push));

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
  a_stage_c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_stage_c);
  a_exp_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_exp_request);
  a_config_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_config_idle);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_count);

  c_cell_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && count_r == 2'd1);

`endif

endmodule
