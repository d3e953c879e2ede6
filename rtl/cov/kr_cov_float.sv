// ============================================================================
// kr_cov_float.sv : fixed-point to solver float converter
// ============================================================================

module kr_cov_float
  import kr_pkg::*;
#(
    parameter int IN_W   = 48,
    parameter int SIDE_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    input  logic [    IN_W-1:0] i_value,
    input  logic [  SIDE_W-1:0] i_side,
    output logic                o_valid,
    output logic [JFLOAT_W-1:0] o_value,
    output logic [  SIDE_W-1:0] o_side
);

  localparam int HALF_W = IN_W / 2;
  localparam int POS_W = $clog2(IN_W);
  localparam int STAGES = 5;
  localparam logic [JFLOAT_EXP_W-1:0] EXP_BIAS = JFLOAT_EXP_W'(127);

  logic [       STAGES-1:0] valid_r;
  logic [       SIDE_W-1:0] side_r       [STAGES];
  logic [       STAGES-2:0] sign_r;

  // Magnitude, low half then high half
  logic [         HALF_W:0] mag_lo_r;
  logic [       HALF_W-1:0] mag_hi_pre_r;

  logic [         IN_W-1:0] mag_r;

  // Leading one
  logic [         IN_W-1:0] lead_mag_r;
  logic [        POS_W-1:0] lead_pos_r;
  logic                     lead_zero_r;
  logic [        POS_W-1:0] lead_pos;

  // Normalised mantissa
  logic [JFLOAT_MANT_W-1:0] mant_r;
  logic                     round_bit_r;
  logic [ JFLOAT_EXP_W-1:0] exp_r;
  logic                     zero_r;
  logic [         IN_W-1:0] norm;

  // Rounded word
  logic [JFLOAT_MANT_W-1:0] mant_round;
  logic                     mant_carry;
  logic [     JFLOAT_W-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_side;
    for (int k = 1; k < STAGES; k++) side_r[k] <= side_r[k-1];
    sign_r <= {sign_r[STAGES-3:0], i_value[IN_W-1]};
  end

  // ==========================================================================
  // Magnitude
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_value[IN_W-1]) begin
      mag_lo_r     <= {1'b0, ~i_value[HALF_W-1:0]} + (HALF_W + 1)'(1);
      mag_hi_pre_r <= ~i_value[IN_W-1:HALF_W];
    end else begin
      mag_lo_r     <= {1'b0, i_value[HALF_W-1:0]};
      mag_hi_pre_r <= i_value[IN_W-1:HALF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    mag_r <= {mag_hi_pre_r + HALF_W'(mag_lo_r[HALF_W]), mag_lo_r[HALF_W-1:0]};
  end

  // ==========================================================================
  // Leading one and normalisation
  // ==========================================================================

  always_comb begin
    lead_pos = '0;
    for (int k = 0; k < IN_W; k++) begin
      if (mag_r[k]) lead_pos = POS_W'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    lead_mag_r  <= mag_r;
    lead_pos_r  <= lead_pos;
    lead_zero_r <= (mag_r == '0);
  end

  assign norm = lead_mag_r << (POS_W'(IN_W - 1) - lead_pos_r);

  always_ff @(posedge i_clk) begin
    mant_r      <= norm[IN_W-2-:JFLOAT_MANT_W];
    round_bit_r <= norm[IN_W-2-JFLOAT_MANT_W];
    exp_r       <= EXP_BIAS + JFLOAT_EXP_W'(lead_pos_r);
    zero_r      <= lead_zero_r;
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================

  // The carry out is taken from the operands so that it does not ripple into the exponent add
  assign mant_round = mant_r + JFLOAT_MANT_W'(round_bit_r);
  assign mant_carry = round_bit_r && (&mant_r);

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      out_r <= '0;
    end else begin
      out_r <= {sign_r[STAGES-2], exp_r + JFLOAT_EXP_W'(mant_carry), mant_round};
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_value = out_r;
  assign o_side  = side_r[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_valid && o_value != '0 |->
                   o_value[JFLOAT_W-2-:JFLOAT_EXP_W] >= EXP_BIAS &&
                   o_value[JFLOAT_W-2-:JFLOAT_EXP_W] <= EXP_BIAS + JFLOAT_EXP_W'(IN_W));
  a_zero_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_valid && o_value[JFLOAT_W-2-:JFLOAT_EXP_W] == '0 |-> o_value == '0);
`endif

endmodule
