// ============================================================================
// kr_ctl_counter.sv : 32-bit event counter in two halves
// ============================================================================

module kr_ctl_counter #(
    parameter  int WIDTH  = 32,
    localparam int HALF_W = WIDTH / 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_inc,
    output logic [WIDTH-1:0] o_count
);

  logic [HALF_W-1:0] low_r;
  logic [HALF_W-1:0] high_r;

  // Count in two 16-bit halves, the high half stepping when the low half
  // wraps, so that no adder is wider than 16 bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r  <= '0;
      high_r <= '0;
    end else if (i_clear) begin
      low_r  <= HALF_W'(i_inc);
      high_r <= '0;
    end else if (i_inc) begin
      low_r <= low_r + 1'b1;
      if (low_r == '1) high_r <= high_r + 1'b1;
    end
  end

  assign o_count = {high_r, low_r};

  // Assertions
`ifndef SYNTHESIS
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_count == WIDTH'($past(
      i_inc
  )));
  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear && i_inc |=> o_count == $past(
      o_count
  ) + 1'b1);
`endif

endmodule
