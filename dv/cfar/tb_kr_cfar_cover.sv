// ============================================================================
// tb_kr_cfar_cover.sv : cover points of the kr_cfar testbench
// ============================================================================

module tb_kr_cfar_cover (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic idle,
    input logic pw_valid,
    input logic pw_ready,
    input logic det_valid,
    input logic det_ready,
    input logic det_overflow
);

  c_cfar_input_stall : cover property (@(posedge clk) rst_n && pw_valid && !pw_ready);

  c_cfar_output_stall : cover property (@(posedge clk) rst_n && det_valid && !det_ready);

  c_cfar_list_overflow : cover property (@(posedge clk) rst_n && !det_overflow ##1 det_overflow);

  c_cfar_abort_busy : cover property (@(posedge clk) rst_n && abort && !idle);

endmodule

bind tb_kr_cfar tb_kr_cfar_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .idle        (idle),
    .pw_valid    (pw_valid),
    .pw_ready    (pw_ready),
    .det_valid   (det_valid),
    .det_ready   (det_ready),
    .det_overflow(det_overflow)
);
