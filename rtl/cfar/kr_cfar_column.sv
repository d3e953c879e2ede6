// ============================================================================
// kr_cfar_column.sv : column lanes in row order and local maximum
// ============================================================================

module kr_cfar_column
  import kr_pkg::*;
#(
    parameter  int BANKS   = 9,
    parameter  int GROUPS  = 3,
    localparam int ROT_W   = $clog2(BANKS),
    localparam int GROUP_W = $clog2(GROUPS + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // One group of the column returns from the banks
    input  logic                            i_load,
    input  logic [GROUP_W-1:0]              i_load_group,
    input  logic [  BANKS-1:0][POWER_W-1:0] i_bank_data,
    input  logic [  ROT_W-1:0]              i_rotate,
    // The same group one cycle later, lane i at row offset 9 x group - 13 + i
    output logic [  BANKS-1:0][POWER_W-1:0] o_lanes,
    // Column complete, neighbourhood history moves on
    input  logic                            i_feed,
    input  logic                            i_up_present,
    input  logic                            i_down_present,
    output logic [POWER_W-1:0]              o_cut,
    // Local maximum of the column before the fed one, one cycle later
    output logic                            o_local_max
);

  localparam int STAGES = ROT_W;
  localparam int NEAR_GROUP = GROUPS / 2;
  localparam int CENTRE_LANE = BANKS / 2;

  // ==========================================================================
  // Lane rotation
  // ==========================================================================

  // Stage s rotates by 2^s lanes, so the rotation amount is taken bit by bit
  logic [STAGES:0][BANKS-1:0][POWER_W-1:0] stage;

  assign stage[0] = i_bank_data;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar i = 0; i < BANKS; i++) begin : g_lane
      assign stage[s+1][i] = i_rotate[s] ? stage[s][(i+(1<<s))%BANKS] : stage[s][i];
    end
  end

  // The lanes are registered, because the macro outputs, bank select and
  // rotation leave no time for the exponent search behind them
  always_ff @(posedge i_clk) begin
    o_lanes <= stage[STAGES];
  end

  // ==========================================================================
  // Neighbourhood taps
  // ==========================================================================

  logic [POWER_W-1:0] up_r;
  logic [POWER_W-1:0] centre_r;
  logic [POWER_W-1:0] down_r;

  always_ff @(posedge i_clk) begin
    if (i_load && i_load_group == GROUP_W'(NEAR_GROUP)) begin
      up_r     <= stage[STAGES][CENTRE_LANE-1];
      centre_r <= stage[STAGES][CENTRE_LANE];
      down_r   <= stage[STAGES][CENTRE_LANE+1];
    end
  end

  assign o_cut = centre_r;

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
      up_history_r     <= {up_r, up_history_r[1]};
      centre_history_r <= {centre_r, centre_history_r[1]};
      down_history_r   <= {down_r, down_history_r[1]};
    end
  end

  assign row_up     = {up_r, up_history_r};
  assign row_centre = {centre_r, centre_history_r};
  assign row_down   = {down_r, down_history_r};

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
      if (i_up_present) local_max = local_max && word_above(row_centre[1], row_up[j], 1'b0);
      if (i_down_present) local_max = local_max && word_above(row_centre[1], row_down[j], 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    o_local_max <= local_max;
  end

  // Assertions
`ifndef SYNTHESIS
  a_rotate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_rotate < ROT_W'(BANKS));
  a_load_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load |-> i_load_group < GROUP_W'(GROUPS));
`endif

endmodule
