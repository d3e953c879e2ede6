// ============================================================================
// tb_kr_cube_cover.sv : cover points of the kr_cube testbench
// ============================================================================

module tb_kr_cube_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        word_valid,
    input logic        word_ready,
    input logic        done_valid,
    input logic [15:0] ecc_corr,
    input logic [15:0] ecc_uncorr
);

  c_cube_staging_full : cover property (@(posedge clk) rst_n && word_valid && !word_ready);

  c_cube_ecc_corrected : cover property (@(posedge clk) rst_n && done_valid && ecc_corr != '0);

  c_cube_ecc_uncorrected :
  cover property (@(posedge clk) rst_n && done_valid && ecc_uncorr != '0);

endmodule

bind tb_kr_cube tb_kr_cube_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .word_valid(word_valid),
    .word_ready(word_ready),
    .done_valid(done_valid),
    .ecc_corr  (ecc_corr),
    .ecc_uncorr(ecc_uncorr)
);
