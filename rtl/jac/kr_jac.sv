// ============================================================================
// kr_jac.sv : folded CORDIC Jacobi eigen-solver
// ============================================================================

module kr_jac
  import kr_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Microcode load
    input  logic        i_ram_wr_valid,
    input  cfg_ram_wr_t i_ram_wr,
    // Per-matrix settings, sampled with the first element
    input  logic        i_ucode_bank,
    input  logic [4:0]  i_iter,
    input  logic [3:0]  i_sweeps,
    // Matrix in
    input  logic        i_mat_valid,
    output logic        o_mat_ready,
    input  jac_in_t     i_mat,
    // Eigenvalues and eigenvectors out
    output logic        o_eig_valid,
    input  logic        i_eig_ready,
    output jac_out_t    o_eig
);

endmodule
