// ============================================================================
// tb_axi_mgr_cover.sv : cover points of the AXI manager testbench
// ============================================================================

module tb_axi_mgr_cover
  import kr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
          kr_tb_axi_if axi,
    input logic        rd_err_valid,
    input logic        wr_err_valid
);

  localparam int READ_SLOTS = 32;
  localparam int WRITE_SLOTS = 16;

  // Cover points
  c_mgr_reads_full :
  cover property (@(posedge clk) rst_n && axi.reads == READ_SLOTS);

  c_mgr_writes_full :
  cover property (@(posedge clk) rst_n && axi.writes == WRITE_SLOTS);

  c_mgr_read_error :
  cover property (@(posedge clk) rst_n && rd_err_valid);

  c_mgr_write_error :
  cover property (@(posedge clk) rst_n && wr_err_valid);

endmodule

bind tb_axi_mgr tb_axi_mgr_cover u_cover (
    .clk         (i_clk),
    .rst_n       (i_rst_n),
    .axi         (axi),
    .rd_err_valid(rd_err_valid),
    .wr_err_valid(wr_err_valid)
);
