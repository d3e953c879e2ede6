// ============================================================================
// kr_jac_pkg.sv : solver types and constants
// ============================================================================

package kr_jac_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int MAT_N = 16;
  localparam int PE_SIDE = 4;
  localparam int PE_LOCAL = 4;
  localparam int LOCAL_REGS = PE_LOCAL * PE_LOCAL;
  localparam int RESULT_BEATS = MAT_N + MAT_N * MAT_N;
  localparam int ELEM_BEATS = MAT_N * MAT_N;
  localparam int STEPS_PER_SWEEP = MAT_N - 1;
  localparam int MAT_INDEX_W = $clog2(MAT_N);
  localparam int ELEM_W = $clog2(ELEM_BEATS);
  localparam int SWEEPS_W = 4;
  localparam int PE_INDEX_W = $clog2(PE_SIDE);

  typedef logic [PE_INDEX_W-1:0] pe_index_t;

  // Matrix index, row or column, split into PE and local index
  localparam int LOCAL_W = $clog2(PE_LOCAL);

  typedef struct packed {
    pe_index_t          pe;
    logic [LOCAL_W-1:0] local_index;
  } mat_index_t;

  // Matrix element in row-major order
  typedef struct packed {
    mat_index_t row;
    mat_index_t col;
  } elem_index_t;

  // PE registers. A PE is hardened as a macro, and a black box keeps every
  // parameter of its module on its instances, which the netlist reader of
  // the layout flow rejects, so the PE's constants are all kept here.
  localparam pe_index_t PE_EDGE = PE_INDEX_W'(PE_SIDE - 1);
  localparam int BANKS = 2;
  localparam int QUADS = 4;
  localparam int QUAD_REGS = 4;
  localparam int TEMP_REGS = QUAD_REGS;
  localparam int BANK_REGS = BANKS * LOCAL_REGS;
  localparam int QUAD_SELECT_W = $clog2(QUADS);
  localparam int ELEMENT_W = $clog2(QUAD_REGS);
  localparam int LOCAL_INDEX_W = $clog2(LOCAL_REGS);
  localparam int BANK_WORD_W = LOCAL_INDEX_W + 1;

  // Result read select {eigenvector, local index}
  localparam int READ_INDEX_W = LOCAL_INDEX_W + 1;

  // ==========================================================================
  // Number formats
  // ==========================================================================

  localparam int FLOAT_W = JFLOAT_W;
  localparam int FLOAT_EXP_W = JFLOAT_EXP_W;
  localparam int FLOAT_MANT_W = JFLOAT_MANT_W;
  localparam int EXP_BIAS = 127;
  localparam int FIX_W = 28;
  localparam int FIX_FRAC = 25;
  localparam int MAG_W = FIX_W - 1;
  localparam int ANGLE_W = JANGLE_W;
  localparam int ANGLE_FRAC = 22;
  localparam int STEP_W = 5;
  localparam int GAIN_W = 28;
  localparam int GAIN_FRAC = 26;
  localparam int DEC_W = 2;

  localparam logic [FLOAT_W-1:0] FLOAT_ONE = {1'b0, FLOAT_EXP_W'(EXP_BIAS), FLOAT_MANT_W'(0)};
  localparam logic [FLOAT_W-1:0] FLOAT_ZERO = '0;

  typedef struct packed {
    logic                    sign;
    logic [FLOAT_EXP_W-1:0]  exp;
    logic [FLOAT_MANT_W-1:0] mant;
  } jfloat_t;

  // ==========================================================================
  // Microcode
  // ==========================================================================

  localparam int UCODE_DEPTH = 512;
  localparam int UCODE_ADDR_W = 9;
  localparam int UCODE_W = 32;
  localparam int HOLD_W = 6;
  localparam int LOOP_W = 8;

  // Bus cycle of a CORDIC operation to the first cycle its results can be read
  localparam int SYNC_LAT = 9;

  typedef enum logic [3:0] {
    OP_WAIT   = 4'd0,
    OP_ROT    = 4'd1,
    OP_VEC    = 4'd2,
    OP_ADDSUB = 4'd3,
    OP_SCALE  = 4'd4,
    OP_LDT    = 4'd5,
    OP_HALF   = 4'd6,
    OP_ANG    = 4'd7,
    OP_XROW   = 4'd8,
    OP_XCOL   = 4'd9,
    OP_LOOP   = 4'd10,
    OP_ENDL   = 4'd11,
    OP_END    = 4'd12,
    OP_TRACK  = 4'd13
  } jop_e;

  typedef enum logic [1:0] {
    PAT_COLS  = 2'd0,
    PAT_ROWS  = 2'd1,
    PAT_PREP  = 2'd2,
    PAT_SOLVE = 2'd3
  } jpattern_e;

  typedef enum logic [1:0] {
    ANG_THETA_LO = 2'd0,
    ANG_THETA_HI = 2'd1,
    ANG_PHI_LO   = 2'd2,
    ANG_PHI_HI   = 2'd3
  } jangle_e;

  typedef enum logic [1:0] {
    DEC_NONE = 2'd0,
    DEC_A    = 2'd1,
    DEC_V    = 2'd2
  } jdec_e;

  // PE classes, one bit each in the CLASS field
  localparam int CLASS_DIAG = 0;
  localparam int CLASS_HELP = 1;
  localparam int CLASS_PLAIN = 2;
  localparam int CLASS_W = 3;

  // Quads 0 to 3 are matrix blocks, 4 to 7 eigenvector blocks, 8 the temporaries
  localparam int QUAD_W = 4;
  localparam logic [QUAD_W-1:0] QUAD_TEMP = 4'd8;

  // Unused low bits of a microcode word
  localparam int INSTR_ZERO_W = 8;

  typedef struct packed {
    jop_e                    op;
    logic [CLASS_W-1:0]      classes;
    logic                    sync;
    logic                    iter;
    logic [STEP_W-1:0]       repeat_count;
    logic [QUAD_W-1:0]       quad;
    jpattern_e               pattern;
    jangle_e                 angle;
    jdec_e                   dec;
    logic [INSTR_ZERO_W-1:0] zero;
  } jinstr_t;

  // Instruction broadcast from the sequencer to the PEs
  typedef struct packed {
    logic               valid;
    jop_e               op;
    logic [CLASS_W-1:0] classes;
    logic               item;
    logic [STEP_W-1:0]  steps;
    logic [QUAD_W-1:0]  quad;
    jpattern_e          pattern;
    jangle_e            angle;
    jdec_e              dec;
    logic               bank;
    logic               sync;
  } jbus_t;

  // Register spaces of a PE
  typedef enum logic [1:0] {
    SPACE_A    = 2'd0,
    SPACE_V    = 2'd1,
    SPACE_TEMP = 2'd2
  } jspace_e;

  // Write-back address carried through the CORDIC pipeline
  typedef struct packed {
    logic                     bank;
    jspace_e                  space;
    logic [LOCAL_INDEX_W-1:0] x_index;
    logic [LOCAL_INDEX_W-1:0] y_index;
    logic                     item;
  } jtag_t;

  function automatic logic is_cordic_op(input jop_e op);
    return (op == OP_ROT) || (op == OP_VEC) || (op == OP_ADDSUB) || (op == OP_SCALE);
  endfunction

  // Operations broadcast to the PEs
  function automatic logic is_pe_op(input jop_e op);
    return is_cordic_op(op) || (op == OP_LDT) || (op == OP_HALF) || (op == OP_ANG) ||
        (op == OP_XROW) || (op == OP_XCOL);
  endfunction

endpackage
