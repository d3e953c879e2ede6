// ============================================================================
// kr_cfar_column.sv : range column taps and local maximum
// ============================================================================

module kr_cfar_column
  import kr_pkg::*;
#(
    parameter  int SLOTS     = 27,
    parameter  int BANKS     = 9,
    parameter  int TRAIN_MAX = 8,
    parameter  int ROW_W     = 11,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int BANK_W    = $clog2(BANKS),
    localparam int GROUP_W   = $clog2(SLOTS / BANKS + 1),
    localparam int CELLS     = 2 * TRAIN_MAX
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Static for the frame
    input  logic [        2:0]              i_guard,
    input  logic [        3:0]              i_train,
    input  logic [    ROW_W:0]              i_nr,
    // Row being swept and the slot that holds it
    input  logic [  ROW_W-1:0]              i_row,
    input  logic [ SLOT_W-1:0]              i_slot,
    // One row group of the column returns from the banks
    input  logic                            i_load,
    input  logic [GROUP_W-1:0]              i_load_group,
    input  logic [  BANKS-1:0][POWER_W-1:0] i_bank_data,
    // Column complete: taps valid, neighbourhood history moves on
    input  logic                            i_feed,
    output logic [  CELLS-1:0][POWER_W-1:0] o_train,
    output logic [  CELLS-1:0]              o_present,
    output logic [POWER_W-1:0]              o_cut,
    // Local maximum of the column before the fed one, one cycle later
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

  // ==========================================================================
  // Tap slots
  // ==========================================================================

  // Taps depend only on the row, so they are registered once a cycle and
  // settle before the first column of a sweep returns
  logic [TRAIN_MAX-1:0][        4:0] tap_offset;
  logic [     TAPS-1:0][ SLOT_W-1:0] tap_slot;
  logic [     TAPS-1:0]              tap_present;
  logic [     TAPS-1:0][ BANK_W-1:0] tap_bank_r;
  logic [     TAPS-1:0][GROUP_W-1:0] tap_group_r;
  logic [     TAPS-1:0]              tap_present_r;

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

  // Slot s is in bank s mod BANKS, row group s / BANKS
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAPS; t++) begin
      tap_group_r[t] <= '0;
      tap_bank_r[t]  <= BANK_W'(tap_slot[t]);
      for (int g = 1; g < SLOTS / BANKS; g++) begin
        if (tap_slot[t] >= SLOT_W'(g * BANKS)) begin
          tap_group_r[t] <= GROUP_W'(g);
          tap_bank_r[t]  <= BANK_W'(tap_slot[t] - SLOT_W'(g * BANKS));
        end
      end
    end
    tap_present_r <= tap_present;
  end

  // ==========================================================================
  // Taps
  // ==========================================================================

  logic [TAPS-1:0][POWER_W-1:0] tap_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAPS; t++) begin
      if (i_load && i_load_group == tap_group_r[t]) tap_r[t] <= i_bank_data[tap_bank_r[t]];
    end
  end

  assign o_train   = tap_r[CELLS-1:0];
  assign o_present = tap_present_r[CELLS-1:0];
  assign o_cut     = tap_r[TAP_CENTRE];

  // ==========================================================================
  // Local maximum
  // ==========================================================================

  // Index 0 of each row is the column two feeds back, 1 the previous one and
  // 2 the column being fed
  logic [1:0][POWER_W-1:0] up_history_r;
  logic [1:0][POWER_W-1:0] centre_history_r;
  logic [1:0][POWER_W-1:0] down_history_r;
  logic [2:0][POWER_W-1:0] row_up;
  logic [2:0][POWER_W-1:0] row_centre;
  logic [2:0][POWER_W-1:0] row_down;

  always_ff @(posedge i_clk) begin
    if (i_feed) begin
      up_history_r     <= {tap_r[TAP_UP], up_history_r[1]};
      centre_history_r <= {tap_r[TAP_CENTRE], centre_history_r[1]};
      down_history_r   <= {tap_r[TAP_DOWN], down_history_r[1]};
    end
  end

  assign row_up     = {tap_r[TAP_UP], up_history_r};
  assign row_centre = {tap_r[TAP_CENTRE], centre_history_r};
  assign row_down   = {tap_r[TAP_DOWN], down_history_r};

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

  // A tie is won by the neighbour in the previous row or the previous bin
  always_comb begin
    local_max = word_above(row_centre[1], row_centre[0], 1'b0) &&
        word_above(row_centre[1], row_centre[2], 1'b1);
    for (int j = 0; j < 3; j++) begin
      if (tap_present_r[TAP_UP])
        local_max = local_max && word_above(row_centre[1], row_up[j], 1'b0);
      if (tap_present_r[TAP_DOWN])
        local_max = local_max && word_above(row_centre[1], row_down[j], 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    o_local_max <= local_max;
  end

  // Assertions
`ifndef SYNTHESIS
  a_centre_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_slot < SLOT_W'(SLOTS));
  a_load_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load |-> i_load_group < GROUP_W'(SLOTS / BANKS));
`endif

endmodule
