// ============================================================================
// tb_jac_pe.sv : processing element test against real arithmetic
// ============================================================================

module tb_jac_pe;

  import kr_jac_pkg::*;

  localparam int PES = 3;
  localparam int ROUNDS = 40;
  localparam int PE_ROW[PES] = '{0, 1, 3};
  localparam int PE_COL[PES] = '{0, 2, 2};
  localparam real ANGLE_LSB = 1.0 / 4194304.0;

  logic                     clk;
  logic                     rst_n;
  jbus_t                    bus;
  logic    [     DEC_W-1:0] dec_a;
  logic    [     DEC_W-1:0] dec_v;
  logic    [   ANGLE_W-1:0] scale_a;
  logic    [   ANGLE_W-1:0] scale_v;
  logic                     load_en;
  logic                     load_bank;
  logic    [           3:0] load_index;
  jfloat_t                  load_value;
  logic                     read_valid;
  logic                     read_bank;
  logic    [           4:0] read_index;
  logic    [   ANGLE_W-1:0] theta_lo;
  logic    [   ANGLE_W-1:0] theta_hi;
  logic    [   ANGLE_W-1:0] phi_lo;
  logic    [   ANGLE_W-1:0] phi_hi;

  jfloat_t [  PE_LOCAL-1:0] row_from_up;
  jfloat_t [  PE_LOCAL-1:0] row_from_down;
  jfloat_t [2*PE_LOCAL-1:0] col_from_left;
  jfloat_t [2*PE_LOCAL-1:0] col_from_right;
  jfloat_t [           3:0] diag_block3;

  jfloat_t                  read_value     [PES];
  jfloat_t [LOCAL_REGS-1:0] link_matrix    [PES];
  logic    [   ANGLE_W-1:0] theta          [PES];
  logic    [   ANGLE_W-1:0] phi            [PES];
  logic                     busy           [PES];

  for (genvar index = 0; index < PES; index++) begin : g_pe
    jfloat_t [  PE_LOCAL-1:0] row_first;
    jfloat_t [  PE_LOCAL-1:0] row_third;
    jfloat_t [  PE_LOCAL-1:0] row_last;
    jfloat_t [2*PE_LOCAL-1:0] col_first;
    jfloat_t [2*PE_LOCAL-1:0] col_third;
    jfloat_t [2*PE_LOCAL-1:0] col_last;
    jfloat_t [           3:0] block0;
    jfloat_t [           3:0] block3;
    jfloat_t [  PE_LOCAL-1:0] pe_row_from_up;
    jfloat_t [  PE_LOCAL-1:0] pe_row_from_down;
    jfloat_t [2*PE_LOCAL-1:0] pe_col_from_left;
    jfloat_t [2*PE_LOCAL-1:0] pe_col_from_right;
    jfloat_t [           3:0] pe_temp_block;

    // Active-bank matrix words as the links show them
    assign link_matrix[index] = {
      row_last, row_third, col_last[1], col_third[1], block0[3], col_first[1], row_first
    };

    // Edge loopbacks as kr_jac ties them
    assign pe_row_from_up = (PE_ROW[index] == 0) ? row_third : row_from_up;
    assign pe_row_from_down = (PE_ROW[index] == PE_SIDE - 1) ? row_last : row_from_down;
    assign pe_col_from_left = (PE_COL[index] == 0) ? col_third : col_from_left;
    assign pe_col_from_right = (PE_COL[index] == PE_SIDE - 1) ? col_last : col_from_right;
    assign pe_temp_block = (PE_ROW[index] == PE_COL[index]) ? block0 : diag_block3;

