// ============================================================================
// kr_tb_axi_if.sv : AXI4 manager port bundle for testbenches
// ============================================================================

interface kr_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import kr_pkg::*;

  // Write address
  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;

  // Write data and response
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;

  // Read address
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;

  // Read data
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  // Bursts in flight, counted from the manager reset
  int                    reads;
  int                    writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads  <= 0;
      writes <= 0;
    end else begin
      reads  <= reads + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes <= writes + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  // Memory model side, which ignores the cache and protection attributes
  modport mem(
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp,
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast
  );

endinterface
