// ============================================================================
// tb_jac_cordic.sv : CORDIC engine test against real arithmetic
// ============================================================================

module tb_jac_cordic;

  import kr_jac_pkg::*;

  localparam int RANDOM_OPS = 4000;
  localparam real ANGLE_LSB = 1.0 / 4194304.0;

  logic                  clk;
  logic                  rst_n;
  logic                  in_valid;
  jop_e                  in_op;
  logic    [ STEP_W-1:0] in_steps;
  jfloat_t               in_x;
  jfloat_t               in_y;
  logic    [ANGLE_W-1:0] in_z;
  logic    [  DEC_W-1:0] in_dec;
  jtag_t                 in_tag;
  logic                  out_valid;
  jop_e                  out_op;
  jfloat_t               out_x;
  jfloat_t               out_y;
  logic    [ANGLE_W-1:0] out_z;
  jtag_t                 out_tag;
  logic                  busy;

  kr_jac_cordic u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_op   (in_op),
      .i_steps(in_steps),
      .i_x    (in_x),
      .i_y    (in_y),
      .i_z    (in_z),
      .i_dec  (in_dec),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_op   (out_op),
      .o_x    (out_x),
      .o_y    (out_y),
      .o_z    (out_z),
      .o_tag  (out_tag),
      .o_busy (busy)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Real-number helpers
  // ==========================================================================

  function automatic real to_real(input jfloat_t value);
    real magnitude;
    int  power;
    if (value.exp == '0) return 0.0;
    power     = int'(value.exp) - 127;
    magnitude = (1.0 + real'(value.mant) / 4194304.0) * $pow(2.0, real'(power));
    return value.sign ? -magnitude : magnitude;
  endfunction

  function automatic real angle_real(input logic [ANGLE_W-1:0] value);
    return real'($signed(value)) * ANGLE_LSB;
  endfunction

  function automatic real gain(input int steps);
    real product;
    product = 1.0;
    for (int index = 0; index < steps; index++)
    product = product * $sqrt(1.0 + $pow(2.0, -2.0 * real'(index)));
    return product;
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic jfloat_t random_float(input int exp_low, input int exp_high);
    jfloat_t value;
    value.sign = 1'($urandom_range(1));
    value.exp  = 8'($urandom_range(exp_high, exp_low));
    value.mant = 22'($urandom());
    return value;
  endfunction

  // ==========================================================================
  // Expected results
  // ==========================================================================

  typedef struct {
    jop_e op;
    real  x;
    real  y;
    real  z;
    real  x_tol;
    real  y_tol;
    real  z_tol;
  } expect_t;

  expect_t expected[$];
  int      errors;
  int      checked;

  task automatic issue(input jop_e op, input int steps, input jfloat_t x_value,
                       input jfloat_t y_value, input logic [ANGLE_W-1:0] z_value, input int dec);
    expect_t item;
    real     x_real;
    real     y_real;
    real     z_real;
    real     scale;
    real     size;
    real     step_error;

    x_real     = to_real(x_value);
    y_real     = to_real(y_value);
    z_real     = angle_real(z_value);
    scale      = $pow(2.0, -real'(dec));
    size       = (abs_real(x_real) > abs_real(y_real)) ? abs_real(x_real) : abs_real(y_real);
    step_error = $pow(2.0, -real'(steps - 1));
    item.op    = op;
    item.z     = 0.0;
    item.z_tol = 0.0;

    unique case (op)
      OP_ROT: begin
        item.x     = (x_real * $cos(z_real) - y_real * $sin(z_real)) * gain(steps) * scale;
        item.y     = (x_real * $sin(z_real) + y_real * $cos(z_real)) * gain(steps) * scale;
        item.x_tol = size * gain(steps) * scale * (1.5 * step_error + $pow(2.0, -19.0));
        item.y_tol = item.x_tol;
      end
      OP_VEC: begin
        item.x     = 0.0;
        item.y     = 0.0;
        item.x_tol = -1.0;
        item.y_tol = -1.0;
        if (x_real == 0.0 && y_real == 0.0) item.z = 0.0;
        else if (x_real == 0.0) item.z = (y_real > 0.0) ? 1.5707963267948966 : -1.5707963267948966;
        else item.z = $atan(y_real / x_real);
        item.z_tol = 1.5 * step_error + $pow(2.0, -19.0);
      end
      OP_ADDSUB: begin
        item.x     = (x_real - y_real) * scale;
        item.y     = (x_real + y_real) * scale;
        item.x_tol = size * scale * $pow(2.0, -21.0);
        item.y_tol = item.x_tol;
      end
      default: begin
        item.x     = x_real * $pow(2.0, z_real) * scale;
        item.y     = y_real * $pow(2.0, z_real) * scale;
        item.x_tol = size * scale * (2.0 * step_error + $pow(2.0, -20.0));
        item.y_tol = item.x_tol;
      end
    endcase
    expected.push_back(item);
    if ($test$plusargs("trace")) $display("%0t issue %s", $time, op.name());

    in_valid <= 1'b1;
    in_op    <= op;
    in_steps <= STEP_W'(steps);
    in_x     <= x_value;
    in_y     <= y_value;
    in_z     <= z_value;
    in_dec   <= DEC_W'(dec);
    in_tag   <= '0;
  endtask

  // Two items per operation, and the engine is held for 2N cycles
  task automatic operation(input jop_e op, input int steps, input jfloat_t x0, input jfloat_t y0,
                           input jfloat_t x1, input jfloat_t y1, input logic [ANGLE_W-1:0] z,
                           input int dec, input int gap);
    int hold;
    hold = (op == OP_ADDSUB) ? 2 : 2 * steps;
    issue(op, steps, x0, y0, z, dec);
    @(posedge clk);
    issue(op, steps, x1, y1, z, dec);
    @(posedge clk);
    if (hold - 2 + gap > 0) begin
      in_valid <= 1'b0;
      repeat (hold - 2 + gap) @(posedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t item;
      real     x_got;
      real     y_got;
      real     z_got;
      if (expected.size() == 0) begin
        $display("ERROR: result with nothing expected");
        errors++;
      end else begin
        item = expected.pop_front();
        if ($test$plusargs("trace"))
          $display("%0t result %s for %s", $time, out_op.name(), item.op.name());
        x_got = to_real(out_x);
        y_got = to_real(out_y);
        z_got = angle_real(out_z);
        checked++;
        if (out_op != item.op || (item.x_tol >= 0.0 && abs_real(
                x_got - item.x
            ) > item.x_tol) || (item.y_tol >= 0.0 && abs_real(
                y_got - item.y
            ) > item.y_tol) || (item.op == OP_VEC && abs_real(
                z_got - item.z
            ) > item.z_tol)) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR: %s got x %g y %g z %g, expected x %g y %g z %g", item.op.name(),
                     x_got, y_got, z_got, item.x, item.y, item.z);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Directed and random operations
  // ==========================================================================

  function automatic jfloat_t make_float(input bit sign, input int exp_value, input int mant);
    jfloat_t value;
    value.sign = sign;
    value.exp  = 8'(exp_value);
    value.mant = 22'(mant);
    return value;
  endfunction

  function automatic logic [ANGLE_W-1:0] angle_word(input real radians);
    return ANGLE_W'($rtoi(radians / ANGLE_LSB));
  endfunction

  jfloat_t one;
  jfloat_t zero;
  jfloat_t half_negative;

  initial begin
    int steps;
    jop_e op;
    logic [ANGLE_W-1:0] z;

    errors        = 0;
    checked       = 0;
    rst_n         = 1'b0;
    in_valid      = 1'b0;
    in_op         = OP_ROT;
    in_steps      = '0;
    in_x          = '0;
    in_y          = '0;
    in_z          = '0;
    in_dec        = '0;
    in_tag        = '0;
    one           = make_float(1'b0, 127, 0);
    zero          = '0;
    half_negative = make_float(1'b1, 126, 0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed: axes, zero operands, negative x, far exponents, unit angles
    operation(OP_ROT, 22, one, zero, zero, one, angle_word(0.5), 0, 0);
    operation(OP_ROT, 22, one, one, half_negative, one, angle_word(-1.5), 1, 0);
    operation(OP_VEC, 22, one, one, half_negative, one, '0, 0, 0);
    operation(OP_VEC, 22, zero, one, zero, zero, '0, 0, 0);
    operation(OP_VEC, 22, half_negative, half_negative, one, make_float(0, 100, 5), '0, 0, 0);
    operation(OP_ADDSUB, 22, one, half_negative, make_float(0, 150, 77), one, '0, 0, 0);
    operation(OP_ADDSUB, 22, one, one, zero, zero, '0, 0, 3);
    operation(OP_SCALE, 22, one, half_negative, one, zero, angle_word(1.0), 1, 0);
    operation(OP_SCALE, 22, one, one, make_float(1, 140, 12345), one, angle_word(0.3), 1, 0);
    operation(OP_ROT, 4, one, half_negative, one, one, angle_word(0.7), 2, 0);

    // Random, with random gaps between operations
    for (int count = 0; count < RANDOM_OPS; count++) begin
      steps = $urandom_range(27, 8);
      unique case ($urandom_range(
          3
      ))
        0: begin
          op = OP_ROT;
          z  = angle_word((real'($urandom_range(2000000)) / 1000000.0 - 1.0) * 1.5707);
        end
        1: begin
          op = OP_VEC;
          z  = '0;
        end
        2: begin
          op = OP_ADDSUB;
          z  = '0;
        end
        default: begin
          op = OP_SCALE;
          z  = angle_word(real'($urandom_range(1000000, 1)) / 1000000.0);
        end
      endcase
      operation(op, steps, random_float(110, 140), random_float(110, 140), random_float(120, 124),
                random_float(90, 150), z, (op == OP_VEC) ? 0 : $urandom_range(2), ($urandom_range(3
                ) == 0) ? 1 : 0);
    end

    in_valid <= 1'b0;
    repeat (80) @(posedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: %0d results missing", expected.size());
      errors++;
    end
    if (errors == 0) $display("PASS jac_cordic %0d items checked", checked);
    else $display("FAIL jac_cordic %0d errors in %0d items", errors, checked);
    $finish;
  end

endmodule
