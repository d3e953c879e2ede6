// ============================================================================
// kr_jac_pe.sv : solver processing element with two register banks
// ============================================================================

module kr_jac_pe
  import kr_jac_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Array position, tied at the instance
    input  pe_index_t                     i_row,
    input  pe_index_t                     i_col,
    // Sequencer broadcast
    input  jbus_t                         i_bus,
    input  logic      [        DEC_W-1:0] i_dec_a,
    input  logic      [        DEC_W-1:0] i_dec_v,
    input  logic      [      ANGLE_W-1:0] i_scale_a,
    input  logic      [      ANGLE_W-1:0] i_scale_v,
    // Matrix load into the idle bank
    input  logic                          i_load_en,
    input  logic                          i_load_bank,
    input  logic      [LOCAL_INDEX_W-1:0] i_load_index,
    input  jfloat_t                       i_load_value,
    // Result read from the idle bank
    input  logic                          i_read_valid,
    input  logic                          i_read_bank,
    input  logic      [ READ_INDEX_W-1:0] i_read_index,
    output jfloat_t                       o_read_value,
    // Row exchange links, the third row looped back at the first position
    output jfloat_t   [     PE_LOCAL-1:0] o_row_first,
    output jfloat_t   [     PE_LOCAL-1:0] o_row_third,
    output jfloat_t   [     PE_LOCAL-1:0] o_row_last,
    input  jfloat_t   [     PE_LOCAL-1:0] i_row_from_up,
    input  jfloat_t   [     PE_LOCAL-1:0] i_row_from_down,
    // Column exchange links, matrix then eigenvectors
    output jfloat_t   [   2*PE_LOCAL-1:0] o_col_first,
    output jfloat_t   [   2*PE_LOCAL-1:0] o_col_third,
    output jfloat_t   [   2*PE_LOCAL-1:0] o_col_last,
    input  jfloat_t   [   2*PE_LOCAL-1:0] i_col_from_left,
    input  jfloat_t   [   2*PE_LOCAL-1:0] i_col_from_right,
    // Temporaries, the diagonal PE's own block 0 or its block 3 offloaded
    output jfloat_t   [    QUAD_REGS-1:0] o_block0,
    output jfloat_t   [    QUAD_REGS-1:0] o_block3,
    input  jfloat_t   [    QUAD_REGS-1:0] i_temp_block,
    // Angles
    output logic      [      ANGLE_W-1:0] o_theta,
    output logic      [      ANGLE_W-1:0] o_phi,
    input  logic      [      ANGLE_W-1:0] i_theta_lo,
    input  logic      [      ANGLE_W-1:0] i_theta_hi,
    input  logic      [      ANGLE_W-1:0] i_phi_lo,
    input  logic      [      ANGLE_W-1:0] i_phi_hi,
    output logic                          o_busy
);


  // ==========================================================================
  // Input registers
  // ==========================================================================

  // The sequencer broadcast and the load and read requests come from the top
  // over long wires, so each is registered here before any decode. The whole
  // broadcast moves by one cycle, which keeps the timing of every operation
  // against its neighbours and its own results.
  jbus_t                       bus_r;
  logic    [        DEC_W-1:0] dec_a_r;
  logic    [        DEC_W-1:0] dec_v_r;
  logic    [      ANGLE_W-1:0] scale_a_r;
  logic    [      ANGLE_W-1:0] scale_v_r;
  logic                        load_en_r;
  logic                        load_bank_r;
  logic    [LOCAL_INDEX_W-1:0] load_index_r;
  jfloat_t                     load_value_r;
  logic                        read_valid_r;
  logic                        read_bank_r;
  logic    [ READ_INDEX_W-1:0] read_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_r.valid  <= 1'b0;
      load_en_r    <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      bus_r.valid  <= i_bus.valid;
      load_en_r    <= i_load_en;
      read_valid_r <= i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bus_r.op      <= i_bus.op;
    bus_r.classes <= i_bus.classes;
    bus_r.item    <= i_bus.item;
    bus_r.steps   <= i_bus.steps;
    bus_r.quad    <= i_bus.quad;
    bus_r.pattern <= i_bus.pattern;
    bus_r.angle   <= i_bus.angle;
    bus_r.dec     <= i_bus.dec;
    bus_r.bank    <= i_bus.bank;
    bus_r.sync    <= i_bus.sync;
    dec_a_r       <= i_dec_a;
    dec_v_r       <= i_dec_v;
    scale_a_r     <= i_scale_a;
    scale_v_r     <= i_scale_v;
  end

  always_ff @(posedge i_clk) begin
    if (i_load_en) begin
      load_bank_r  <= i_load_bank;
      load_index_r <= i_load_index;
      load_value_r <= i_load_value;
    end
    if (i_read_valid) begin
      read_bank_r  <= i_read_bank;
      read_index_r <= i_read_index;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Word {bank, local index}
  jfloat_t [ BANK_REGS-1:0] matrix_r;
  jfloat_t [ BANK_REGS-1:0] vector_r;
  jfloat_t [ TEMP_REGS-1:0] temp_r;
  logic    [   ANGLE_W-1:0] solve_z_r  [2];
  logic    [   ANGLE_W-1:0] theta_r;
  logic    [   ANGLE_W-1:0] phi_r;
  logic    [   ANGLE_W-1:0] theta_lo_r;
  logic    [   ANGLE_W-1:0] theta_hi_r;
  logic    [   ANGLE_W-1:0] phi_lo_r;
  logic    [   ANGLE_W-1:0] phi_hi_r;

  // Active bank, shared by the operand read, the exchange and the links
  logic                     bank;
  jfloat_t [LOCAL_REGS-1:0] matrix_now;
  jfloat_t [LOCAL_REGS-1:0] vector_now;

  assign bank       = bus_r.bank;
  assign matrix_now = bank ? matrix_r[BANK_REGS-1:LOCAL_REGS] : matrix_r[LOCAL_REGS-1:0];
  assign vector_now = bank ? vector_r[BANK_REGS-1:LOCAL_REGS] : vector_r[LOCAL_REGS-1:0];

  // ==========================================================================
  // Position
  // ==========================================================================

  // The position ports are tied at the instance, but a hardened PE sees them
  // as inputs, so the decode is registered next to the ports and its fanout
  // starts from flops. The registers load in every cycle, reset included.
  logic               is_diag;
  logic               is_help;
  logic               is_diag_r;
  logic [CLASS_W-1:0] my_class_r;
  logic               row_is_first_r;
  logic               col_is_first_r;

  assign is_diag = (i_row == i_col);
  assign is_help = (i_row == PE_EDGE) ? (i_col == i_row - 1'b1) : (i_col == i_row + 1'b1);

  always_ff @(posedge i_clk) begin
    is_diag_r                <= is_diag;
    my_class_r               <= '0;
    my_class_r[CLASS_DIAG]   <= is_diag;
    my_class_r[CLASS_HELP]   <= !is_diag && is_help;
    my_class_r[CLASS_PLAIN]  <= !is_diag && !is_help;
    row_is_first_r           <= (i_row == '0);
    col_is_first_r           <= (i_col == '0);
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic execute;

  assign execute = bus_r.valid && |(bus_r.classes & my_class_r);

  // Quad element (a, b; c, d) taken as x and y of the item on the bus
  logic    [    ELEMENT_W-1:0] x_element;
  logic    [    ELEMENT_W-1:0] y_element;
  jspace_e                     space;
  logic    [LOCAL_INDEX_W-1:0] quad_base;
  logic    [LOCAL_INDEX_W-1:0] x_index;
  logic    [LOCAL_INDEX_W-1:0] y_index;

  function automatic logic [LOCAL_INDEX_W-1:0] element_offset(input logic [ELEMENT_W-1:0] element);
    unique case (element)
      2'd0:    return 4'd0;
      2'd1:    return 4'd1;
      2'd2:    return 4'd4;
      default: return 4'd5;
    endcase
  endfunction

  always_comb begin
    unique case (bus_r.pattern)
      PAT_COLS: begin
        x_element = bus_r.item ? 2'd1 : 2'd0;
        y_element = bus_r.item ? 2'd3 : 2'd2;
      end
      PAT_ROWS: begin
        x_element = bus_r.item ? 2'd2 : 2'd0;
        y_element = bus_r.item ? 2'd3 : 2'd1;
      end
      PAT_PREP: begin
        x_element = bus_r.item ? 2'd2 : 2'd3;
        y_element = bus_r.item ? 2'd1 : 2'd0;
      end
      default: begin
        x_element = bus_r.item ? 2'd0 : 2'd3;
        y_element = bus_r.item ? 2'd2 : 2'd1;
      end
    endcase

    quad_base = {bus_r.quad[1], 1'b0, bus_r.quad[0], 1'b0};
    if (bus_r.quad == QUAD_TEMP) begin
      space   = SPACE_TEMP;
      x_index = {2'b00, x_element};
      y_index = {2'b00, y_element};
    end else begin
      space   = bus_r.quad[2] ? SPACE_V : SPACE_A;
      x_index = quad_base + element_offset(x_element);
      y_index = quad_base + element_offset(y_element);
    end
  end

  // Operand read, one quad for both items
  jfloat_t [    QUADS-1:0][QUAD_REGS-1:0] matrix_quads;
  jfloat_t [    QUADS-1:0][QUAD_REGS-1:0] vector_quads;
  jfloat_t [QUAD_REGS-1:0]                quad_now;

  // Element e of quad q is local word {q[1], e[1], q[0], e[0]}
  function automatic logic [LOCAL_INDEX_W-1:0] quad_word(input logic [QUAD_SELECT_W-1:0] quad,
                                                         input logic [ELEMENT_W-1:0] element);
    return {quad[1], element[1], quad[0], element[0]};
  endfunction

  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      for (int element = 0; element < QUAD_REGS; element++) begin
        matrix_quads[quad][element] =
            matrix_now[quad_word(QUAD_SELECT_W'(quad), ELEMENT_W'(element))];
        vector_quads[quad][element] =
            vector_now[quad_word(QUAD_SELECT_W'(quad), ELEMENT_W'(element))];
      end
    end
  end

  // One-hot quad and element selects
  logic                    temp_quad_select;
  logic    [    QUADS-1:0] quad_hit;
  logic    [    QUADS-1:0] matrix_quad_select;
  logic    [    QUADS-1:0] vector_quad_select;
  logic    [QUAD_REGS-1:0] x_select;
  logic    [QUAD_REGS-1:0] y_select;
  jfloat_t                 operand_x;
  jfloat_t                 operand_y;

  always_comb begin
    temp_quad_select = (bus_r.quad == QUAD_TEMP);
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_hit[quad]           = !temp_quad_select && (bus_r.quad[1:0] == 2'(quad));
      matrix_quad_select[quad] = quad_hit[quad] && !bus_r.quad[2];
      vector_quad_select[quad] = quad_hit[quad] && bus_r.quad[2];
    end
    for (int element = 0; element < QUAD_REGS; element++) begin
      x_select[element] = (x_element == 2'(element));
      y_select[element] = (y_element == 2'(element));
    end
  end

  always_comb begin
    for (int element = 0; element < QUAD_REGS; element++) begin
      quad_now[element] = {FLOAT_W{temp_quad_select}} & temp_r[element];
      for (int quad = 0; quad < QUADS; quad++) begin
        quad_now[element] = quad_now[element] |
                            ({FLOAT_W{matrix_quad_select[quad]}} & matrix_quads[quad][element]) |
                            ({FLOAT_W{vector_quad_select[quad]}} & vector_quads[quad][element]);
      end
    end

    operand_x = '0;
    operand_y = '0;
    for (int element = 0; element < QUAD_REGS; element++) begin
      operand_x = operand_x | ({FLOAT_W{x_select[element]}} & quad_now[element]);
      operand_y = operand_y | ({FLOAT_W{y_select[element]}} & quad_now[element]);
    end
  end

  // ==========================================================================
  // CORDIC engine
  // ==========================================================================

  logic                  cordic_valid;
  jfloat_t               cordic_x;
  jfloat_t               cordic_y;
  logic    [ANGLE_W-1:0] cordic_z;
  logic    [  DEC_W-1:0] cordic_dec;
  jtag_t                 cordic_tag;

  logic                  result_valid;
  jop_e                  result_op;
  jfloat_t               result_x;
  jfloat_t               result_y;
  logic    [ANGLE_W-1:0] result_z;
  jtag_t                 result_tag;

  assign cordic_valid = execute && is_cordic_op(bus_r.op);
  assign cordic_x = operand_x;
  assign cordic_y = operand_y;
  assign cordic_tag = '{
          bank: bank,
          space: space,
          x_index: x_index,
          y_index: y_index,
          item: bus_r.item
      };

  always_comb begin
    cordic_z   = '0;
    cordic_dec = '0;
    if (bus_r.op == OP_ROT) begin
      unique case (bus_r.angle)
        ANG_THETA_LO: cordic_z = theta_lo_r;
        ANG_THETA_HI: cordic_z = theta_hi_r;
        ANG_PHI_LO:   cordic_z = phi_lo_r;
        default:      cordic_z = phi_hi_r;
      endcase
    end else if (bus_r.op == OP_SCALE) begin
      cordic_z = (bus_r.dec == DEC_V) ? scale_v_r : scale_a_r;
    end

    if (bus_r.op == OP_SCALE) begin
      cordic_dec = DEC_W'(1);
    end else if (bus_r.dec == DEC_A) begin
      cordic_dec = dec_a_r;
    end else if (bus_r.dec == DEC_V) begin
      cordic_dec = dec_v_r;
    end
  end

  kr_jac_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_valid),
      .i_op   (bus_r.op),
      .i_steps(bus_r.steps),
      .i_x    (cordic_x),
      .i_y    (cordic_y),
      .i_z    (cordic_z),
      .i_dec  (cordic_dec),
      .i_tag  (cordic_tag),
      .o_valid(result_valid),
      .o_op   (result_op),
      .o_x    (result_x),
      .o_y    (result_y),
      .o_z    (result_z),
      .o_tag  (result_tag),
      .o_busy (o_busy)
  );

  // ==========================================================================
  // Exchange sources
  // ==========================================================================

  // New local rows and columns 0 to 3 come from old local 2, the previous
  // neighbour, the next neighbour and old local 1. At the first position
  // local 0 keeps its value, so its exchange write is masked. The other edge
  // cases take the PE's own words looped back at the instance.
  jfloat_t [LOCAL_REGS-1:0] matrix_row_moved;
  jfloat_t [LOCAL_REGS-1:0] matrix_col_moved;
  jfloat_t [LOCAL_REGS-1:0] vector_col_moved;

  always_comb begin
    for (int col = 0; col < PE_LOCAL; col++) begin
      matrix_row_moved[col]            = matrix_now[2*PE_LOCAL+col];
      matrix_row_moved[PE_LOCAL+col]   = i_row_from_up[col];
      matrix_row_moved[2*PE_LOCAL+col] = i_row_from_down[col];
      matrix_row_moved[3*PE_LOCAL+col] = matrix_now[PE_LOCAL+col];
    end

    for (int row = 0; row < PE_LOCAL; row++) begin
      matrix_col_moved[row*PE_LOCAL]   = matrix_now[row*PE_LOCAL+2];
      matrix_col_moved[row*PE_LOCAL+1] = i_col_from_left[row];
      matrix_col_moved[row*PE_LOCAL+2] = i_col_from_right[row];
      matrix_col_moved[row*PE_LOCAL+3] = matrix_now[row*PE_LOCAL+1];
      vector_col_moved[row*PE_LOCAL]   = vector_now[row*PE_LOCAL+2];
      vector_col_moved[row*PE_LOCAL+1] = i_col_from_left[PE_LOCAL+row];
      vector_col_moved[row*PE_LOCAL+2] = i_col_from_right[PE_LOCAL+row];
      vector_col_moved[row*PE_LOCAL+3] = vector_now[row*PE_LOCAL+1];
    end
  end

  always_comb begin
    for (int index = 0; index < PE_LOCAL; index++) begin
      o_row_first[index]          = matrix_now[index];
      o_row_third[index]          = matrix_now[2*PE_LOCAL+index];
      o_row_last[index]           = matrix_now[(PE_LOCAL-1)*PE_LOCAL+index];
      o_col_first[index]          = matrix_now[index*PE_LOCAL];
      o_col_third[index]          = matrix_now[index*PE_LOCAL+2];
      o_col_last[index]           = matrix_now[index*PE_LOCAL+PE_LOCAL-1];
      o_col_first[PE_LOCAL+index] = vector_now[index*PE_LOCAL];
      o_col_third[PE_LOCAL+index] = vector_now[index*PE_LOCAL+2];
      o_col_last[PE_LOCAL+index]  = vector_now[index*PE_LOCAL+PE_LOCAL-1];
    end
  end

  assign o_block0 = {matrix_now[5], matrix_now[4], matrix_now[1], matrix_now[0]};
  assign o_block3 = {matrix_now[15], matrix_now[14], matrix_now[11], matrix_now[10]};

  // ==========================================================================
  // Register writes
  // ==========================================================================

  logic result_write;
  logic result_angle;
  logic do_xrow;
  logic do_xcol;

  assign result_write = result_valid && (result_op != OP_VEC);
  assign result_angle = result_valid && (result_op == OP_VEC);
  assign do_xrow      = execute && (bus_r.op == OP_XROW);
  assign do_xcol      = execute && (bus_r.op == OP_XCOL);

  // Exchange data, the same for both banks
  jfloat_t [LOCAL_REGS-1:0] matrix_moved;

  assign matrix_moved = do_xcol ? matrix_col_moved : matrix_row_moved;

  // Port 0 takes the load into the idle bank or the x result into the active one
  logic    [BANKS-1:0] load_to_bank;
  jfloat_t [BANKS-1:0] matrix_port;
  jfloat_t [BANKS-1:0] vector_port;
  jfloat_t             vector_load_value;

  assign vector_load_value = (is_diag_r && (load_index_r[3:2] == load_index_r[1:0])) ?
                             FLOAT_ONE : FLOAT_ZERO;

  always_comb begin
    for (int bank_index = 0; bank_index < BANKS; bank_index++) begin
      load_to_bank[bank_index] = load_en_r && (load_bank_r == 1'(bank_index));
      matrix_port[bank_index]  = load_to_bank[bank_index] ? load_value_r : result_x;
      vector_port[bank_index]  = load_to_bank[bank_index] ? vector_load_value : result_x;
    end
  end

  // Write enables decoded per word
  logic [BANK_WORD_W-1:0] load_word;
  logic [BANK_WORD_W-1:0] x_word;
  logic [BANK_WORD_W-1:0] y_word;
  logic                   result_matrix;
  logic                   result_vector;
  logic [  BANK_REGS-1:0] load_hit;
  logic [  BANK_REGS-1:0] matrix_x_hit;
  logic [  BANK_REGS-1:0] matrix_y_hit;
  logic [  BANK_REGS-1:0] vector_x_hit;
  logic [  BANK_REGS-1:0] vector_y_hit;
  logic [  BANK_REGS-1:0] matrix_move_hit;
  logic [  BANK_REGS-1:0] vector_move_hit;

  assign load_word     = {load_bank_r, load_index_r};
  assign x_word        = {result_tag.bank, result_tag.x_index};
  assign y_word        = {result_tag.bank, result_tag.y_index};
  assign result_matrix = result_write && (result_tag.space == SPACE_A);
  assign result_vector = result_write && (result_tag.space == SPACE_V);

  always_comb begin
    for (int word = 0; word < BANK_REGS; word++) begin
      load_hit[word] = load_en_r && (load_word == BANK_WORD_W'(word));
      matrix_x_hit[word] = result_matrix && (x_word == BANK_WORD_W'(word));
      matrix_y_hit[word] = result_matrix && (y_word == BANK_WORD_W'(word));
      vector_x_hit[word] = result_vector && (x_word == BANK_WORD_W'(word));
      vector_y_hit[word] = result_vector && (y_word == BANK_WORD_W'(word));
      matrix_move_hit[word] = (do_xrow || do_xcol) && (bank == (word >= LOCAL_REGS)) &&
                              !(do_xrow && row_is_first_r && (word % LOCAL_REGS) / PE_LOCAL == 0) &&
                              !(do_xcol && col_is_first_r && word % PE_LOCAL == 0);
      vector_move_hit[word] = do_xcol && (bank == (word >= LOCAL_REGS)) &&
                              !(col_is_first_r && word % PE_LOCAL == 0);
    end
  end

  // Next word, one-hot over the ports. A legal program never selects one word
  // from two ports, and the priority y, x, exchange, load only settles that case.
  jfloat_t [BANK_REGS-1:0] matrix_next;
  jfloat_t [BANK_REGS-1:0] vector_next;

  always_comb begin
    int   word;
    logic take_y;
    logic take_port;
    logic take_move;
    logic keep;

    for (int bank_index = 0; bank_index < BANKS; bank_index++) begin
      for (int index = 0; index < LOCAL_REGS; index++) begin
        word = bank_index * LOCAL_REGS + index;

        take_y = matrix_y_hit[word];
        take_port = !take_y && (matrix_x_hit[word] || (load_hit[word] && !matrix_move_hit[word]));
        take_move = !take_y && !matrix_x_hit[word] && matrix_move_hit[word];
        keep = !(take_y || take_port || take_move);
        matrix_next[word] = ({FLOAT_W{take_y}} & result_y) |
                            ({FLOAT_W{take_port}} & matrix_port[bank_index]) |
                            ({FLOAT_W{take_move}} & matrix_moved[index]) |
                            ({FLOAT_W{keep}} & matrix_r[word]);

        take_y = vector_y_hit[word];
        take_port = !take_y && (vector_x_hit[word] || (load_hit[word] && !vector_move_hit[word]));
        take_move = !take_y && !vector_x_hit[word] && vector_move_hit[word];
        keep = !(take_y || take_port || take_move);
        vector_next[word] = ({FLOAT_W{take_y}} & result_y) |
                            ({FLOAT_W{take_port}} & vector_port[bank_index]) |
                            ({FLOAT_W{take_move}} & vector_col_moved[index]) |
                            ({FLOAT_W{keep}} & vector_r[word]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    matrix_r <= matrix_next;
    vector_r <= vector_next;
  end

  always_ff @(posedge i_clk) begin
    if (execute && bus_r.op == OP_LDT) begin
      temp_r <= i_temp_block;
    end else if (result_write && result_tag.space == SPACE_TEMP) begin
      temp_r[result_tag.x_index[1:0]] <= result_x;
      temp_r[result_tag.y_index[1:0]] <= result_y;
    end
  end

  // ==========================================================================
  // Angles
  // ==========================================================================

  logic [ANGLE_W:0] angle_diff;
  logic [ANGLE_W:0] angle_sum;

  assign angle_diff = {solve_z_r[0][ANGLE_W-1], solve_z_r[0]} -
                      {solve_z_r[1][ANGLE_W-1], solve_z_r[1]};
  assign angle_sum  = {solve_z_r[0][ANGLE_W-1], solve_z_r[0]} +
                      {solve_z_r[1][ANGLE_W-1], solve_z_r[1]};

  always_ff @(posedge i_clk) begin
    if (result_angle) solve_z_r[result_tag.item] <= result_z;

    if (execute && bus_r.op == OP_HALF) begin
      theta_r <= angle_diff[ANGLE_W:1];
      phi_r   <= angle_sum[ANGLE_W:1];
    end

    if (execute && bus_r.op == OP_ANG) begin
      theta_lo_r <= i_theta_lo;
      theta_hi_r <= i_theta_hi;
      phi_lo_r   <= i_phi_lo;
      phi_hi_r   <= i_phi_hi;
    end
  end

  // The halving drops the lowest bit of the sum and difference
  logic unused_angle_bits;

  assign unused_angle_bits = angle_diff[0] ^ angle_sum[0];
  assign o_theta = theta_r;
  assign o_phi = phi_r;

  // ==========================================================================
  // Result read
  // ==========================================================================

  // Decoded word select. The unload takes only the matrix diagonal and the
  // eigenvectors, so the other matrix words are left off the port.
  logic    [BANK_WORD_W-1:0] read_word;
  jfloat_t                   read_value;
  jfloat_t                   read_value_r;

  assign read_word = {read_bank_r, read_index_r[LOCAL_INDEX_W-1:0]};

  always_comb begin
    logic diagonal;
    logic matrix_select;
    logic vector_select;

    read_value = '0;
    for (int word = 0; word < BANK_REGS; word++) begin
      diagonal = ((word % LOCAL_REGS) / PE_LOCAL) == (word % PE_LOCAL);
      matrix_select = diagonal && (read_word == BANK_WORD_W'(word)) && !read_index_r[LOCAL_INDEX_W];
      vector_select = (read_word == BANK_WORD_W'(word)) && read_index_r[LOCAL_INDEX_W];
      read_value = read_value | ({FLOAT_W{matrix_select}} & matrix_r[word]) |
                   ({FLOAT_W{vector_select}} & vector_r[word]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) read_value_r <= read_value;
  end

  assign o_read_value = read_value_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sync_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_r.valid && bus_r.sync |-> !o_busy);
  a_exchange_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_xrow || do_xcol |-> !result_valid);
  a_load_other_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_en_r && (o_busy || bus_r.valid) |-> load_bank_r != bank);
  a_one_exchange :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(do_xrow && do_xcol));
  a_read_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_valid_r |-> !(result_write && result_tag.bank == read_bank_r) &&
                                    !((do_xrow || do_xcol) && bank == read_bank_r) &&
                                    !(load_en_r && load_bank_r == read_bank_r));
  a_load_result_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_en_r && result_write |-> load_bank_r != result_tag.bank);
`endif

endmodule