`ifdef KR_GLS
    // A gate-level run puts the PE netlist in place of PE (1, 2) only
    localparam bit GATE = (PE_ROW[index] == 1) && (PE_COL[index] == 2);

    if (GATE) begin : g_gate
      kr_jac_pe_gate u_pe (
          .i_clk           (clk),
          .i_rst_n         (rst_n),
          .i_row           (PE_INDEX_W'(PE_ROW[index])),
          .i_col           (PE_INDEX_W'(PE_COL[index])),
          .i_bus           (bus),
          .i_dec_a         (dec_a),
          .i_dec_v         (dec_v),
          .i_scale_a       (scale_a),
          .i_scale_v       (scale_v),
          .i_load_en       (load_en),
          .i_load_bank     (load_bank),
          .i_load_index    (load_index),
          .i_load_value    (load_value),
          .i_read_valid    (read_valid),
          .i_read_bank     (read_bank),
          .i_read_index    (read_index),
          .o_read_value    (read_value[index]),
          .o_row_first     (row_first),
          .o_row_third     (row_third),
          .o_row_last      (row_last),
          .i_row_from_up   (pe_row_from_up),
          .i_row_from_down (pe_row_from_down),
          .o_col_first     (col_first),
          .o_col_third     (col_third),
          .o_col_last      (col_last),
          .i_col_from_left (pe_col_from_left),
          .i_col_from_right(pe_col_from_right),
          .o_block0        (block0),
          .o_block3        (block3),
          .i_temp_block    (pe_temp_block),
          .o_theta         (theta[index]),
          .o_phi           (phi[index]),
          .i_theta_lo      (theta_lo),
          .i_theta_hi      (theta_hi),
          .i_phi_lo        (phi_lo),
          .i_phi_hi        (phi_hi),
          .o_busy          (busy[index])
      );
    end
`else
    localparam bit GATE = 1'b0;
