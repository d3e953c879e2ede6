// ============================================================================
// kr_cfar_align.sv : power mantissa alignment to a common exponent
// ============================================================================

module kr_cfar_align
  import kr_pkg::*;
#(
    parameter int ALIGN_W = 23
) (
    input  logic [    POWER_W-1:0] i_word,
    input  logic [POWER_EXP_W-1:0] i_exp,
    output logic [    ALIGN_W-1:0] o_value
);

  localparam int DROP_BITS = POWER_MANT_W - ALIGN_W;
  localparam int SHIFT_W = POWER_EXP_W + 1;

  logic [POWER_EXP_W-1:0] word_exp;
  logic [POWER_MANT_W-1:0] word_mant;
  logic [SHIFT_W-1:0] shift;
  logic [POWER_MANT_W-1:0] shifted;

  assign word_exp = i_word[POWER_W-1-:POWER_EXP_W];
  assign word_mant = i_word[POWER_MANT_W-1:0];

  // The common exponent is never below the word exponent
  assign shift = SHIFT_W'(i_exp) - SHIFT_W'(word_exp) + SHIFT_W'(DROP_BITS);
  assign shifted = (shift >= SHIFT_W'(POWER_MANT_W)) ? '0 : (word_mant >> shift);
  assign o_value = ALIGN_W'(shifted);

endmodule
