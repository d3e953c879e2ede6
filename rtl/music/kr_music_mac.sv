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
  localparam int TERM_W = PROD_W - DOT_SHIFT;
  localparam int D_SHIFT = 6;
  localparam int SQ_SHIFT = 8;
  localparam int ADD_W = PROD_W - SQ_SHIFT;
  localparam int SPLIT = SMP_W / 2;
  localparam int UPPER_W = SMP_W - SPLIT;
  localparam int HH_W = 2 * UPPER_W;
  localparam int CROSS_W = UPPER_W + SPLIT + 1;
  localparam int LL_W = 2 * SPLIT;
  localparam int HIGH_W = PROD_W - SPLIT;
  localparam int DOT_STAGES = 4;
  localparam int LAST = DOT_STAGES - 1;

  typedef struct packed {
    logic first_elem;
    logic last_elem;
    logic first_vec;
    logic last_vec;
    logic noise;
  } flags_t;

  logic                          valid_r        [DOT_STAGES];
  flags_t                        flags_r        [DOT_STAGES];

  logic signed [      SMP_W-1:0] vec_r;
  logic signed [      SMP_W-1:0] steer_r;
  logic signed [    UPPER_W-1:0] vec_high;
  logic signed [        SPLIT:0] vec_low;
  logic signed [    UPPER_W-1:0] steer_high;
  logic signed [        SPLIT:0] steer_low;
  logic signed [       HH_W-1:0] part_hh;
  logic signed [    CROSS_W-1:0] part_hl;
  logic signed [    CROSS_W-1:0] part_lh;
  logic        [       LL_W-1:0] part_ll;
  logic signed [       HH_W-1:0] part_hh_r;
  logic signed [    CROSS_W-1:0] part_hl_r;
  logic signed [    CROSS_W-1:0] part_lh_r;
  logic        [       LL_W-1:0] part_ll_r;
  logic        [     HIGH_W-1:0] prod_upper;
  logic signed [     PROD_W-1:0] prod_full;
  logic signed [     TERM_W-1:0] term_r;
  logic signed [      DOT_W-1:0] dot_sum;
  logic signed [      DOT_W-1:0] dot_r;
  logic signed [      SMP_W-1:0] dist_r;
  logic signed [    UPPER_W-1:0] dist_high;
  logic signed [        SPLIT:0] dist_low;
  logic signed [       HH_W-1:0] square_hh;
  logic signed [    CROSS_W-1:0] square_hl;
  logic        [       LL_W-1:0] square_ll;
  logic signed [       HH_W-1:0] square_hh_r;
  logic signed [    CROSS_W-1:0] square_hl_r;
  logic        [       LL_W-1:0] square_ll_r;
  logic        [     HIGH_W-1:0] square_upper;
  logic signed [     PROD_W-1:0] square_full;
  logic signed [      ADD_W-1:0] square_r;
  logic        [        P_W-1:0] power_r;
  logic                          power_over_r;
  logic        [          P_W:0] power_sum;
  logic signed [        DOT_W:0] dist_biased;
  logic signed [DOT_W-D_SHIFT:0] dist_full;
  logic                          dist_valid_r;
  logic                          part_valid_r;
  logic                          square_valid_r;
  logic                          dist_first_r;
  logic                          dist_last_r;
  logic                          dist_noise_r;
  logic                          part_first_r;
  logic                          part_last_r;
  logic                          square_first_r;
  logic                          square_last_r;

  assign o_busy = valid_r[0] || valid_r[1] || valid_r[2] || valid_r[3] || dist_valid_r ||
                  part_valid_r || square_valid_r || o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < DOT_STAGES; s++) valid_r[s] <= 1'b0;
      dist_valid_r   <= 1'b0;
      part_valid_r   <= 1'b0;
      square_valid_r <= 1'b0;
      o_valid        <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < DOT_STAGES; s++) valid_r[s] <= valid_r[s-1];
      dist_valid_r   <= valid_r[LAST] && flags_r[LAST].last_elem;
      part_valid_r   <= dist_valid_r;
      square_valid_r <= part_valid_r;
      o_valid        <= square_valid_r && square_last_r;
    end
  end

  // ==========================================================================
  // Dot product over the elements
  // ==========================================================================

  // Operands are registered first, because the steering operand comes
  // through a 16-way select and the vector operand from a RAM macro.
  always_ff @(posedge i_clk) begin
    flags_r[0] <= '{i_first_elem, i_last_elem, i_first_vec, i_last_vec, i_noise};
    for (int s = 1; s < DOT_STAGES; s++) flags_r[s] <= flags_r[s-1];
    vec_r   <= i_vec;
    steer_r <= i_steer;
  end

  // Four partial products from the signed upper and unsigned lower halves
  assign vec_high = vec_r[SMP_W-1:SPLIT];
  assign vec_low = {1'b0, vec_r[SPLIT-1:0]};
  assign steer_high = steer_r[SMP_W-1:SPLIT];
  assign steer_low = {1'b0, steer_r[SPLIT-1:0]};
  assign part_hh = vec_high * steer_high;
  assign part_hl = vec_high * steer_low;
  assign part_lh = vec_low * steer_high;
  assign part_ll = vec_r[SPLIT-1:0] * steer_r[SPLIT-1:0];

  // The upper and lower products do not overlap, so they sit side by side
  // and only the cross products are added above bit SPLIT
  assign prod_upper = {part_hh_r, part_ll_r[LL_W-1:SPLIT]} + HIGH_W'(part_hl_r) +
                      HIGH_W'(part_lh_r);
  assign prod_full = {prod_upper, part_ll_r[SPLIT-1:0]};

  always_ff @(posedge i_clk) begin
    part_hh_r <= part_hh;
    part_hl_r <= part_hl;
    part_lh_r <= part_lh;
    part_ll_r <= part_ll;
    term_r    <= TERM_W'(prod_full >>> DOT_SHIFT);
  end

  // The first term loads the sum after the add instead of clearing the
  // feedback, which keeps the select off the carry chain. The sum is
  // read only in the cycle after the last term, so it runs free otherwise.
  assign dot_sum = dot_r + DOT_W'(term_r);

  always_ff @(posedge i_clk) begin
    dot_r <= flags_r[2].first_elem ? DOT_W'(term_r) : dot_sum;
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
    if (valid_r[LAST] && flags_r[LAST].last_elem) begin
      // Saturate when the bits above the sample width are not all sign copies
      if (dist_full[DOT_W-D_SHIFT:SMP_W-1] != '0 && dist_full[DOT_W-D_SHIFT:SMP_W-1] != '1) begin
        dist_r <= dist_full[DOT_W-D_SHIFT] ? {1'b1, {(SMP_W - 1) {1'b0}}} :
                                             {1'b0, {(SMP_W - 1) {1'b1}}};
      end else begin
        dist_r <= dist_full[SMP_W-1:0];
      end
      dist_first_r <= flags_r[LAST].first_vec;
      dist_last_r  <= flags_r[LAST].last_vec;
      dist_noise_r <= flags_r[LAST].noise;
    end
  end

  // Both cross products of a square are equal, so one is formed and doubled
  assign dist_high    = dist_r[SMP_W-1:SPLIT];
  assign dist_low     = {1'b0, dist_r[SPLIT-1:0]};
  assign square_hh    = dist_high * dist_high;
  assign square_hl    = dist_high * dist_low;
  assign square_ll    = dist_r[SPLIT-1:0] * dist_r[SPLIT-1:0];
  assign square_upper = {square_hh_r, square_ll_r[LL_W-1:SPLIT]} + (HIGH_W'(square_hl_r) <<< 1);
  assign square_full  = {square_upper, square_ll_r[SPLIT-1:0]};

  // Signal vectors square to zero here, so the sum below needs no select
  always_ff @(posedge i_clk) begin
    square_hh_r <= dist_noise_r ? square_hh : '0;
    square_hl_r <= dist_noise_r ? square_hl : '0;
    square_ll_r <= dist_noise_r ? square_ll : '0;
    square_r    <= ADD_W'(square_full >>> SQ_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    part_first_r   <= dist_first_r;
    part_last_r    <= dist_last_r;
    square_first_r <= part_first_r;
    square_last_r  <= part_last_r;
  end

  // ==========================================================================
  // Sum over the noise vectors, saturating
  // ==========================================================================

  // Terms are never negative, so a sticky carry flag gives the same result
  // as saturating every step, without a select behind the add.
  assign power_sum = {1'b0, power_r} + (P_W + 1)'(square_r);

  always_ff @(posedge i_clk) begin
    if (square_valid_r) begin
      power_r      <= square_first_r ? P_W'(square_r) : power_sum[P_W-1:0];
      power_over_r <= !square_first_r && (power_over_r || power_sum[P_W]);
    end
  end

  assign o_power = power_over_r ? '1 : power_r;

  // Assertions
`ifndef SYNTHESIS
  a_whole_vectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_valid && i_first_elem && valid_r[0] |-> flags_r[0].last_elem);
  a_square_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   square_valid_r |-> !square_r[ADD_W-1]);
`endif

endmodule
