// ============================================================================
// tb_axi_mgr_cover.sv : cover points of the AXI manager testbench
// ============================================================================

module tb_axi_mgr_cover
  import kr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                arvalid,
    input logic                arready,
    input logic                rvalid,
    input logic                rready,
    input logic                rlast,
    input logic                awvalid,
    input logic                awready,
    input logic                bvalid,
    input logic                bready,
    input logic                rd_err_valid,
    input logic                wr_err_valid
);

  localparam int READ_SLOTS  = 32;
  localparam int WRITE_SLOTS = 16;

  // Transactions in flight
  int reads;
  int writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads  <= 0;
      writes <= 0;
    end else begin
      reads  <= reads + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes <= writes + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  // Cover points
  c_mgr_reads_full : cover property (@(posedge clk) rst_n && reads == READ_SLOTS);

  c_mgr_writes_full : cover property (@(posedge clk) rst_n && writes == WRITE_SLOTS);

  c_mgr_read_error : cover property (@(posedge clk) rst_n && rd_err_valid);

  c_mgr_write_error : cover property (@(posedge clk) rst_n && wr_err_valid);

endmodule

bind tb_axi_mgr tb_axi_mgr_cover u_cover (
    .clk         (i_clk),
    .rst_n       (i_rst_n),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .rvalid      (axi.rvalid),
    .rready      (axi.rready),
    .rlast       (axi.rlast),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .bvalid      (axi.bvalid),
    .bready      (axi.bready),
    .rd_err_valid(rd_err_valid),
    .wr_err_valid(wr_err_valid)
);
