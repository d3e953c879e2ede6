// ============================================================================
// kr_apb_bfm.sv : APB4 manager tasks for testbenches
// ============================================================================

module kr_apb_bfm (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [15:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int unsigned timeout_cycles = 64;
  int          errors;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = 4'hF;
    o_pprot   = '0;
    errors    = 0;
  end

  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waited = 0;
    @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
    o_pstrb   <= write ? strb : 4'h0;
    @(posedge i_clk);
    o_penable <= 1'b1;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_pready && waited < timeout_cycles);
    if (!i_pready) begin
      $error("APB %s of %h timed out", write ? "write" : "read", addr);
      errors++;
    end
    rdata  = i_prdata;
    slverr = i_pslverr;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // Write that must complete without PSLVERR
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic slverr;
    write(addr, data, slverr);
    if (slverr) begin
      $error("APB write %h = %h answered PSLVERR", addr, data);
      errors++;
    end
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    read(addr, data, slverr);
    if (slverr) begin
      $error("APB read %h answered PSLVERR", addr);
      errors++;
    end
  endtask

endmodule
