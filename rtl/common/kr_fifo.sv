// ============================================================================
// kr_fifo.sv : synchronous valid/ready FIFO on a RAM wrapper
// ============================================================================

module kr_fifo #(
    parameter int DEPTH         = 64,
    parameter int WIDTH         = 32,
    parameter int COUNT_W       = $clog2(DEPTH + 1),
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic               push;
  logic               pop_ram;
  logic [  WIDTH-1:0] ram_rd_data;

  assign o_ready = (ram_count_r != COUNT_W'(DEPTH));
  assign push    = i_valid && o_ready;

  kr_ram_1r1w #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (pop_ram),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Read-ahead into an output register
  // ==========================================================================

  // The RAM read takes a cycle, so one read is kept in flight and its data
  // lands in the output register or, when that is full, in the spare.
  logic             fetch_r;
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;
  logic             out_pop;
  logic [      1:0] held_nxt;

  assign out_pop  = out_valid_r && i_ready;
  assign held_nxt = 2'(out_valid_r) + 2'(spare_valid_r) + 2'(fetch_r) - 2'(out_pop);
  assign pop_ram  = (ram_count_r != '0) && (held_nxt < 2'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      ram_count_r   <= '0;
      fetch_r       <= 1'b0;
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= (wr_ptr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (pop_ram) rd_ptr_r <= (rd_ptr_r == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      ram_count_r <= ram_count_r + COUNT_W'(push) - COUNT_W'(pop_ram);
      fetch_r     <= pop_ram;

      // Output register refill order: spare, then returning read
      if (!out_valid_r || out_pop) begin
        if (spare_valid_r) begin
          out_valid_r   <= 1'b1;
          spare_valid_r <= fetch_r;
        end else begin
          out_valid_r <= fetch_r;
        end
      end else if (fetch_r) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_valid_r || out_pop) begin
      out_data_r <= spare_valid_r ? spare_data_r : ram_rd_data;
      if (spare_valid_r && fetch_r) spare_data_r <= ram_rd_data;
    end else if (fetch_r) begin
      spare_data_r <= ram_rd_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data = out_data_r;
  assign o_count = ram_count_r + COUNT_W'(fetch_r) + COUNT_W'(out_valid_r) +
                   COUNT_W'(spare_valid_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= COUNT_W'(DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_ram |-> ram_count_r != '0);
  a_held_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   2'(out_valid_r) + 2'(spare_valid_r) + 2'(fetch_r) <= 2'd2);
  a_count_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(o_count) == 32'(ram_count_r) + 32'(fetch_r) + 32'(out_valid_r) +
                   32'(spare_valid_r));
  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}));
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);
  a_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data));
`endif

endmodule
