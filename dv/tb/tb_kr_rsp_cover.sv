// ============================================================================
// tb_kr_rsp_cover.sv : cover points of the top-level testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_kr_rsp_cover
  import kr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [   NPORT-1:0] axis_tvalid,
    input logic [   NPORT-1:0] axis_tready,
    input logic                psel,
    input logic                penable,
    input logic                pready,
    input logic                pslverr,
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic                rvalid,
    input logic                rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                awvalid,
    input logic                awready,
    input logic                wvalid,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                irq_overflow,
    input logic                irq_error
);

  localparam int IN_FLIGHT = 8;

  // ==========================================================================
  // Transactions in flight
  // ==========================================================================

  int                reads;
  int                writes;
  logic [AXI_ID_W-1:0] read_order[$];
  logic              out_of_order;

  always @(posedge clk) begin
    out_of_order <= 1'b0;
    if (!rst_n) begin
      reads  <= 0;
      writes <= 0;
      read_order.delete();
    end else begin
      reads  <= reads + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes <= writes + int'(awvalid && awready) - int'(bvalid && bready);
      if (arvalid && arready) read_order.push_back(arid);
      if (rvalid && rready && rlast) begin
        if (read_order.size() != 0 && read_order[0] != rid) out_of_order <= 1'b1;
        foreach (read_order[k]) begin
          if (read_order[k] == rid) begin
            read_order.delete(k);
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_top_axis_backpressure :
  cover property (@(posedge clk) rst_n && (axis_tvalid & ~axis_tready) != '0);

  c_top_read_error :
  cover property (@(posedge clk) rst_n && rvalid && rready && rresp[1]);

  c_top_write_error :
  cover property (@(posedge clk) rst_n && bvalid && bready && bresp[1]);

  c_top_apb_error :
  cover property (@(posedge clk) rst_n && psel && penable && pready && pslverr);

  c_top_reset_in_traffic :
  cover property (@(posedge clk) rst_n && (reads != 0 || writes != 0 || axis_tvalid != '0)
                  ##1 !rst_n);

  c_top_reads_in_flight : cover property (@(posedge clk) rst_n && reads >= IN_FLIGHT);

  c_top_writes_in_flight : cover property (@(posedge clk) rst_n && writes >= IN_FLIGHT);

  c_top_read_out_of_order : cover property (@(posedge clk) rst_n && out_of_order);

  c_top_irq_overflow : cover property (@(posedge clk) rst_n && !irq_overflow ##1 irq_overflow);

  c_top_irq_error : cover property (@(posedge clk) rst_n && !irq_error ##1 irq_error);

endmodule

bind tb_kr_rsp tb_kr_rsp_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .axis_tvalid (axis_tvalid),
    .axis_tready (axis_tready),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .arid        (axi.arid),
    .rvalid      (axi.rvalid),
    .rready      (axi.rready),
    .rid         (axi.rid),
    .rresp       (axi.rresp),
    .rlast       (axi.rlast),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .wvalid      (axi.wvalid),
    .bvalid      (axi.bvalid),
    .bready      (axi.bready),
    .bresp       (axi.bresp),
    .irq_overflow(irq_overflow),
    .irq_error   (irq_error)
);
