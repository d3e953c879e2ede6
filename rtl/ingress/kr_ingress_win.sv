// ============================================================================
// kr_ingress_win.sv : range window of one lane
// ============================================================================

module kr_ingress_win
  import kr_pkg::*;
  import kr_ingress_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_advance,
    input  logic                        i_valid,
    input  logic signed [ DC_OUT_W-1:0] i_re,
    input  logic signed [ DC_OUT_W-1:0] i_im,
    input  smp_tag_t                    i_tag,
    input  logic        [    WIN_W-1:0] i_coef,
    output logic                        o_valid,
    output logic signed [RFFT_IN_W-1:0] o_re,
    output logic signed [RFFT_IN_W-1:0] o_im,
    output smp_tag_t                    o_tag
);

  localparam int NCOMP = 2;
  localparam int MUL_STAGES = 3;
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 << (RFFT_IN_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(1 << (RFFT_IN_W - 1));

  // ==========================================================================
  // Stages 1 to 3: product and rounding decision
  // ==========================================================================

  logic signed [  DC_OUT_W-1:0] y_in      [     NCOMP];
  logic signed [ ROUNDED_W-1:0] floor_3   [     NCOMP];
  logic                         up_3      [     NCOMP];
  logic        [MUL_STAGES-1:0] valid_m_r;
  smp_tag_t                     tag_m_r   [MUL_STAGES];

  assign y_in[0] = i_re;
  assign y_in[1] = i_im;

  kr_ingress_mul #(
      .NCOMP (NCOMP),
      .Y_W   (DC_OUT_W),
      .COEF_W(WIN_W),
      .ROUND (WIN_ROUND)
  ) u_mul (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_y      (y_in),
      .i_coef   (i_coef),
      .o_floor  (floor_3),
      .o_up     (up_3)
  );

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_m_r[0] <= i_tag;
      for (int stage = 1; stage < MUL_STAGES; stage++) begin
        tag_m_r[stage] <= tag_m_r[stage-1];
      end
    end
  end

  // ==========================================================================
  // Stage 4: round and saturate
  // ==========================================================================

  logic                        valid_4_r;
  smp_tag_t                    tag_4_r;
  logic signed [RFFT_IN_W-1:0] out_4_r   [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_4_r <= tag_m_r[MUL_STAGES-1];
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [ROUNDED_W-1:0] rounded;
        rounded = floor_3[comp] + ROUNDED_W'(up_3[comp]);
        if (rounded > OUT_MAX) out_4_r[comp] <= RFFT_IN_W'(OUT_MAX);
        else if (rounded < OUT_MIN) out_4_r[comp] <= RFFT_IN_W'(OUT_MIN);
        else out_4_r[comp] <= RFFT_IN_W'(rounded);
      end
    end
  end

  // ==========================================================================
  // Valid chain
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_m_r <= '0;
      valid_4_r <= 1'b0;
    end else if (i_advance) begin
      valid_m_r <= {valid_m_r[MUL_STAGES-2:0], i_valid};
      valid_4_r <= valid_m_r[MUL_STAGES-1];
    end
  end

  assign o_valid = valid_4_r;
  assign o_re    = out_4_r[0];
  assign o_im    = out_4_r[1];
  assign o_tag   = tag_4_r;

endmodule
