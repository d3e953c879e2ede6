// ============================================================================
// kr_secded_enc.sv : SECDED check bits of one data word
// ============================================================================

module kr_secded_enc
  import kr_pkg::*;
#(
    parameter int DATA_W = 64
) (
    input  logic [        DATA_W-1:0] i_data,
    output logic [SECDED_CHECK_W-1:0] o_check
);

  // ==========================================================================
  // Parity rows of H
  // ==========================================================================

  typedef logic [SECDED_CHECK_W-1:0][DATA_W-1:0] rows_t;

  function automatic rows_t parity_rows();
    secded_columns_t columns;
    rows_t           rows;
    columns = secded_columns();
    for (int check = 0; check < SECDED_CHECK_W; check++) begin
      for (int index = 0; index < DATA_W; index++) begin
        rows[check][index] = columns[index][check];
      end
    end
    return rows;
  endfunction

  localparam rows_t ROWS = parity_rows();

  if (DATA_W < 1 || DATA_W > SECDED_DATA_MAX) begin : g_width_check
    $error("kr_secded_enc: DATA_W out of range");
  end

  always_comb begin
    for (int check = 0; check < SECDED_CHECK_W; check++) begin
      o_check[check] = ^(i_data & ROWS[check]);
    end
  end

endmodule
