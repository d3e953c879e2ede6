// ============================================================================
// kr_cube_pipe_props.sv : exactly-once cube addressing properties
// ============================================================================

module kr_cube_pipe_props
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_accept,
    input logic                     i_eof,
    input logic                     i_bin_end,
    input logic       [        3:0] i_tx,
    input logic       [CHIRP_W-1:0] i_chirp,
    input logic       [        3:0] i_num_tx,
    input logic       [CHIRP_W-1:0] i_chirp_last,
    input logic       [  BIN_W-1:0] i_bin_last,
    input logic       [        3:0] i_log2_nr,
    input logic       [        3:0] i_log2_nd,
    input logic                     i_r8,
    input logic       [ PAGE_W-1:0] i_cube_page,
    input logic       [ PAGE_W-1:0] i_rexp_page,
    input logic                     i_row_push,
    input logic                     i_exp_req_push,
    input req_entry_t               i_req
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
`ifdef KR_FORMAL_REGIONS
  logic unused_cells;

  assign unused_cells = short_r;
`endif

`ifndef KR_FORMAL_REGIONS
  logic cell_once;
  logic cell_written;
  logic one_request;

  assign cell_once    = !(i_row_push && covers) || (count_r == '0);
  assign cell_written = !frame_end || short_r || (count_r == 2'd1);
  assign one_request  = !(i_row_push && i_exp_req_push);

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

  c_cell_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && count_r == 2'd1);

`endif

endmodule
