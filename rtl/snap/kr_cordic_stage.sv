// ============================================================================
// kr_cordic_stage.sv : one CORDIC micro-rotation in rotation mode
// ============================================================================

module kr_cordic_stage #(
    parameter int DATA_W = 22,
    parameter int STEP   = 0,
    parameter int ANGLE  = 0
) (
    input  logic                     i_clk,
    input  logic signed [DATA_W-1:0] i_x,
    input  logic signed [DATA_W-1:0] i_y,
    input  logic signed [DATA_W-1:0] i_z,
    output logic signed [DATA_W-1:0] o_x,
    output logic signed [DATA_W-1:0] o_y,
    output logic signed [DATA_W-1:0] o_z
);

  localparam logic signed [DATA_W-1:0] ANGLE_STEP = DATA_W'(ANGLE);

  logic signed [DATA_W-1:0] x_shift;
  logic signed [DATA_W-1:0] y_shift;

  assign x_shift = i_x >>> STEP;
  assign y_shift = i_y >>> STEP;

  always_ff @(posedge i_clk) begin
    if (i_z >= 0) begin
      o_x <= i_x - y_shift;
      o_y <= i_y + x_shift;
      o_z <= i_z - ANGLE_STEP;
    end else begin
      o_x <= i_x + y_shift;
      o_y <= i_y - x_shift;
      o_z <= i_z + ANGLE_STEP;
    end
  end

endmodule