`endif

    if (!GATE) begin : g_rtl
      kr_jac_pe u_pe (
          .i_clk           (clk),
          .i_rst_n         (rst_n),
          .i_row           (PE_INDEX_W'(PE_ROW[index])),
          .i_col           (PE_INDEX_W'(PE_COL[index])),
          .i_bus           (bus),
          .i_dec_a         (dec_a),
          .i_dec_v         (dec_v),
          .i_scale_a       (scale_a),
          .i_scale_v       (scale_v),
          .i_load_en       (load_en),
          .i_load_bank     (load_bank),
          .i_load_index    (load_index),
          .i_load_value    (load_value),
          .i_read_valid    (read_valid),
          .i_read_bank     (read_bank),
          .i_read_index    (read_index),
          .o_read_value    (read_value[index]),
          .o_row_first     (row_first),
          .o_row_third     (row_third),
          .o_row_last      (row_last),
          .i_row_from_up   (pe_row_from_up),
          .i_row_from_down (pe_row_from_down),
          .o_col_first     (col_first),
          .o_col_third     (col_third),
          .o_col_last      (col_last),
          .i_col_from_left (pe_col_from_left),
          .i_col_from_right(pe_col_from_right),
          .o_block0        (block0),
          .o_block3        (block3),
          .i_temp_block    (pe_temp_block),
          .o_theta         (theta[index]),
          .o_phi           (phi[index]),
          .i_theta_lo      (theta_lo),
          .i_theta_hi      (theta_hi),
          .i_phi_lo        (phi_lo),
          .i_phi_hi        (phi_hi),
          .o_busy          (busy[index])
      );
    end
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  int errors;
  int checks;

  function automatic real to_real(input jfloat_t value);
    int power;
    if (value.exp == '0) return 0.0;
    power = int'(value.exp) - 127;
    return (value.sign ? -1.0 : 1.0) * (1.0 + real'(value.mant) / 4194304.0) * $pow(
        2.0, real'(power)
    );
  endfunction

  function automatic real angle_real(input logic [ANGLE_W-1:0] value);
    return real'($signed(value)) * ANGLE_LSB;
  endfunction

  function automatic logic [ANGLE_W-1:0] angle_word(input real radians);
    return ANGLE_W'($rtoi(radians / ANGLE_LSB));
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real gain(input int steps);
    real product;
    product = 1.0;
    for (int index = 0; index < steps; index++) begin
      product = product * $sqrt(1.0 + $pow(2.0, -2.0 * real'(index)));
    end
    return product;
  endfunction

  function automatic jfloat_t random_float();
    jfloat_t value;
    value.sign = 1'($urandom_range(1));
    value.exp  = 8'($urandom_range(132, 122));
    value.mant = 22'($urandom());
    return value;
  endfunction

  // Register read, V registers from 16 up. The result port holds only the
  // matrix diagonal and V, so other matrix words are read from the links of
  // bank 0, the bank of every test. The PE registers the read request and
  // its result, so the value is taken two cycles after the request.
  task automatic peek(input int pe, input int register, output jfloat_t value);
    @(negedge clk);
    read_valid = 1'b1;
    read_index = 5'(register);
    @(negedge clk);
    read_valid = 1'b0;
    @(negedge clk);
    if (register < LOCAL_REGS && register / PE_LOCAL != register % PE_LOCAL) begin
      value = link_matrix[pe][register];
    end else begin
      value = read_value[pe];
    end
  endtask

  task automatic peek_real(input int pe, input int register, output real value);
    jfloat_t word;
    peek(pe, register, word);
    value = to_real(word);
  endtask

  task automatic check(input string what, input int pe, input real got, input real want,
                       input real tolerance);
    checks++;
    if (abs_real(got - want) > tolerance) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR: %s in PE %0d: got %g, expected %g", what, pe, got, want);
      end
    end
  endtask

  // ==========================================================================
  // Bus driver
  // ==========================================================================

  task automatic send(input jop_e op, input int quad, input jpattern_e pattern,
                      input jangle_e angle, input jdec_e dec, input int steps);
    jbus_t word;
    word         = '0;
    word.valid   = 1'b1;
    word.op      = op;
    word.classes = '1;
    word.steps   = STEP_W'(steps);
    word.quad    = QUAD_W'(quad);
    word.pattern = pattern;
    word.angle   = angle;
    word.dec     = dec;
    word.sync    = 1'b1;
    @(posedge clk);
    bus <= word;
    @(posedge clk);
    if (is_cordic_op(op)) begin
      word.item = 1'b1;
      word.sync = 1'b0;
      bus <= word;
      @(posedge clk);
    end
    word.valid = 1'b0;
    bus <= word;
    repeat (SYNC_LAT + 2 * steps + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // Rotation of one quad in every PE
  // ==========================================================================

  // Quad element (a, b, c, d) to local register, V quads from 16 up
  function automatic int quad_register(input int quad, input int element);
    int base;
    base = (quad % 4 / 2) * 2 * PE_LOCAL + (quad % 2) * 2;
    return ((quad >= 4) ? LOCAL_REGS : 0) + base + ((element >= 2) ? PE_LOCAL : 0) + element % 2;
  endfunction

  task automatic rotate_quad(input int quad, input bit rows, input jangle_e angle, input int dec,
                             input int steps);
    real previous[PES][4];
    real updated[PES][4];
    real z;
    real scale;
    real tolerance;
    int first_x;
    int first_y;
    int second_x;
    int second_y;

    // Columns pair (a, c) and (b, d), rows pair (a, b) and (c, d)
    first_x  = 0;
    first_y  = rows ? 1 : 2;
    second_x = rows ? 2 : 1;
    second_y = 3;
    unique case (angle)
      ANG_THETA_LO: z = angle_real(theta_lo);
      ANG_THETA_HI: z = angle_real(theta_hi);
      ANG_PHI_LO:   z = angle_real(phi_lo);
      default:      z = angle_real(phi_hi);
    endcase
    scale = gain(steps) * $pow(2.0, -real'(dec));

    for (int pe = 0; pe < PES; pe++) begin
      for (int element = 0; element < 4; element++) begin
        peek_real(pe, quad_register(quad, element), previous[pe][element]);
      end
    end
    send(OP_ROT, quad, rows ? PAT_ROWS : PAT_COLS, angle,
         (dec == 0) ? DEC_NONE : ((quad >= 4) ? DEC_V : DEC_A), steps);

    for (int pe = 0; pe < PES; pe++) begin
      for (int element = 0; element < 4; element++) begin
        peek_real(pe, quad_register(quad, element), updated[pe][element]);
      end
      tolerance = (1.5 * $pow(2.0, -real'(steps - 1)) + $pow(2.0, -19.0)) * scale *
          (abs_real(previous[pe][0]) + abs_real(previous[pe][1]) + abs_real(previous[pe][2]) +
           abs_real(previous[pe][3]));
      check("rotation x", pe, updated[pe][first_x], (previous[pe][first_x] * $cos(z
            ) - previous[pe][first_y] * $sin(z)) * scale, tolerance);
      check("rotation y", pe, updated[pe][first_y], (previous[pe][first_x] * $sin(z
            ) + previous[pe][first_y] * $cos(z)) * scale, tolerance);
      check("rotation x", pe, updated[pe][second_x], (previous[pe][second_x] * $cos(z
            ) - previous[pe][second_y] * $sin(z)) * scale, tolerance);
      check("rotation y", pe, updated[pe][second_y], (previous[pe][second_x] * $sin(z
            ) + previous[pe][second_y] * $cos(z)) * scale, tolerance);
    end
  endtask

  task automatic scale_quad(input int quad, input bit vector, input int steps);
    real previous  [PES][4];
    real updated;
    real factor;
    real tolerance;

    factor = $pow(2.0, angle_real(vector ? scale_v : scale_a) - 1.0);
    for (int pe = 0; pe < PES; pe++) begin
      for (int element = 0; element < 4; element++) begin
        peek_real(pe, quad_register(quad, element), previous[pe][element]);
      end
    end
    send(OP_SCALE, quad, PAT_COLS, ANG_THETA_LO, vector ? DEC_V : DEC_A, steps);
    for (int pe = 0; pe < PES; pe++) begin
      for (int element = 0; element < 4; element++) begin
        peek_real(pe, quad_register(quad, element), updated);
        tolerance = (2.0 * $pow(2.0, -real'(steps)) + $pow(2.0, -20.0)) *
            (abs_real(previous[pe][element]) + abs_real(previous[pe][element^2]));
        check("scale", pe, updated, previous[pe][element] * factor, tolerance);
      end
    end
  endtask

  // ==========================================================================
  // Exchange
  // ==========================================================================

  // Old local index feeding new local index k, 4 for the previous PE, 5 for the next
  function automatic int source(input int pe_index, input int local_index);
    int table_first [4] = '{0, 2, 5, 1};
    int table_middle[4] = '{2, 4, 5, 1};
    int table_last  [4] = '{2, 4, 3, 1};
    if (pe_index == 0) return table_first[local_index];
    if (pe_index == PE_SIDE - 1) return table_last[local_index];
    return table_middle[local_index];
  endfunction

  task automatic exchange(input bit columns);
    jfloat_t previous[PES][2*LOCAL_REGS];
    jfloat_t want;
    jfloat_t got;
    int      from;

    for (int index = 0; index < PE_LOCAL; index++) begin
      row_from_up[index]             = random_float();
      row_from_down[index]           = random_float();
      col_from_left[index]           = random_float();
      col_from_right[index]          = random_float();
      col_from_left[PE_LOCAL+index]  = random_float();
      col_from_right[PE_LOCAL+index] = random_float();
    end
    for (int pe = 0; pe < PES; pe++) begin
      for (int register = 0; register < 2 * LOCAL_REGS; register++) begin
        peek(pe, register, previous[pe][register]);
      end
    end
    send(columns ? OP_XCOL : OP_XROW, 0, PAT_COLS, ANG_THETA_LO, DEC_NONE, 0);

    for (int pe = 0; pe < PES; pe++) begin
      for (int register = 0; register < 2 * LOCAL_REGS; register++) begin
        int row;
        int col;
        bit vector;
        vector = (register >= LOCAL_REGS);
        row    = (register % LOCAL_REGS) / PE_LOCAL;
        col    = register % PE_LOCAL;
        if (!columns) begin
          from = source(PE_ROW[pe], row);
          if (vector) want = previous[pe][register];
          else if (from == 4) want = row_from_up[col];
          else if (from == 5) want = row_from_down[col];
          else want = previous[pe][from*PE_LOCAL+col];
        end else begin
          from = source(PE_COL[pe], col);
          if (from == 4) want = col_from_left[(vector?PE_LOCAL : 0)+row];
          else if (from == 5) want = col_from_right[(vector?PE_LOCAL : 0)+row];
          else want = previous[pe][(vector?LOCAL_REGS : 0)+row*PE_LOCAL+from];
        end
        peek(pe, register, got);
        checks++;
        if (got !== want) begin
          errors++;
          if (errors < 20) $display("ERROR: exchange in PE %0d register %0d", pe, register);
        end
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    real a;
    real b;
    real c;
    real d;
    real sum_angle;
    real diff_angle;
    int  steps;

    errors         = 0;
    checks         = 0;
    rst_n          = 1'b0;
    bus            = '0;
    dec_a          = DEC_W'(1);
    dec_v          = DEC_W'(0);
    scale_a        = '0;
    scale_v        = '0;
    load_en        = 1'b0;
    load_bank      = 1'b0;
    load_index     = '0;
    load_value     = '0;
    read_valid     = 1'b0;
    read_bank      = 1'b0;
    read_index     = '0;
    theta_lo       = '0;
    theta_hi       = '0;
    phi_lo         = '0;
    phi_hi         = '0;
    row_from_up    = '0;
    row_from_down  = '0;
    col_from_left  = '0;
    col_from_right = '0;
    diag_block3    = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      steps = $urandom_range(24, 8);

      // Load bank 0 and check the matrix and the identity
      for (int index = 0; index < LOCAL_REGS; index++) begin
        load_en    <= 1'b1;
        load_bank  <= 1'b0;
        load_index <= 4'(index);
        load_value <= random_float();
        @(posedge clk);
      end
      load_en <= 1'b0;
      @(posedge clk);
      for (int pe = 0; pe < PES; pe++) begin
        for (int index = 0; index < LOCAL_REGS; index++) begin
          peek_real(pe, LOCAL_REGS + index, a);
          check("eigenvector start", pe, a,
                (PE_ROW[pe] == PE_COL[pe] && index / PE_LOCAL == index % PE_LOCAL) ? 1.0 : 0.0,
                0.0);
        end
      end

      // Angle solve on block 0 of every PE, helper data taken from block 0 too
      for (int element = 0; element < 4; element++) begin
        peek(0, quad_register(0, element), diag_block3[element]);
      end
      send(OP_LDT, QUAD_TEMP, PAT_COLS, ANG_THETA_LO, DEC_NONE, 0);
      send(OP_ADDSUB, QUAD_TEMP, PAT_PREP, ANG_THETA_LO, DEC_NONE, 1);
      send(OP_VEC, QUAD_TEMP, PAT_SOLVE, ANG_THETA_LO, DEC_NONE, steps);
      send(OP_HALF, 0, PAT_COLS, ANG_THETA_LO, DEC_NONE, 0);
      for (int pe = 0; pe < PES; pe++) begin
        if (PE_ROW[pe] == PE_COL[pe] || pe == 2) begin
          peek_real(0, 0, a);
          peek_real(0, 1, b);
          peek_real(0, 4, c);
          peek_real(0, 5, d);
          sum_angle  = $atan((c + b) / (d - a));
          diff_angle = $atan((c - b) / (d + a));
          check("theta", pe, angle_real(theta[pe]), (sum_angle - diff_angle) / 2.0, 3.0 * $pow(
                2.0, -real'(steps)) + 1e-5);
          check("phi", pe, angle_real(phi[pe]), (sum_angle + diff_angle) / 2.0, 3.0 * $pow(
                2.0, -real'(steps)) + 1e-5);
        end
      end

      // Rotations with fresh angles
      theta_lo <= angle_word(angle_real(theta[0]));
      theta_hi <= angle_word((real'($urandom_range(2000)) / 1000.0 - 1.0) * 1.5);
      phi_lo   <= angle_word(angle_real(phi[0]));
      phi_hi   <= angle_word((real'($urandom_range(2000)) / 1000.0 - 1.0) * 1.5);
      send(OP_ANG, 0, PAT_COLS, ANG_THETA_LO, DEC_NONE, 0);
      rotate_quad(0, 0, ANG_THETA_LO, 0, steps);
      rotate_quad(3, 0, ANG_THETA_HI, 0, steps);
      rotate_quad(1, 1, ANG_PHI_HI, 1, steps);
      rotate_quad(2, 1, ANG_PHI_LO, 1, steps);
      rotate_quad(5, 1, ANG_PHI_HI, 0, steps);

      // Scale correction of a matrix quad and an eigenvector quad
      scale_a = angle_word(real'($urandom_range(1000, 1)) / 1000.0);
      scale_v = angle_word(real'($urandom_range(1000, 1)) / 1000.0);
      scale_quad(0, 0, steps);
      scale_quad(6, 1, steps);

      // Exchanges
      exchange(1'b0);
      exchange(1'b1);
    end

    if (errors == 0) $display("PASS jac_pe %0d checks", checks);
    else $display("FAIL jac_pe %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
