// ============================================================================
// tb_kr_ingress_cover.sv : cover points of the kr_ingress testbench
// ============================================================================

module tb_kr_ingress_cover
  import kr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [NPORT-1:0] tvalid,
    input logic [NPORT-1:0] tready,
    input logic [NPORT-1:0] smp_valid,
    input logic [NPORT-1:0] smp_ready,
    input logic             acq_abort,
    input logic             discard
);

  c_ingress_fifo_full : cover property (@(posedge clk) rst_n && (tvalid & ~tready) != '0);

  c_ingress_output_stall :
  cover property (@(posedge clk) rst_n && (smp_valid & ~smp_ready) != '0);

  c_ingress_abort : cover property (@(posedge clk) rst_n && acq_abort);

  c_ingress_discard : cover property (@(posedge clk) rst_n && discard);

endmodule

bind tb_kr_ingress tb_kr_ingress_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .tvalid   (tvalid),
    .tready   (tready),
    .smp_valid(smp_valid),
    .smp_ready(smp_ready),
    .acq_abort(acq_abort),
    .discard  (discard)
);
