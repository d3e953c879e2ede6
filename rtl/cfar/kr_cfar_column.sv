// ============================================================================
// kr_cfar_column.sv : range column taps and local maximum
// ============================================================================

module kr_cfar_column
  import kr_pkg::*;
#(
    parameter  int SLOTS     = 27,
    parameter  int TRAIN_MAX = 8,
    parameter  int ROW_W     = 11,
    parameter  int COL_W     = 9,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int CELLS     = 2 * TRAIN_MAX
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    // Static for the frame
    input  logic [        2:0]              i_guard,
    input  logic [        3:0]              i_train,
    input  logic [    ROW_W:0]              i_nr,
    // Column being read and the slot of its centre row
    input  logic                            i_valid,
    input  logic [  ROW_W-1:0]              i_row,
    input  logic [  COL_W-1:0]              i_col,
    input  logic [ SLOT_W-1:0]              i_slot,
    input  logic [  SLOTS-1:0][POWER_W-1:0] i_slot_data,
    // Range cells and CUT three cycles later, local maximum one more
    output logic                            o_valid,
    output logic [  ROW_W-1:0]              o_row,
    output logic [  COL_W-1:0]              o_col,
    output logic [  CELLS-1:0][POWER_W-1:0] o_train,
    output logic [  CELLS-1:0]              o_present,
    output logic [POWER_W-1:0]              o_cut,
    output logic                            o_local_max
);

  localparam int TAPS = CELLS + 3;
  localparam int TAP_UP = CELLS;
  localparam int TAP_DOWN = CELLS + 1;
  localparam int TAP_CENTRE = CELLS + 2;

  function automatic logic [SLOT_W-1:0] slot_minus(input logic [SLOT_W-1:0] slot,
                                                   input logic [4:0] offset);
    logic [SLOT_W:0] difference;
    difference = (SLOT_W + 1)'(slot) - (SLOT_W + 1)'(offset);
    if (difference[SLOT_W]) difference = difference + (SLOT_W + 1)'(SLOTS);
    return difference[SLOT_W-1:0];
  endfunction

  function automatic logic [SLOT_W-1:0] slot_plus(input logic [SLOT_W-1:0] slot,
                                                  input logic [4:0] offset);
    logic [SLOT_W:0] total;
    total = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(offset);
    if (total >= (SLOT_W + 1)'(SLOTS)) total = total - (SLOT_W + 1)'(SLOTS);
    return total[SLOT_W-1:0];
  endfunction

  logic [TRAIN_MAX-1:0][       4:0] tap_offset;
  logic [     TAPS-1:0][SLOT_W-1:0] tap_slot;
  logic [     TAPS-1:0]             tap_present;

  always_comb begin
    for (int k = 0; k < TRAIN_MAX; k++) begin
      tap_offset[k] = 5'(i_guard) + 5'(k + 1);
      tap_slot[k] = slot_minus(i_slot, tap_offset[k]);
      tap_slot[TRAIN_MAX+k] = slot_plus(i_slot, tap_offset[k]);
      tap_present[k] = (k < int'(i_train)) && (i_row >= ROW_W'(tap_offset[k]));
      tap_present[TRAIN_MAX+k] = (k < int'(i_train)) &&
          ((ROW_W + 1)'(i_row) + (ROW_W + 1)'(tap_offset[k]) < i_nr);
    end
    tap_slot[TAP_UP] = slot_minus(i_slot, 5'd1);
    tap_slot[TAP_DOWN] = slot_plus(i_slot, 5'd1);
    tap_slot[TAP_CENTRE] = i_slot;
    tap_present[TAP_UP] = i_row != '0;
    tap_present[TAP_DOWN] = (ROW_W + 1)'(i_row) + (ROW_W + 1)'(1) < i_nr;
    tap_present[TAP_CENTRE] = 1'b1;
  end

  // The tap selects follow the column two cycles, to the stage where the
  // columns after and before it are also held
  logic                          valid_1_r;
  logic                          valid_2_r;
  logic [ROW_W-1:0]              row_1_r;
  logic [ROW_W-1:0]              row_2_r;
  logic [COL_W-1:0]              col_1_r;
  logic [COL_W-1:0]              col_2_r;
  logic [ TAPS-1:0][ SLOT_W-1:0] tap_slot_1_r;
  logic [ TAPS-1:0][ SLOT_W-1:0] tap_slot_2_r;
  logic [ TAPS-1:0]              tap_present_1_r;
  logic [ TAPS-1:0]              tap_present_2_r;
  logic [SLOTS-1:0][POWER_W-1:0] column_here_r;
  logic [SLOTS-1:0][POWER_W-1:0] column_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      o_valid   <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      o_valid   <= valid_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row_1_r <= i_row;
    row_2_r <= row_1_r;
    o_row   <= row_2_r;
    col_1_r <= i_col;
    col_2_r <= col_1_r;
    o_col   <= col_2_r;
  end

  always_ff @(posedge i_clk) begin
    tap_slot_1_r    <= tap_slot;
    tap_slot_2_r    <= tap_slot_1_r;
    tap_present_1_r <= tap_present;
    tap_present_2_r <= tap_present_1_r;
    column_here_r   <= i_slot_data;
    column_prev_r   <= column_here_r;
  end

  // Training cells, CUT and 3x3 neighbourhood
  logic [2:0][POWER_W-1:0] row_up_3_r;
  logic [2:0][POWER_W-1:0] row_down_3_r;
  logic [1:0][POWER_W-1:0] row_centre_3_r;
  logic                    up_present_3_r;
  logic                    down_present_3_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CELLS; i++) o_train[i] <= column_here_r[tap_slot_2_r[i]];
    o_present <= tap_present_2_r[CELLS-1:0];
    o_cut <= column_here_r[tap_slot_2_r[TAP_CENTRE]];
    row_up_3_r <= {
      i_slot_data[tap_slot_2_r[TAP_UP]],
      column_here_r[tap_slot_2_r[TAP_UP]],
      column_prev_r[tap_slot_2_r[TAP_UP]]
    };
    row_down_3_r <= {
      i_slot_data[tap_slot_2_r[TAP_DOWN]],
      column_here_r[tap_slot_2_r[TAP_DOWN]],
      column_prev_r[tap_slot_2_r[TAP_DOWN]]
    };
    row_centre_3_r <= {
      i_slot_data[tap_slot_2_r[TAP_CENTRE]], column_prev_r[tap_slot_2_r[TAP_CENTRE]]
    };
    up_present_3_r <= tap_present_2_r[TAP_UP];
    down_present_3_r <= tap_present_2_r[TAP_DOWN];
  end

  // ==========================================================================
  // Local maximum
  // ==========================================================================

  // Power words compare as unsigned integers. Exponent and mantissa are
  // compared apart to keep each comparator within one add width.
  function automatic logic word_above(input logic [POWER_W-1:0] word,
                                      input logic [POWER_W-1:0] other, input logic or_equal);
    logic [ POWER_EXP_W-1:0] word_exp;
    logic [ POWER_EXP_W-1:0] other_exp;
    logic [POWER_MANT_W-1:0] word_mant;
    logic [POWER_MANT_W-1:0] other_mant;
    {word_exp, word_mant}   = word;
    {other_exp, other_mant} = other;
    if (word_exp != other_exp) return word_exp > other_exp;
    return (word_mant > other_mant) || (or_equal && word_mant == other_mant);
  endfunction

  logic local_max;

  // A tie is won by the neighbour in the previous row or the previous bin.
  // Index 0 of each row is the previous bin, 2 the next one.
  always_comb begin
    local_max = word_above(o_cut, row_centre_3_r[0], 1'b0) &&
        word_above(o_cut, row_centre_3_r[1], 1'b1);
    for (int j = 0; j < 3; j++) begin
      if (up_present_3_r) local_max = local_max && word_above(o_cut, row_up_3_r[j], 1'b0);
      if (down_present_3_r) local_max = local_max && word_above(o_cut, row_down_3_r[j], 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    o_local_max <= local_max;
  end

  // Assertions
`ifndef SYNTHESIS
  a_centre_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_slot < SLOT_W'(SLOTS));
`endif

endmodule
