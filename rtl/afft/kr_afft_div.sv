// ============================================================================
// kr_afft_div.sv : pipelined shift-subtract fraction divider
// ============================================================================

module kr_afft_div #(
    parameter int DATA_W = 27,
    parameter int QUOT_W = 15,
    parameter int TAG_W  = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [DATA_W-1:0] i_num,
    input  logic [DATA_W-1:0] i_den,
    input  logic [ TAG_W-1:0] i_tag,
    output logic              o_valid,
    output logic [QUOT_W-1:0] o_quot,
    output logic [ TAG_W-1:0] o_tag
);

  // The numerator must be below the denominator, so each step keeps the
  // remainder below the denominator and the trial subtract within DATA_W+1 bits.
  logic              valid_r[QUOT_W+1];
  logic [DATA_W-1:0] rem_r  [QUOT_W+1];
  logic [DATA_W-1:0] den_r  [QUOT_W+1];
  logic [QUOT_W-1:0] quot_r [QUOT_W+1];
  logic [ TAG_W-1:0] tag_r  [QUOT_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rem_r[0]  <= i_num;
    den_r[0]  <= i_den;
    quot_r[0] <= '0;
    tag_r[0]  <= i_tag;
  end

  for (genvar step = 0; step < QUOT_W; step++) begin : g_step
    logic [DATA_W:0] doubled;
    logic [DATA_W:0] trial;

    assign doubled = {rem_r[step], 1'b0};
    assign trial   = doubled - {1'b0, den_r[step]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[step+1] <= 1'b0;
      end else begin
        valid_r[step+1] <= valid_r[step];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!trial[DATA_W]) begin
        rem_r[step+1]  <= trial[DATA_W-1:0];
        quot_r[step+1] <= {quot_r[step][QUOT_W-2:0], 1'b1};
      end else begin
        rem_r[step+1]  <= doubled[DATA_W-1:0];
        quot_r[step+1] <= {quot_r[step][QUOT_W-2:0], 1'b0};
      end
      den_r[step+1] <= den_r[step];
      tag_r[step+1] <= tag_r[step];
    end
  end

  assign o_valid = valid_r[QUOT_W];
  assign o_quot  = quot_r[QUOT_W];
  assign o_tag   = tag_r[QUOT_W];

endmodule
