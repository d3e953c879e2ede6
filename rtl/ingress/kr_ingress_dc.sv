// ============================================================================
// kr_ingress_dc.sv : per-channel DC removal of one lane
// ============================================================================

module kr_ingress_dc
  import kr_pkg::*;
  import kr_ingress_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_advance,
    input  logic                       i_valid,
    input  logic        [SAMPLE_W-1:0] i_re,
    input  logic        [SAMPLE_W-1:0] i_im,
    input  smp_tag_t                   i_tag,
    input  dc_ctl_t                    i_ctl,
    output logic                       o_valid,
    output logic signed [DC_OUT_W-1:0] o_re,
    output logic signed [DC_OUT_W-1:0] o_im,
    output smp_tag_t                   o_tag
);

  localparam int NCOMP = 2;

  // Estimator state per channel, I and Q. It needs no reset, because the
  // first sample of every channel in a frame starts from zero.
  logic signed [DC_W-1:0] state_r[LANE_CH][NCOMP];

  logic signed [SAMPLE_W-1:0] x_in[NCOMP];

  assign x_in[0] = signed'(i_re);
  assign x_in[1] = signed'(i_im);

  // ==========================================================================
  // Stage 1: state read
  // ==========================================================================

  logic                         valid_1_r;
  smp_tag_t                     tag_1_r;
  logic                         fill_1_r;
  logic        [DC_SHIFT_W-1:0] shift_1_r;
  logic signed [  SAMPLE_W-1:0] x_1_r     [NCOMP];
  logic signed [      DC_W-1:0] d_1_r     [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_1_r   <= i_tag;
      fill_1_r  <= i_ctl.fill;
      shift_1_r <= i_ctl.shift;
      for (int comp = 0; comp < NCOMP; comp++) begin
        x_1_r[comp] <= x_in[comp];
        d_1_r[comp] <= i_ctl.first ? '0 : state_r[i_tag.ch][comp];
      end
    end
  end

  // ==========================================================================
  // Stage 2: estimate and difference
  // ==========================================================================

  logic                         valid_2_r;
  smp_tag_t                     tag_2_r;
  logic                         fill_2_r;
  logic        [DC_SHIFT_W-1:0] shift_2_r;
  logic signed [  SAMPLE_W-1:0] x_2_r     [NCOMP];
  logic signed [      DC_W-1:0] d_2_r     [NCOMP];
  logic signed [    DIFF_W-1:0] diff_2_r  [NCOMP];
  logic signed [  DC_OUT_W-1:0] e_2_r     [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_2_r   <= tag_1_r;
      fill_2_r  <= fill_1_r;
      shift_2_r <= shift_1_r;
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic signed [DC_OUT_W-1:0] e_floor;
        logic        [ DC_FRAC-1:0] e_remainder;
        logic                       e_up;
        e_floor = DC_OUT_W'(d_1_r[comp] >>> DC_FRAC);
        e_remainder = d_1_r[comp][DC_FRAC-1:0];
        e_up = (e_remainder > {1'b1, {(DC_FRAC - 1) {1'b0}}}) ||
               ((e_remainder == {1'b1, {(DC_FRAC - 1) {1'b0}}}) && e_floor[0]);
        x_2_r[comp] <= x_1_r[comp];
        d_2_r[comp] <= d_1_r[comp];
        diff_2_r[comp] <= (DIFF_W'(x_1_r[comp]) <<< DC_FRAC) - DIFF_W'(d_1_r[comp]);
        e_2_r[comp] <= e_floor + DC_OUT_W'(e_up);
      end
    end
  end

  // ==========================================================================
  // Stage 3: output and shifted difference
  // ==========================================================================

  logic                       valid_3_r;
  smp_tag_t                   tag_3_r;
  logic                       update_3_r;
  logic signed [    DC_W-1:0] d_3_r      [NCOMP];
  logic signed [  DIFF_W-1:0] step_3_r   [NCOMP];
  logic                       up_3_r     [NCOMP];
  logic signed [DC_OUT_W-1:0] y_3_r      [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_3_r    <= tag_2_r;
      update_3_r <= !fill_2_r && (shift_2_r != '0);
      for (int comp = 0; comp < NCOMP; comp++) begin
        logic [DIFF_W-1:0] mask;
        logic [DIFF_W-1:0] half;
        logic [DIFF_W-1:0] remainder;
        logic signed [DIFF_W-1:0] floor_value;
        mask = (DIFF_W'(1) << shift_2_r) - 1'b1;
        half = (DIFF_W'(1) << shift_2_r) >> 1;
        remainder = diff_2_r[comp] & mask;
        floor_value = diff_2_r[comp] >>> shift_2_r;
        d_3_r[comp] <= d_2_r[comp];
        step_3_r[comp] <= floor_value;
        up_3_r[comp] <= (remainder > half) || ((remainder == half) && floor_value[0]);
        if (fill_2_r) begin
          y_3_r[comp] <= '0;
        end else if (shift_2_r == '0) begin
          y_3_r[comp] <= DC_OUT_W'(x_2_r[comp]);
        end else begin
          y_3_r[comp] <= DC_OUT_W'(x_2_r[comp]) - e_2_r[comp];
        end
      end
    end
  end

  // ==========================================================================
  // Stage 4: increment and state write
  // ==========================================================================

  logic                       valid_4_r;
  smp_tag_t                   tag_4_r;
  logic                       update_4_r;
  logic signed [    DC_W-1:0] d_4_r      [NCOMP];
  logic signed [  DIFF_W-1:0] inc_4_r    [NCOMP];
  logic signed [DC_OUT_W-1:0] y_4_r      [NCOMP];
  logic signed [  DIFF_W-1:0] d_next     [NCOMP];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_4_r    <= tag_3_r;
      update_4_r <= update_3_r;
      for (int comp = 0; comp < NCOMP; comp++) begin
        d_4_r[comp]   <= d_3_r[comp];
        inc_4_r[comp] <= step_3_r[comp] + DIFF_W'(up_3_r[comp]);
        y_4_r[comp]   <= y_3_r[comp];
      end
    end
  end

  always_comb begin
    for (int comp = 0; comp < NCOMP; comp++) begin
      d_next[comp] = DIFF_W'(d_4_r[comp]) + inc_4_r[comp];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && valid_4_r && update_4_r) begin
      for (int comp = 0; comp < NCOMP; comp++) begin
        state_r[tag_4_r.ch][comp] <= DC_W'(d_next[comp]);
      end
    end
  end

  // ==========================================================================
  // Valid chain
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
    end else if (i_advance) begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
    end
  end

  assign o_valid = valid_4_r;
  assign o_re    = y_4_r[0];
  assign o_im    = y_4_r[1];
  assign o_tag   = tag_4_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar comp = 0; comp < NCOMP; comp++) begin : g_check
    a_state_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_4_r && update_4_r |->
                     d_next[comp] == DIFF_W'(signed'(DC_W'(d_next[comp]))));
  end
`endif

endmodule
