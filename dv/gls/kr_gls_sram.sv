// ============================================================================
// kr_gls_sram.sv : gate-level model of a one-port fakeram macro
// ============================================================================

module kr_gls_sram #(
    parameter int WORDS  = 2048,
    parameter int BITS   = 39,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  // The Liberty view leaves the read data of a write undefined, so it goes
  // unknown. An unknown enable or write address spoils every word, because a
  // real array would be written at an unknown place.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        for (int word = 0; word < WORDS; word++) mem[word] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
