// ============================================================================
// kr_music_mac.sv : noise-subspace projection unit
// ============================================================================

module kr_music_mac #(
    parameter int SMP_W = 18,
    parameter int DOT_W = 26,
    parameter int P_W   = 27
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_valid,
    input  logic signed [SMP_W-1:0] i_vec,
    input  logic signed [SMP_W-1:0] i_steer,
    input  logic                    i_first_elem,
    input  logic                    i_last_elem,
    input  logic                    i_first_vec,
    input  logic                    i_last_vec,
    input  logic                    i_noise,
    output logic                    o_valid,
    output logic        [  P_W-1:0] o_power,
    output logic                    o_busy
);

  localparam int PROD_W = 2 * SMP_W;
  localparam int DOT_SHIFT = 12;
  localparam int D_SHIFT = 6;
  localparam int SQ_SHIFT = 8;

  typedef struct packed {
    logic first_elem;
    logic last_elem;
    logic first_vec;
    logic last_vec;
    logic noise;
  } flags_t;

  logic                          valid_r        [2];
  flags_t                        flags_r        [2];

  logic signed [     PROD_W-1:0] prod_r;
  logic signed [      DOT_W-1:0] dot_r;
  logic signed [      SMP_W-1:0] dist_r;
  logic        [     PROD_W-1:0] square_r;
  logic        [        P_W-1:0] power_r;
  logic        [          P_W:0] power_sum;
  logic signed [        DOT_W:0] dist_biased;
  logic signed [DOT_W-D_SHIFT:0] dist_full;
  logic                          dist_valid_r;
  logic                          square_valid_r;
  logic                          square_first_r;
  logic                          square_last_r;
  logic                          square_noise_r;
  logic                          dist_first_r;
  logic                          dist_last_r;
  logic                          dist_noise_r;

  assign o_busy = valid_r[0] || valid_r[1] || dist_valid_r || square_valid_r || o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r[0]     <= 1'b0;
      valid_r[1]     <= 1'b0;
      dist_valid_r   <= 1'b0;
      square_valid_r <= 1'b0;
      o_valid        <= 1'b0;
    end else begin
      valid_r[0]     <= i_valid;
      valid_r[1]     <= valid_r[0];
      dist_valid_r   <= valid_r[1] && flags_r[1].last_elem;
      square_valid_r <= dist_valid_r;
      o_valid        <= square_valid_r && square_last_r;
    end
  end

  // ==========================================================================
  // Dot product over the elements
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    flags_r[0] <= '{i_first_elem, i_last_elem, i_first_vec, i_last_vec, i_noise};
    flags_r[1] <= flags_r[0];
    prod_r     <= i_vec * i_steer;
    if (valid_r[0]) begin
      dot_r <= (flags_r[0].first_elem ? '0 : dot_r) + DOT_W'(prod_r >>> DOT_SHIFT);
    end
  end

  // ==========================================================================
  // Rounded projection and its square
  // ==========================================================================

  assign dist_biased = $signed(
      {dot_r[DOT_W-1], dot_r}
  ) + $signed(
      (DOT_W + 1)'((1 << (D_SHIFT - 1)) - 1 + int'(dot_r[D_SHIFT]))
  );
  assign dist_full = (DOT_W - D_SHIFT + 1)'(dist_biased >>> D_SHIFT);

  always_ff @(posedge i_clk) begin
    if (valid_r[1] && flags_r[1].last_elem) begin
      // Saturate when the bits above the sample width are not all sign copies
      if (dist_full[DOT_W-D_SHIFT:SMP_W-1] != '0 && dist_full[DOT_W-D_SHIFT:SMP_W-1] != '1) begin
        dist_r <= dist_full[DOT_W-D_SHIFT] ? {1'b1, {(SMP_W - 1) {1'b0}}} :
                                             {1'b0, {(SMP_W - 1) {1'b1}}};
      end else begin
        dist_r <= dist_full[SMP_W-1:0];
      end
      dist_first_r <= flags_r[1].first_vec;
      dist_last_r  <= flags_r[1].last_vec;
      dist_noise_r <= flags_r[1].noise;
    end
  end

  always_ff @(posedge i_clk) begin
    square_r       <= PROD_W'(dist_r * dist_r);
    square_first_r <= dist_first_r;
    square_last_r  <= dist_last_r;
    square_noise_r <= dist_noise_r;
  end

  // ==========================================================================
  // Sum over the noise vectors, saturating
  // ==========================================================================

  assign power_sum = (square_first_r ? (P_W + 1)'(0) : {1'b0, power_r}) +
                     (square_noise_r ? (P_W + 1)'(square_r >> SQ_SHIFT) : (P_W + 1)'(0));

  always_ff @(posedge i_clk) begin
    if (square_valid_r) begin
      power_r <= power_sum[P_W] ? '1 : power_sum[P_W-1:0];
    end
  end

  assign o_power = power_r;

  // Assertions
`ifndef SYNTHESIS
  a_whole_vectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_valid && i_first_elem && valid_r[0] |-> flags_r[0].last_elem);
`endif

endmodule
