// ============================================================================
// kr_afft_div.sv : shift-subtract fraction divider, one bit per cycle
// ============================================================================

module kr_afft_div #(
    parameter int DATA_W = 27,
    parameter int QUOT_W = 15,
    parameter int TAG_W  = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    output logic              o_ready,
    input  logic [DATA_W-1:0] i_num,
    input  logic [DATA_W-1:0] i_den,
    input  logic [ TAG_W-1:0] i_tag,
    output logic              o_valid,
    output logic [QUOT_W-1:0] o_quot,
    output logic [ TAG_W-1:0] o_tag
);

  localparam int STEP_W = $clog2(QUOT_W);

  // The numerator must be below the denominator, so each step keeps the
  // remainder below the denominator and the trial subtract within DATA_W+1 bits.
  logic              busy_r;
  logic              done_r;
  logic [STEP_W-1:0] step_r;
  logic [DATA_W-1:0] rem_r;
  logic [DATA_W-1:0] den_r;
  logic [QUOT_W-1:0] quot_r;
  logic [ TAG_W-1:0] tag_r;
  logic              start;
  logic              last_step;
  logic [  DATA_W:0] doubled;
  logic [  DATA_W:0] trial;

  assign o_ready   = !busy_r;
  assign start     = i_valid && o_ready;
  assign last_step = busy_r && (step_r == STEP_W'(QUOT_W - 1));
  assign doubled   = {rem_r, 1'b0};
  assign trial     = doubled - {1'b0, den_r};

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= last_step;
      if (start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        busy_r <= !last_step;
        step_r <= step_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Quotient bits
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (start) begin
      rem_r  <= i_num;
      den_r  <= i_den;
      quot_r <= '0;
      tag_r  <= i_tag;
    end else if (busy_r) begin
      if (!trial[DATA_W]) begin
        rem_r  <= trial[DATA_W-1:0];
        quot_r <= {quot_r[QUOT_W-2:0], 1'b1};
      end else begin
        rem_r  <= doubled[DATA_W-1:0];
        quot_r <= {quot_r[QUOT_W-2:0], 1'b0};
      end
    end
  end

  assign o_valid = done_r;
  assign o_quot  = quot_r;
  assign o_tag   = tag_r;

  // Assertions
`ifndef SYNTHESIS
  a_fraction_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_num < i_den);
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !busy_r);
`endif

endmodule
