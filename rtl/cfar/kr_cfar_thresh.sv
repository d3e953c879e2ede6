// ============================================================================
// kr_cfar_thresh.sv : CFAR noise estimate, threshold and noise word
// ============================================================================

module kr_cfar_thresh
  import kr_pkg::*;
#(
    parameter int ALIGN_W = 23,
    parameter int SUM_W   = 27,
    parameter int COUNT_W = 6
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  cfar_type_e                    i_type,
    input  logic       [CFAR_SCALE_W-1:0] i_scale,
    input  logic       [       SUM_W-1:0] i_sum_lag,
    input  logic       [     COUNT_W-1:0] i_count_lag,
    input  logic       [       SUM_W-1:0] i_sum_lead,
    input  logic       [     COUNT_W-1:0] i_count_lead,
    input  logic       [     ALIGN_W-1:0] i_ordered,
    input  logic       [     ALIGN_W-1:0] i_cut,
    input  logic       [ POWER_EXP_W-1:0] i_exp,
    output logic                          o_pass,
    output logic       [     POWER_W-1:0] o_noise
);

  localparam int TOTAL_W = 28;
  localparam int HALF_W = TOTAL_W / 2;
  localparam int RECIP_W = 18;
  localparam int RECIP_FRAC = 17;
  localparam int RECIP_HALF = RECIP_W / 2;
  localparam int PART_W = HALF_W + RECIP_W - RECIP_HALF;
  localparam int LOW_W = HALF_W + RECIP_W - RECIP_HALF + 1;
  localparam int NOISE_W = 24;
  localparam int SCALE_W = 16;
  localparam int SCALE_FRAC = 12;
  localparam int SCALED_W = SCALE_W + SCALE_FRAC;
  localparam int SCALE_HALF = SCALE_W / 2;
  localparam int SCALE_PART_W = SCALE_HALF + NOISE_W - SCALE_FRAC;
  localparam int LENGTH_W = 5;
  localparam int EXP_SUM_W = POWER_EXP_W + 1;
  localparam int EXP_MAX = (1 << POWER_EXP_W) - 1;

  function automatic logic [RECIP_W-1:0] reciprocal_of(input logic [COUNT_W-1:0] count);
    logic [RECIP_W-1:0] reciprocal;
    case (count)
      COUNT_W'(1): reciprocal = RECIP_W'(131072);
      COUNT_W'(2): reciprocal = RECIP_W'(65536);
      COUNT_W'(3): reciprocal = RECIP_W'(43691);
      COUNT_W'(4): reciprocal = RECIP_W'(32768);
      COUNT_W'(5): reciprocal = RECIP_W'(26215);
      COUNT_W'(6): reciprocal = RECIP_W'(21846);
      COUNT_W'(7): reciprocal = RECIP_W'(18725);
      COUNT_W'(8): reciprocal = RECIP_W'(16384);
      COUNT_W'(9): reciprocal = RECIP_W'(14564);
      COUNT_W'(10): reciprocal = RECIP_W'(13108);
      COUNT_W'(11): reciprocal = RECIP_W'(11916);
      COUNT_W'(12): reciprocal = RECIP_W'(10923);
      COUNT_W'(13): reciprocal = RECIP_W'(10083);
      COUNT_W'(14): reciprocal = RECIP_W'(9363);
      COUNT_W'(15): reciprocal = RECIP_W'(8739);
      COUNT_W'(16): reciprocal = RECIP_W'(8192);
      COUNT_W'(17): reciprocal = RECIP_W'(7711);
      COUNT_W'(18): reciprocal = RECIP_W'(7282);
      COUNT_W'(19): reciprocal = RECIP_W'(6899);
      COUNT_W'(20): reciprocal = RECIP_W'(6554);
      COUNT_W'(21): reciprocal = RECIP_W'(6242);
      COUNT_W'(22): reciprocal = RECIP_W'(5958);
      COUNT_W'(23): reciprocal = RECIP_W'(5699);
      COUNT_W'(24): reciprocal = RECIP_W'(5462);
      COUNT_W'(25): reciprocal = RECIP_W'(5243);
      COUNT_W'(26): reciprocal = RECIP_W'(5042);
      COUNT_W'(27): reciprocal = RECIP_W'(4855);
      COUNT_W'(28): reciprocal = RECIP_W'(4682);
      COUNT_W'(29): reciprocal = RECIP_W'(4520);
      COUNT_W'(30): reciprocal = RECIP_W'(4370);
      COUNT_W'(31): reciprocal = RECIP_W'(4229);
      COUNT_W'(32): reciprocal = RECIP_W'(4096);
      default: reciprocal = '0;
    endcase
    return reciprocal;
  endfunction

  // ==========================================================================
  // Stage 0: inputs
  // ==========================================================================

  // The inputs are registered as they come from the test select, so that the
  // select and its fanout stay out of the sum
  logic                          valid_0_r;
  cfar_type_e                    type_0_r;
  logic       [CFAR_SCALE_W-1:0] scale_0_r;
  logic       [       SUM_W-1:0] sum_lag_0_r;
  logic       [     COUNT_W-1:0] count_lag_0_r;
  logic       [       SUM_W-1:0] sum_lead_0_r;
  logic       [     COUNT_W-1:0] count_lead_0_r;
  logic       [     ALIGN_W-1:0] ordered_0_r;
  logic       [     ALIGN_W-1:0] cut_0_r;
  logic       [ POWER_EXP_W-1:0] exp_0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_0_r <= 1'b0;
    else valid_0_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    type_0_r       <= i_type;
    scale_0_r      <= i_scale;
    sum_lag_0_r    <= i_sum_lag;
    count_lag_0_r  <= i_count_lag;
    sum_lead_0_r   <= i_sum_lead;
    count_lead_0_r <= i_count_lead;
    ordered_0_r    <= i_ordered;
    cut_0_r        <= i_cut;
    exp_0_r        <= i_exp;
  end

  // ==========================================================================
  // Stage 1: sums and reciprocals
  // ==========================================================================

  // One average unit serves both sides. A test takes it for its lag or total
  // average on entry and for its lead average two cycles later, and the two
  // tests of a step enter on consecutive cycles, so the unit is never asked
  // twice in one cycle.
  localparam int LEAD_WAIT = 2;

  typedef struct packed {
    cfar_type_e             cfar_type;
    logic [SCALE_W-1:0]     scale;
    logic                   lag_empty;
    logic                   lead_empty;
    logic [ALIGN_W-1:0]     ordered;
    logic [ALIGN_W-1:0]     cut;
    logic [POWER_EXP_W-1:0] exp;
  } side_t;

  logic  [LEAD_WAIT-1:0]              lead_due_r;
  logic  [LEAD_WAIT-1:0][TOTAL_W-1:0] lead_sum_r;
  logic  [LEAD_WAIT-1:0][RECIP_W-1:0] lead_recip_r;
  logic  [  TOTAL_W-1:0]              sum_1_r;
  logic  [  RECIP_W-1:0]              recip_1_r;
  logic  [  COUNT_W-1:0]              count_total;
  side_t                              side_1_r;

  assign count_total = count_lag_0_r + count_lead_0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lead_due_r <= '0;
    else lead_due_r <= {lead_due_r[LEAD_WAIT-2:0], valid_0_r};
  end

  always_ff @(posedge i_clk) begin
    lead_sum_r   <= {lead_sum_r[LEAD_WAIT-2:0], TOTAL_W'(sum_lead_0_r)};
    lead_recip_r <= {lead_recip_r[LEAD_WAIT-2:0], reciprocal_of(count_lead_0_r)};
    if (lead_due_r[LEAD_WAIT-1]) begin
      sum_1_r   <= lead_sum_r[LEAD_WAIT-1];
      recip_1_r <= lead_recip_r[LEAD_WAIT-1];
    end else if (type_0_r == CFAR_CA) begin
      sum_1_r   <= TOTAL_W'(sum_lag_0_r) + TOTAL_W'(sum_lead_0_r);
      recip_1_r <= reciprocal_of(count_total);
    end else begin
      sum_1_r   <= TOTAL_W'(sum_lag_0_r);
      recip_1_r <= reciprocal_of(count_lag_0_r);
    end
    side_1_r <= '{
        cfar_type: type_0_r,
        scale: scale_0_r,
        lag_empty: count_lag_0_r == '0,
        lead_empty: count_lead_0_r == '0,
        ordered: ordered_0_r,
        cut: cut_0_r,
        exp: exp_0_r
    };
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================

  // Each half of the sum is multiplied by each half of the reciprocal
  logic  [PART_W-1:0] part_high_high_2_r;
  logic  [PART_W-1:0] part_high_low_2_r;
  logic  [PART_W-1:0] part_low_high_2_r;
  logic  [PART_W-1:0] part_low_low_2_r;
  side_t              side_2_r;

  always_ff @(posedge i_clk) begin
    part_high_high_2_r <= sum_1_r[TOTAL_W-1:HALF_W] * recip_1_r[RECIP_W-1:RECIP_HALF];
    part_high_low_2_r  <= sum_1_r[TOTAL_W-1:HALF_W] * recip_1_r[RECIP_HALF-1:0];
    part_low_high_2_r  <= sum_1_r[HALF_W-1:0] * recip_1_r[RECIP_W-1:RECIP_HALF];
    part_low_low_2_r   <= sum_1_r[HALF_W-1:0] * recip_1_r[RECIP_HALF-1:0];
    side_2_r           <= side_1_r;
  end

  // ==========================================================================
  // Stage 3: products
  // ==========================================================================

  // Only the low product's bits from HALF_W up are used, so its lowest
  // RECIP_HALF bits are dropped before the add
  logic  [TOTAL_W-1:0] product_high_3_r;
  logic  [  LOW_W-1:0] product_low_3_r;
  side_t               side_3_r;

  always_ff @(posedge i_clk) begin
    product_high_3_r <= (TOTAL_W'(part_high_high_2_r) << RECIP_HALF) + TOTAL_W'(part_high_low_2_r);
    product_low_3_r  <= LOW_W'(part_low_high_2_r) + LOW_W'(part_low_low_2_r >> RECIP_HALF);
    side_3_r         <= side_2_r;
  end

  // ==========================================================================
  // Stage 4: averages
  // ==========================================================================

  // The true sum of the two parts is below 2^27, so a 28-bit add is exact.
  // The first average of a test waits for its lead average.
  logic       [    TOTAL_W-1:0]              average_sum;
  logic       [    NOISE_W-1:0]              average_4_r;
  logic       [  LEAD_WAIT-1:0][NOISE_W-1:0] first_average_r;
  side_t      [    LEAD_WAIT:0]              side_4_r;
  cfar_type_e                                type_4;
  logic       [    SCALE_W-1:0]              scale_4;
  logic       [    NOISE_W-1:0]              average_a_4;
  logic       [    NOISE_W-1:0]              average_b_4;
  logic                                      lag_empty_4;
  logic                                      lead_empty_4;
  logic       [    ALIGN_W-1:0]              ordered_4;
  logic       [    ALIGN_W-1:0]              cut_4;
  logic       [POWER_EXP_W-1:0]              exp_4;

  assign average_sum = product_high_3_r + TOTAL_W'(product_low_3_r >> (HALF_W - RECIP_HALF));

  always_ff @(posedge i_clk) begin
    average_4_r     <= NOISE_W'(average_sum >> (RECIP_FRAC - HALF_W));
    first_average_r <= {first_average_r[LEAD_WAIT-2:0], average_4_r};
    side_4_r        <= {side_4_r[LEAD_WAIT-1:0], side_3_r};
  end

  assign type_4       = side_4_r[LEAD_WAIT].cfar_type;
  assign scale_4      = side_4_r[LEAD_WAIT].scale;
  assign average_a_4  = first_average_r[LEAD_WAIT-1];
  assign average_b_4  = average_4_r;
  assign lag_empty_4  = side_4_r[LEAD_WAIT].lag_empty;
  assign lead_empty_4 = side_4_r[LEAD_WAIT].lead_empty;
  assign ordered_4    = side_4_r[LEAD_WAIT].ordered;
  assign cut_4        = side_4_r[LEAD_WAIT].cut;
  assign exp_4        = side_4_r[LEAD_WAIT].exp;

  // ==========================================================================
  // Stage 5: noise estimate
  // ==========================================================================

  logic [    NOISE_W-1:0] noise_nxt;
  logic [    NOISE_W-1:0] noise_5_r;
  logic [    SCALE_W-1:0] scale_5_r;
  logic [    ALIGN_W-1:0] cut_5_r;
  logic [POWER_EXP_W-1:0] exp_5_r;

  always_comb begin
    unique case (type_4)
      CFAR_CA: noise_nxt = average_a_4;
      CFAR_GO: begin
        if (lag_empty_4) noise_nxt = average_b_4;
        else if (lead_empty_4) noise_nxt = average_a_4;
        else if (average_a_4 > average_b_4) noise_nxt = average_a_4;
        else noise_nxt = average_b_4;
      end
      CFAR_SO: begin
        if (lag_empty_4) noise_nxt = average_b_4;
        else if (lead_empty_4) noise_nxt = average_a_4;
        else if (average_a_4 < average_b_4) noise_nxt = average_a_4;
        else noise_nxt = average_b_4;
      end
      default: noise_nxt = NOISE_W'(ordered_4);
    endcase
  end

  always_ff @(posedge i_clk) begin
    noise_5_r <= noise_nxt;
    cut_5_r   <= cut_4;
    scale_5_r <= scale_4;
    exp_5_r   <= exp_4;
  end

  // ==========================================================================
  // Stage 6: scale partial products and noise length
  // ==========================================================================

  // Each byte of the scale factor is multiplied by each half of the noise
  logic [    LENGTH_W-1:0] noise_length;
  logic [SCALE_PART_W-1:0] scaled_high_high_6_r;
  logic [SCALE_PART_W-1:0] scaled_low_high_6_r;
  logic [SCALE_PART_W-1:0] scaled_high_low_6_r;
  logic [SCALE_PART_W-1:0] scaled_low_low_6_r;
  logic [     NOISE_W-1:0] noise_6_r;
  logic [   EXP_SUM_W-1:0] exp_sum_6_r;
  logic [    LENGTH_W-1:0] length_6_r;
  logic [ POWER_EXP_W-1:0] exp_6_r;
  logic [     ALIGN_W-1:0] cut_6_r;

  // Leading one as a one-hot code, then an OR tree of the bit positions
  localparam int LENGTH_LEAVES = 32;

  logic [ NOISE_W-1:0] noise_above;
  logic [LENGTH_W-1:0] length_node [2*LENGTH_LEAVES];

  always_comb begin
    for (int i = 0; i < NOISE_W; i++) noise_above[i] = (noise_5_r >> i) != '0;
    length_node[0] = '0;
    for (int i = 0; i < LENGTH_LEAVES; i++) begin
      if (i < NOISE_W - 1) begin
        length_node[LENGTH_LEAVES+i] = (noise_above[i] && !noise_above[i+1]) ?
            LENGTH_W'(i + 1) : '0;
      end else if (i == NOISE_W - 1) begin
        length_node[LENGTH_LEAVES+i] = noise_above[i] ? LENGTH_W'(i + 1) : '0;
      end else begin
        length_node[LENGTH_LEAVES+i] = '0;
      end
    end
    for (int i = LENGTH_LEAVES - 1; i >= 1; i--) begin
      length_node[i] = length_node[2*i] | length_node[2*i+1];
    end
    noise_length = length_node[1];
  end

  always_ff @(posedge i_clk) begin
    scaled_high_high_6_r <= scale_5_r[SCALE_W-1:SCALE_HALF] * noise_5_r[NOISE_W-1:SCALE_FRAC];
    scaled_low_high_6_r  <= scale_5_r[SCALE_HALF-1:0] * noise_5_r[NOISE_W-1:SCALE_FRAC];
    scaled_high_low_6_r  <= scale_5_r[SCALE_W-1:SCALE_HALF] * noise_5_r[SCALE_FRAC-1:0];
    scaled_low_low_6_r   <= scale_5_r[SCALE_HALF-1:0] * noise_5_r[SCALE_FRAC-1:0];
    noise_6_r            <= noise_5_r;
    exp_sum_6_r          <= EXP_SUM_W'(exp_5_r) + EXP_SUM_W'(noise_length);
    length_6_r           <= noise_length;
    exp_6_r              <= exp_5_r;
    cut_6_r              <= cut_5_r;
  end

  // ==========================================================================
  // Stage 7: scale products and noise word
  // ==========================================================================

  localparam int NORMAL_EXP = POWER_MANT_W - ALIGN_W;
  localparam int DENORMAL_SUM = ALIGN_W;

  logic [    SCALED_W-1:0] scaled_high_7_r;
  logic [    SCALED_W-1:0] scaled_low_7_r;
  logic [     ALIGN_W-1:0] cut_7_r;
  logic [     POWER_W-1:0] noise_word_nxt;
  logic [     POWER_W-1:0] noise_word_7_r;
  logic [   EXP_SUM_W-1:0] normal_exp;
  logic [POWER_MANT_W-1:0] noise_mant;

  assign normal_exp = exp_sum_6_r - EXP_SUM_W'(DENORMAL_SUM);
  assign noise_mant = POWER_MANT_W'(noise_6_r);

  always_comb begin
    if (noise_6_r == '0) begin
      noise_word_nxt = '0;
    end else if (exp_sum_6_r < EXP_SUM_W'(DENORMAL_SUM)) begin
      noise_word_nxt = {POWER_EXP_W'(0), noise_mant << (exp_6_r + POWER_EXP_W'(NORMAL_EXP))};
    end else if (normal_exp > EXP_SUM_W'(EXP_MAX)) begin
      noise_word_nxt = '1;
    end else begin
      noise_word_nxt = {
        normal_exp[POWER_EXP_W-1:0], noise_mant << (LENGTH_W'(POWER_MANT_W) - length_6_r)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    scaled_high_7_r <= (SCALED_W'(scaled_high_high_6_r) << SCALE_HALF) + SCALED_W'(scaled_low_high_6_r);
    scaled_low_7_r  <= (SCALED_W'(scaled_high_low_6_r) << SCALE_HALF) + SCALED_W'(scaled_low_low_6_r);
    cut_7_r <= cut_6_r;
    noise_word_7_r <= noise_word_nxt;
  end

  // ==========================================================================
  // Stage 8: threshold
  // ==========================================================================

  logic [SCALED_W-1:0] threshold_8_r;
  logic [ ALIGN_W-1:0] cut_8_r;
  logic [ POWER_W-1:0] noise_word_8_r;

  always_ff @(posedge i_clk) begin
    threshold_8_r  <= scaled_high_7_r + (scaled_low_7_r >> SCALE_FRAC);
    cut_8_r        <= cut_7_r;
    noise_word_8_r <= noise_word_7_r;
  end

  // ==========================================================================
  // Stage 9: decision
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    o_pass  <= SCALED_W'(cut_8_r) > threshold_8_r;
    o_noise <= noise_word_8_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_average_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_0_r && lead_due_r[LEAD_WAIT-1]));
`endif

endmodule
