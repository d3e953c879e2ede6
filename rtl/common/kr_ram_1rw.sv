// ============================================================================
// kr_ram_1rw.sv : single-port synchronous RAM wrapper
// ============================================================================

module kr_ram_1rw #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_wr) mem[i_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !i_wr) o_rd_data <= mem[i_addr];
  end

endmodule
