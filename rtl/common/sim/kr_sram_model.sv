// ============================================================================
// kr_sram_model.sv : behavioural model of a one-port fakeram macro
// ============================================================================

module kr_sram_model #(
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

  // The Liberty view gives rd_out no value after a write, so the model makes
  // it unknown to catch any reader that relies on it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
