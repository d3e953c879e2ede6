// ============================================================================
// kr_secded_dec.sv : two-stage SECDED check and correction
// ============================================================================

module kr_secded_dec
  import kr_pkg::*;
#(
    parameter int DATA_W = 64
) (
    input  logic                      i_clk,
    input  logic                      i_load,
    input  logic [        DATA_W-1:0] i_data,
    input  logic [SECDED_CHECK_W-1:0] i_check,
    output logic [        DATA_W-1:0] o_data,
    output logic                      o_corrected,
    output logic                      o_uncorrected
);

  localparam secded_columns_t COLUMNS = secded_columns();

  // ==========================================================================
  // Stage 1: syndrome
  // ==========================================================================

  logic [SECDED_CHECK_W-1:0] check_now;
  logic [SECDED_CHECK_W-1:0] syndrome_r;
  logic [        DATA_W-1:0] data_r;

  kr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check_now)
  );

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      syndrome_r <= check_now ^ i_check;
      data_r     <= i_data;
    end
  end

  // ==========================================================================
  // Stage 2: correction
  // ==========================================================================

  logic [DATA_W-1:0] flip;
  logic              check_error;

  always_comb begin
    for (int index = 0; index < DATA_W; index++) begin
      flip[index] = (syndrome_r == COLUMNS[index]);
    end
  end

  assign check_error   = (syndrome_r != '0) && ((syndrome_r & (syndrome_r - 1'b1)) == '0);
  assign o_data        = data_r ^ flip;
  assign o_corrected   = (flip != '0) || check_error;
  assign o_uncorrected = (syndrome_r != '0) && !o_corrected;

  // Assertions
`ifndef SYNTHESIS
  a_one_flip :
  assert property (@(posedge i_clk) (flip & (flip - 1'b1)) == '0);
`endif

endmodule
