// ============================================================================
// tb_kr_rsp_cover.sv : cover points of the top-level testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_kr_rsp_cover
  import kr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic        [NPORT-1:0] axis_tvalid,
    input logic        [NPORT-1:0] axis_tready,
    input logic                    psel,
    input logic                    penable,
    input logic                    pready,
    input logic                    pslverr,
          kr_tb_axi_if             axi,
    input logic                    irq_overflow,
    input logic                    irq_error
);

  localparam int IN_FLIGHT = 8;

  // ==========================================================================
  // Read return order
  // ==========================================================================

  logic [AXI_ID_W-1:0] read_order   [$];
  logic                out_of_order;

  always @(posedge clk) begin
    out_of_order <= 1'b0;
    if (!rst_n) begin
      read_order.delete();
    end else begin
      if (axi.arvalid && axi.arready) read_order.push_back(axi.arid);
      if (axi.rvalid && axi.rready && axi.rlast) begin
        if (read_order.size() != 0 && read_order[0] != axi.rid) out_of_order <= 1'b1;
        foreach (read_order[k]) begin
          if (read_order[k] == axi.rid) begin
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
  cover property (@(posedge clk) rst_n && axi.rvalid && axi.rready && axi.rresp[1]);

  c_top_write_error :
  cover property (@(posedge clk) rst_n && axi.bvalid && axi.bready && axi.bresp[1]);

  c_top_apb_error :
  cover property (@(posedge clk) rst_n && psel && penable && pready && pslverr);

  c_top_reset_in_traffic :
  cover property (@(posedge clk) rst_n && (axi.reads != 0 || axi.writes != 0 || axis_tvalid != '0)
                  ##1 !rst_n);

  c_top_reads_in_flight :
  cover property (@(posedge clk) rst_n && axi.reads >= IN_FLIGHT);

  c_top_writes_in_flight :
  cover property (@(posedge clk) rst_n && axi.writes >= IN_FLIGHT);

  c_top_read_out_of_order :
  cover property (@(posedge clk) rst_n && out_of_order);

  c_top_irq_overflow :
  cover property (@(posedge clk) rst_n && !irq_overflow ##1 irq_overflow);

  c_top_irq_error :
  cover property (@(posedge clk) rst_n && !irq_error ##1 irq_error);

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
    .axi         (axi),
    .irq_overflow(irq_overflow),
    .irq_error   (irq_error)
);
