// ============================================================================
// kr_jac_cordic.sv : floating-point CORDIC pipeline of one PE
// ============================================================================

module kr_jac_cordic
  import kr_jac_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  jop_e                  i_op,
    input  logic    [ STEP_W-1:0] i_steps,
    input  jfloat_t               i_x,
    input  jfloat_t               i_y,
    input  logic    [ANGLE_W-1:0] i_z,
    input  logic    [  DEC_W-1:0] i_dec,
    input  jtag_t                 i_tag,
    output logic                  o_valid,
    output jop_e                  o_op,
    output jfloat_t               o_x,
    output jfloat_t               o_y,
    output logic    [ANGLE_W-1:0] o_z,
    output jtag_t                 o_tag,
    output logic                  o_busy
);

  localparam int ALIGN_W = FLOAT_MANT_W + 3;
  localparam int LEAD_W = 5;
  localparam int XEXP_W = FLOAT_EXP_W + 2;
  localparam int SHIFT_W = 5;

  // ==========================================================================
  // Pre-processing: exponent compare
  // ==========================================================================

  logic                      p1_valid_r;
  jop_e                      p1_op_r;
  logic    [     STEP_W-1:0] p1_steps_r;
  jfloat_t                   p1_x_r;
  jfloat_t                   p1_y_r;
  logic    [    ANGLE_W-1:0] p1_z_r;
  logic    [      DEC_W-1:0] p1_dec_r;
  jtag_t                     p1_tag_r;

  logic                      x_zero;
  logic                      y_zero;
  logic                      flip;
  logic    [FLOAT_EXP_W-1:0] x_exp;
  logic    [FLOAT_EXP_W-1:0] y_exp;
  logic    [  FLOAT_EXP_W:0] x_minus_y;
  logic    [  FLOAT_EXP_W:0] y_minus_x;
  logic    [FLOAT_EXP_W-1:0] common_exp;
  logic    [    SHIFT_W-1:0] x_shift;
  logic    [    SHIFT_W-1:0] y_shift;

  function automatic logic [SHIFT_W-1:0] clamp_shift(input logic [FLOAT_EXP_W:0] diff);
    if (diff[FLOAT_EXP_W] || diff[FLOAT_EXP_W-1:SHIFT_W] != '0) return '1;
    return diff[SHIFT_W-1:0];
  endfunction

  always_comb begin
    x_zero    = (p1_x_r.exp == '0);
    y_zero    = (p1_y_r.exp == '0);
    flip      = (p1_op_r == OP_VEC) && p1_x_r.sign && !x_zero;
    x_exp     = p1_x_r.exp;
    y_exp     = p1_y_r.exp;
    x_minus_y = {1'b0, x_exp} - {1'b0, y_exp};
    y_minus_x = {1'b0, y_exp} - {1'b0, x_exp};

    if (!x_minus_y[FLOAT_EXP_W]) begin
      common_exp = x_exp;
      x_shift    = '0;
      y_shift    = clamp_shift(x_minus_y);
    end else begin
      common_exp = y_exp;
      x_shift    = clamp_shift(y_minus_x);
      y_shift    = '0;
    end
  end

  // ==========================================================================
  // Pre-processing: mantissa alignment
  // ==========================================================================

  logic                    p2_valid_r;
  jop_e                    p2_op_r;
  logic  [     STEP_W-1:0] p2_steps_r;
  logic  [FLOAT_EXP_W-1:0] p2_exp_r;
  logic                    p2_x_sign_r;
  logic                    p2_y_sign_r;
  logic  [    ALIGN_W-1:0] p2_x_mag_r;
  logic  [    ALIGN_W-1:0] p2_y_mag_r;
  logic  [    SHIFT_W-1:0] p2_x_shift_r;
  logic  [    SHIFT_W-1:0] p2_y_shift_r;
  logic  [    ANGLE_W-1:0] p2_z_r;
  logic  [      DEC_W-1:0] p2_dec_r;
  jtag_t                   p2_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_op_r      <= p1_op_r;
    p2_steps_r   <= p1_steps_r;
    p2_exp_r     <= common_exp;
    p2_x_sign_r  <= !x_zero && (p1_x_r.sign ^ flip);
    p2_y_sign_r  <= !y_zero && (p1_y_r.sign ^ flip);
    p2_x_mag_r   <= x_zero ? '0 : {1'b1, p1_x_r.mant, 2'b00};
    p2_y_mag_r   <= y_zero ? '0 : {1'b1, p1_y_r.mant, 2'b00};
    p2_x_shift_r <= x_shift;
    p2_y_shift_r <= y_shift;
    p2_z_r       <= p1_z_r;
    p2_dec_r     <= p1_dec_r;
    p2_tag_r     <= p1_tag_r;
  end

  // ==========================================================================
  // Pre-processing: two's complement
  // ==========================================================================

  logic                    p3_valid_r;
  jop_e                    p3_op_r;
  logic  [     STEP_W-1:0] p3_steps_r;
  logic  [FLOAT_EXP_W-1:0] p3_exp_r;
  logic                    p3_x_sign_r;
  logic                    p3_y_sign_r;
  logic  [    ALIGN_W-1:0] p3_x_mag_r;
  logic  [    ALIGN_W-1:0] p3_y_mag_r;
  logic  [    ANGLE_W-1:0] p3_z_r;
  logic  [      DEC_W-1:0] p3_dec_r;
  jtag_t                   p3_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p3_op_r     <= p2_op_r;
    p3_steps_r  <= p2_steps_r;
    p3_exp_r    <= p2_exp_r;
    p3_x_sign_r <= p2_x_sign_r;
    p3_y_sign_r <= p2_y_sign_r;
    p3_x_mag_r  <= p2_x_mag_r >> p2_x_shift_r;
    p3_y_mag_r  <= p2_y_mag_r >> p2_y_shift_r;
    p3_z_r      <= p2_z_r;
    p3_dec_r    <= p2_dec_r;
    p3_tag_r    <= p2_tag_r;
  end

  logic [FIX_W-1:0] p3_x_fix;
  logic [FIX_W-1:0] p3_y_fix;

  assign p3_x_fix = p3_x_sign_r ? -FIX_W'(p3_x_mag_r) : FIX_W'(p3_x_mag_r);
  assign p3_y_fix = p3_y_sign_r ? -FIX_W'(p3_y_mag_r) : FIX_W'(p3_y_mag_r);

  // ==========================================================================
  // Micro-rotation, first stage: shifts, direction and table
  // ==========================================================================

  logic                    la_valid_r;
  jop_e                    la_op_r;
  logic  [      FIX_W-1:0] la_x_r;
  logic  [      FIX_W-1:0] la_y_r;
  logic  [    ANGLE_W-1:0] la_z_r;
  logic  [     STEP_W-1:0] la_step_r;
  logic  [     STEP_W-1:0] la_left_r;
  logic  [FLOAT_EXP_W-1:0] la_exp_r;
  logic  [      DEC_W-1:0] la_dec_r;
  jtag_t                   la_tag_r;

  logic  [        FIX_W:0] la_x_ext;
  logic  [        FIX_W:0] la_y_ext;
  logic  [    ANGLE_W-1:0] atan_value;
  logic  [    ANGLE_W-1:0] log_value;
  logic  [    ANGLE_W-1:0] scale_try;
  logic                    direction_pos;

  kr_jac_step_rom u_step_rom (
      .i_step(la_step_r),
      .o_atan(atan_value),
      .o_log (log_value)
  );

  // The bit below each shifted value is kept as its rounding carry
  assign la_x_ext  = $signed({la_x_r, 1'b0}) >>> la_step_r;
  assign la_y_ext  = $signed({la_y_r, 1'b0}) >>> la_step_r;
  assign scale_try = la_z_r - log_value;

  // A vector lying on the x axis steers by its angle, so a zero vector gives 0
  always_comb begin
    unique case (la_op_r)
      OP_ROT:  direction_pos = !la_z_r[ANGLE_W-1];
      OP_VEC:  direction_pos = la_y_r[FIX_W-1] || (la_y_r == '0 && !la_z_r[ANGLE_W-1]);
      default: direction_pos = 1'b1;
    endcase
  end

  // ==========================================================================
  // Micro-rotation, second stage: adds
  // ==========================================================================

  logic                    lb_valid_r;
  jop_e                    lb_op_r;
  logic  [      FIX_W-1:0] lb_x_r;
  logic  [      FIX_W-1:0] lb_y_r;
  logic  [      FIX_W-1:0] lb_x_shift_r;
  logic  [      FIX_W-1:0] lb_y_shift_r;
  logic                    lb_x_round_r;
  logic                    lb_y_round_r;
  logic                    lb_direction_pos_r;
  logic  [    ANGLE_W-1:0] lb_z_r;
  logic  [    ANGLE_W-1:0] lb_atan_r;
  logic  [    ANGLE_W-1:0] lb_scale_try_r;
  logic  [     STEP_W-1:0] lb_step_r;
  logic  [     STEP_W-1:0] lb_left_r;
  logic  [FLOAT_EXP_W-1:0] lb_exp_r;
  logic  [      DEC_W-1:0] lb_dec_r;
  jtag_t                   lb_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_valid_r <= 1'b0;
    end else begin
      lb_valid_r <= la_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lb_op_r            <= la_op_r;
    lb_x_r             <= la_x_r;
    lb_y_r             <= la_y_r;
    lb_x_shift_r       <= la_x_ext[FIX_W:1];
    lb_y_shift_r       <= la_y_ext[FIX_W:1];
    lb_x_round_r       <= la_x_ext[0];
    lb_y_round_r       <= la_y_ext[0];
    lb_direction_pos_r <= direction_pos;
    lb_z_r             <= la_z_r;
    lb_atan_r          <= atan_value;
    lb_scale_try_r     <= scale_try;
    lb_step_r          <= la_step_r;
    lb_left_r          <= la_left_r;
    lb_exp_r           <= la_exp_r;
    lb_dec_r           <= la_dec_r;
    lb_tag_r           <= la_tag_r;
  end

  logic [  FIX_W-1:0] x_addend;
  logic               x_carry;
  logic [  FIX_W-1:0] y_addend;
  logic               y_carry;
  logic [  FIX_W-1:0] lb_x_next;
  logic [  FIX_W-1:0] lb_y_next;
  logic [ANGLE_W-1:0] lb_z_next;
  logic               lb_done;
  logic               feedback_valid;
  logic               exit_valid;
  logic               scale_accept;

  // Subtraction of a rounded shift uses the inverted shift and an inverted carry
  always_comb begin
    scale_accept = !lb_scale_try_r[ANGLE_W-1];
    if (lb_op_r == OP_SCALE) begin
      x_addend  = scale_accept ? lb_x_shift_r : '0;
      x_carry   = scale_accept && lb_x_round_r;
      y_addend  = scale_accept ? lb_y_shift_r : '0;
      y_carry   = scale_accept && lb_y_round_r;
      lb_z_next = scale_accept ? lb_scale_try_r : lb_z_r;
    end else if (lb_direction_pos_r) begin
      x_addend  = ~lb_y_shift_r;
      x_carry   = !lb_y_round_r;
      y_addend  = lb_x_shift_r;
      y_carry   = lb_x_round_r;
      lb_z_next = (lb_op_r == OP_ADDSUB) ? lb_z_r : lb_z_r - lb_atan_r;
    end else begin
      x_addend  = lb_y_shift_r;
      x_carry   = lb_y_round_r;
      y_addend  = ~lb_x_shift_r;
      y_carry   = !lb_x_round_r;
      lb_z_next = lb_z_r + lb_atan_r;
    end
    lb_x_next = lb_x_r + x_addend + FIX_W'(x_carry);
    lb_y_next = lb_y_r + y_addend + FIX_W'(y_carry);
  end

  assign lb_done        = (lb_left_r == STEP_W'(1));
  assign feedback_valid = lb_valid_r && !lb_done;
  assign exit_valid     = lb_valid_r && lb_done;

  // ==========================================================================
  // Loop entry
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      la_valid_r <= 1'b0;
    end else begin
      la_valid_r <= feedback_valid || p3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (feedback_valid) begin
      la_op_r   <= lb_op_r;
      la_x_r    <= lb_x_next;
      la_y_r    <= lb_y_next;
      la_z_r    <= lb_z_next;
      la_step_r <= lb_step_r + 1'b1;
      la_left_r <= lb_left_r - 1'b1;
      la_exp_r  <= lb_exp_r;
      la_dec_r  <= lb_dec_r;
      la_tag_r  <= lb_tag_r;
    end else begin
      la_op_r   <= p3_op_r;
      la_x_r    <= p3_x_fix;
      la_y_r    <= p3_y_fix;
      la_z_r    <= p3_z_r;
      la_step_r <= (p3_op_r == OP_SCALE) ? STEP_W'(1) : '0;
      la_left_r <= (p3_op_r == OP_ADDSUB) ? STEP_W'(1) : p3_steps_r;
      la_exp_r  <= p3_exp_r;
      la_dec_r  <= p3_dec_r;
      la_tag_r  <= p3_tag_r;
    end
  end

  // ==========================================================================
  // Post-processing: magnitude
  // ==========================================================================

  localparam int EXP_OFFSET = FIX_FRAC - 1;

  logic                      q1_valid_r;
  jop_e                      q1_op_r;
  logic        [  FIX_W-1:0] q1_x_r;
  logic        [  FIX_W-1:0] q1_y_r;
  logic        [ANGLE_W-1:0] q1_z_r;
  logic signed [ XEXP_W-1:0] q1_exp_base_r;
  jtag_t                     q1_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= exit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    q1_op_r       <= lb_op_r;
    q1_x_r        <= lb_x_next;
    q1_y_r        <= lb_y_next;
    q1_z_r        <= lb_z_next;
    q1_exp_base_r <= $signed({2'b00, lb_exp_r}) - XEXP_W'(EXP_OFFSET) - XEXP_W'(lb_dec_r);
    q1_tag_r      <= lb_tag_r;
  end

  // ==========================================================================
  // Post-processing: normalisation
  // ==========================================================================

  logic                      q2_valid_r;
  jop_e                      q2_op_r;
  logic                      q2_x_sign_r;
  logic                      q2_y_sign_r;
  logic        [  MAG_W-1:0] q2_x_mag_r;
  logic        [  MAG_W-1:0] q2_y_mag_r;
  logic        [ANGLE_W-1:0] q2_z_r;
  logic signed [ XEXP_W-1:0] q2_exp_base_r;
  jtag_t                     q2_tag_r;

  logic        [  FIX_W-1:0] q1_x_abs;
  logic        [  FIX_W-1:0] q1_y_abs;

  assign q1_x_abs = q1_x_r[FIX_W-1] ? -q1_x_r : q1_x_r;
  assign q1_y_abs = q1_y_r[FIX_W-1] ? -q1_y_r : q1_y_r;

  // The loop never reaches -4, so the top bit of a magnitude is always clear
  logic unused_abs_bits;

  assign unused_abs_bits = q1_x_abs[FIX_W-1] ^ q1_y_abs[FIX_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q2_valid_r <= 1'b0;
    end else begin
      q2_valid_r <= q1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q2_op_r       <= q1_op_r;
    q2_x_sign_r   <= q1_x_r[FIX_W-1];
    q2_y_sign_r   <= q1_y_r[FIX_W-1];
    q2_x_mag_r    <= q1_x_abs[MAG_W-1:0];
    q2_y_mag_r    <= q1_y_abs[MAG_W-1:0];
    q2_z_r        <= q1_z_r;
    q2_exp_base_r <= q1_exp_base_r;
    q2_tag_r      <= q1_tag_r;
  end

  function automatic logic [LEAD_W-1:0] leading_one(input logic [MAG_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  logic [LEAD_W-1:0] x_lead;
  logic [LEAD_W-1:0] y_lead;

  assign x_lead = leading_one(q2_x_mag_r);
  assign y_lead = leading_one(q2_y_mag_r);

  // ==========================================================================
  // Post-processing: rounding
  // ==========================================================================

  logic                      q3_valid_r;
  jop_e                      q3_op_r;
  logic                      q3_x_sign_r;
  logic                      q3_y_sign_r;
  logic                      q3_x_zero_r;
  logic                      q3_y_zero_r;
  logic        [  MAG_W-1:0] q3_x_norm_r;
  logic        [  MAG_W-1:0] q3_y_norm_r;
  logic        [ LEAD_W-1:0] q3_x_lead_r;
  logic        [ LEAD_W-1:0] q3_y_lead_r;
  logic        [ANGLE_W-1:0] q3_z_r;
  logic signed [ XEXP_W-1:0] q3_exp_base_r;
  jtag_t                     q3_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q3_valid_r <= 1'b0;
    end else begin
      q3_valid_r <= q2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q3_op_r       <= q2_op_r;
    q3_x_sign_r   <= q2_x_sign_r;
    q3_y_sign_r   <= q2_y_sign_r;
    q3_x_zero_r   <= (q2_x_mag_r == '0);
    q3_y_zero_r   <= (q2_y_mag_r == '0);
    q3_x_norm_r   <= q2_x_mag_r << (LEAD_W'(MAG_W - 1) - x_lead);
    q3_y_norm_r   <= q2_y_mag_r << (LEAD_W'(MAG_W - 1) - y_lead);
    q3_x_lead_r   <= x_lead;
    q3_y_lead_r   <= y_lead;
    q3_z_r        <= q2_z_r;
    q3_exp_base_r <= q2_exp_base_r;
    q3_tag_r      <= q2_tag_r;
  end

  // The mantissa sits below the leading one, and the next bit rounds it
  localparam int ROUND_BIT = MAG_W - 2 - FLOAT_MANT_W;

  localparam int ROUND_W = FLOAT_MANT_W + 1;

  logic [ROUND_W-1:0] x_mant_round;
  logic [ROUND_W-1:0] y_mant_round;

  assign x_mant_round = {1'b0, q3_x_norm_r[MAG_W-2:ROUND_BIT+1]} + ROUND_W'(q3_x_norm_r[ROUND_BIT]);
  assign y_mant_round = {1'b0, q3_y_norm_r[MAG_W-2:ROUND_BIT+1]} + ROUND_W'(q3_y_norm_r[ROUND_BIT]);

  // ==========================================================================
  // Post-processing: exponent and limits
  // ==========================================================================

  logic                         q4_valid_r;
  jop_e                         q4_op_r;
  logic                         q4_x_sign_r;
  logic                         q4_y_sign_r;
  logic                         q4_x_zero_r;
  logic                         q4_y_zero_r;
  logic        [FLOAT_MANT_W:0] q4_x_mant_r;
  logic        [FLOAT_MANT_W:0] q4_y_mant_r;
  logic signed [    XEXP_W-1:0] q4_x_exp_r;
  logic signed [    XEXP_W-1:0] q4_y_exp_r;
  logic        [   ANGLE_W-1:0] q4_z_r;
  jtag_t                        q4_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q4_valid_r <= 1'b0;
    end else begin
      q4_valid_r <= q3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q4_op_r     <= q3_op_r;
    q4_x_sign_r <= q3_x_sign_r;
    q4_y_sign_r <= q3_y_sign_r;
    q4_x_zero_r <= q3_x_zero_r;
    q4_y_zero_r <= q3_y_zero_r;
    q4_x_mant_r <= x_mant_round;
    q4_y_mant_r <= y_mant_round;
    q4_x_exp_r  <= q3_exp_base_r + $signed({{(XEXP_W - LEAD_W) {1'b0}}, q3_x_lead_r});
    q4_y_exp_r  <= q3_exp_base_r + $signed({{(XEXP_W - LEAD_W) {1'b0}}, q3_y_lead_r});
    q4_z_r      <= q3_z_r;
    q4_tag_r    <= q3_tag_r;
  end

  function automatic jfloat_t pack_float(input logic sign, input logic zero,
                                         input logic [FLOAT_MANT_W:0] mant_round,
                                         input logic signed [XEXP_W-1:0] exp_pre);
    logic signed [XEXP_W-1:0] exp_final;
    jfloat_t                  result;
    exp_final = exp_pre + XEXP_W'(mant_round[FLOAT_MANT_W]);
    if (zero || exp_final <= 0) begin
      result = '0;
    end else if (exp_final > XEXP_W'((1 << FLOAT_EXP_W) - 1)) begin
      result = '{sign: sign, exp: '1, mant: '1};
    end else begin
      result = '{
          sign: sign,
          exp: exp_final[FLOAT_EXP_W-1:0],
          mant: mant_round[FLOAT_MANT_W-1:0]
      };
    end
    return result;
  endfunction

  assign o_valid = q4_valid_r;
  assign o_op    = q4_op_r;
  assign o_x     = pack_float(q4_x_sign_r, q4_x_zero_r, q4_x_mant_r, q4_x_exp_r);
  assign o_y     = pack_float(q4_y_sign_r, q4_y_zero_r, q4_y_mant_r, q4_y_exp_r);
  assign o_z     = q4_z_r;
  assign o_tag   = q4_tag_r;

  // ==========================================================================
  // Input register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_op_r    <= i_op;
    p1_steps_r <= i_steps;
    p1_x_r     <= i_x;
    p1_y_r     <= i_y;
    p1_z_r     <= i_z;
    p1_dec_r   <= i_dec;
    p1_tag_r   <= i_tag;
  end

  assign o_busy = p1_valid_r || p2_valid_r || p3_valid_r || la_valid_r || lb_valid_r ||
                  q1_valid_r || q2_valid_r || q3_valid_r || q4_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A new item may only enter when the loop slot it takes is free
  a_loop_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(feedback_valid && p3_valid_r));
  a_steps_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   p3_valid_r && p3_op_r != OP_ADDSUB |-> p3_steps_r != '0);
  a_cordic_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> is_cordic_op(i_op));
`endif

endmodule
