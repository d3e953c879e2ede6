// ============================================================================
// fakeregfile_array.sv : gate-level model of a fakeregfile macro
// ============================================================================

module fakeregfile_array #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown write enable or address spoils every word, as a real array
  // would be written at an unknown place
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
    end
  end

  // Reads return the old word on a collision and hold when not enabled
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
