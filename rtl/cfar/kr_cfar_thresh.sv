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
    input  logic                         i_clk,
    input  cfar_type_e                   i_type,
    input  logic       [           15:0] i_scale,
    input  logic       [      SUM_W-1:0] i_sum_lag,
    input  logic       [    COUNT_W-1:0] i_count_lag,
    input  logic       [      SUM_W-1:0] i_sum_lead,
    input  logic       [    COUNT_W-1:0] i_count_lead,
    input  logic       [    ALIGN_W-1:0] i_ordered,
    input  logic       [    ALIGN_W-1:0] i_cut,
    input  logic       [POWER_EXP_W-1:0] i_exp,
    output logic                         o_pass,
    output logic       [    POWER_W-1:0] o_noise
);

  localparam int TOTAL_W = 28;
  localparam int HALF_W = TOTAL_W / 2;
  localparam int RECIP_W = 18;
  localparam int RECIP_FRAC = 17;
  localparam int PRODUCT_W = HALF_W + RECIP_W;
  localparam int NOISE_W = 24;
  localparam int SCALE_W = 16;
  localparam int SCALE_FRAC = 12;
  localparam int SCALED_W = SCALE_W + SCALE_FRAC;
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
  // Stage 1: sums and reciprocals
  // ==========================================================================

  cfar_type_e                   type_1_r;
  logic       [    SCALE_W-1:0] scale_1_r;
  logic       [    TOTAL_W-1:0] sum_a_1_r;
  logic       [    TOTAL_W-1:0] sum_b_1_r;
  logic       [    RECIP_W-1:0] recip_a_1_r;
  logic       [    RECIP_W-1:0] recip_b_1_r;
  logic                         lag_empty_1_r;
  logic                         lead_empty_1_r;
  logic       [    ALIGN_W-1:0] ordered_1_r;
  logic       [    ALIGN_W-1:0] cut_1_r;
  logic       [POWER_EXP_W-1:0] exp_1_r;
  logic       [    COUNT_W-1:0] count_total;

  assign count_total = i_count_lag + i_count_lead;

  always_ff @(posedge i_clk) begin
    type_1_r  <= i_type;
    scale_1_r <= i_scale;
    if (i_type == CFAR_CA) begin
      sum_a_1_r   <= TOTAL_W'(i_sum_lag) + TOTAL_W'(i_sum_lead);
      recip_a_1_r <= reciprocal_of(count_total);
    end else begin
      sum_a_1_r   <= TOTAL_W'(i_sum_lag);
      recip_a_1_r <= reciprocal_of(i_count_lag);
    end
    sum_b_1_r      <= TOTAL_W'(i_sum_lead);
    recip_b_1_r    <= reciprocal_of(i_count_lead);
    lag_empty_1_r  <= i_count_lag == '0;
    lead_empty_1_r <= i_count_lead == '0;
    ordered_1_r    <= i_ordered;
    cut_1_r        <= i_cut;
    exp_1_r        <= i_exp;
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================

  cfar_type_e                   type_2_r;
  logic       [    SCALE_W-1:0] scale_2_r;
  logic       [    TOTAL_W-1:0] product_a_high_2_r;
  logic       [  PRODUCT_W-1:0] product_a_low_2_r;
  logic       [    TOTAL_W-1:0] product_b_high_2_r;
  logic       [  PRODUCT_W-1:0] product_b_low_2_r;
  logic                         lag_empty_2_r;
  logic                         lead_empty_2_r;
  logic       [    ALIGN_W-1:0] ordered_2_r;
  logic       [    ALIGN_W-1:0] cut_2_r;
  logic       [POWER_EXP_W-1:0] exp_2_r;

  always_ff @(posedge i_clk) begin
    type_2_r           <= type_1_r;
    scale_2_r          <= scale_1_r;
    product_a_high_2_r <= TOTAL_W'(sum_a_1_r[TOTAL_W-1:HALF_W] * recip_a_1_r);
    product_a_low_2_r  <= sum_a_1_r[HALF_W-1:0] * recip_a_1_r;
    product_b_high_2_r <= TOTAL_W'(sum_b_1_r[TOTAL_W-1:HALF_W] * recip_b_1_r);
    product_b_low_2_r  <= sum_b_1_r[HALF_W-1:0] * recip_b_1_r;
    lag_empty_2_r      <= lag_empty_1_r;
    lead_empty_2_r     <= lead_empty_1_r;
    ordered_2_r        <= ordered_1_r;
    cut_2_r            <= cut_1_r;
    exp_2_r            <= exp_1_r;
  end

  // ==========================================================================
  // Stage 3: averages
  // ==========================================================================

  // The true sum of the two parts is below 2^27, so a 28-bit add is exact
  logic       [    TOTAL_W-1:0] average_a_sum;
  logic       [    TOTAL_W-1:0] average_b_sum;
  cfar_type_e                   type_3_r;
  logic       [    SCALE_W-1:0] scale_3_r;
  logic       [    NOISE_W-1:0] average_a_3_r;
  logic       [    NOISE_W-1:0] average_b_3_r;
  logic                         lag_empty_3_r;
  logic                         lead_empty_3_r;
  logic       [    ALIGN_W-1:0] ordered_3_r;
  logic       [    ALIGN_W-1:0] cut_3_r;
  logic       [POWER_EXP_W-1:0] exp_3_r;

  assign average_a_sum = TOTAL_W'(product_a_high_2_r) + TOTAL_W'(product_a_low_2_r >> HALF_W);
  assign average_b_sum = TOTAL_W'(product_b_high_2_r) + TOTAL_W'(product_b_low_2_r >> HALF_W);

  always_ff @(posedge i_clk) begin
    type_3_r       <= type_2_r;
    scale_3_r      <= scale_2_r;
    average_a_3_r  <= NOISE_W'(average_a_sum >> (RECIP_FRAC - HALF_W));
    average_b_3_r  <= NOISE_W'(average_b_sum >> (RECIP_FRAC - HALF_W));
    lag_empty_3_r  <= lag_empty_2_r;
    lead_empty_3_r <= lead_empty_2_r;
    ordered_3_r    <= ordered_2_r;
    cut_3_r        <= cut_2_r;
    exp_3_r        <= exp_2_r;
  end

  // ==========================================================================
  // Stage 4: noise estimate
  // ==========================================================================

  logic [    NOISE_W-1:0] noise_nxt;
  logic [    NOISE_W-1:0] noise_4_r;
  logic [    SCALE_W-1:0] scale_4_r;
  logic [    ALIGN_W-1:0] cut_4_r;
  logic [POWER_EXP_W-1:0] exp_4_r;

  always_comb begin
    unique case (type_3_r)
      CFAR_CA: noise_nxt = average_a_3_r;
      CFAR_GO: begin
        if (lag_empty_3_r) noise_nxt = average_b_3_r;
        else if (lead_empty_3_r) noise_nxt = average_a_3_r;
        else if (average_a_3_r > average_b_3_r) noise_nxt = average_a_3_r;
        else noise_nxt = average_b_3_r;
      end
      CFAR_SO: begin
        if (lag_empty_3_r) noise_nxt = average_b_3_r;
        else if (lead_empty_3_r) noise_nxt = average_a_3_r;
        else if (average_a_3_r < average_b_3_r) noise_nxt = average_a_3_r;
        else noise_nxt = average_b_3_r;
      end
      default: noise_nxt = NOISE_W'(ordered_3_r);
    endcase
  end

  always_ff @(posedge i_clk) begin
    noise_4_r <= noise_nxt;
    cut_4_r   <= cut_3_r;
    scale_4_r <= scale_3_r;
    exp_4_r   <= exp_3_r;
  end

  // ==========================================================================
  // Stage 5: scale products and noise length
  // ==========================================================================

  logic [  LENGTH_W-1:0] noise_length;
  logic [  SCALED_W-1:0] scaled_high_5_r;
  logic [  SCALED_W-1:0] scaled_low_5_r;
  logic [   NOISE_W-1:0] noise_5_r;
  logic [EXP_SUM_W-1:0] exp_sum_5_r;
  logic [ LENGTH_W-1:0] length_5_r;
  logic [POWER_EXP_W-1:0] exp_5_r;
  logic [   ALIGN_W-1:0] cut_5_r;

  // Leading one as a one-hot code, then an OR tree of the bit positions
  localparam int LENGTH_LEAVES = 32;

  logic [ NOISE_W-1:0] noise_above;
  logic [LENGTH_W-1:0] length_node [2*LENGTH_LEAVES];

  always_comb begin
    for (int i = 0; i < NOISE_W; i++) noise_above[i] = (noise_4_r >> i) != '0;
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
    scaled_high_5_r <= scale_4_r * noise_4_r[NOISE_W-1:SCALE_FRAC];
    scaled_low_5_r  <= scale_4_r * noise_4_r[SCALE_FRAC-1:0];
    noise_5_r       <= noise_4_r;
    exp_sum_5_r     <= EXP_SUM_W'(exp_4_r) + EXP_SUM_W'(noise_length);
    length_5_r      <= noise_length;
    exp_5_r         <= exp_4_r;
    cut_5_r         <= cut_4_r;
  end

  // ==========================================================================
  // Stage 6: threshold and noise word
  // ==========================================================================

  localparam int NORMAL_EXP = POWER_MANT_W - ALIGN_W;
  localparam int DENORMAL_SUM = ALIGN_W;

  logic [SCALED_W-1:0] threshold_6_r;
  logic [ALIGN_W-1:0] cut_6_r;
  logic [POWER_W-1:0] noise_word_nxt;
  logic [POWER_W-1:0] noise_word_6_r;
  logic [EXP_SUM_W-1:0] normal_exp;
  logic [POWER_MANT_W-1:0] noise_mant;

  assign normal_exp = exp_sum_5_r - EXP_SUM_W'(DENORMAL_SUM);
  assign noise_mant = POWER_MANT_W'(noise_5_r);

  always_comb begin
    if (noise_5_r == '0) begin
      noise_word_nxt = '0;
    end else if (exp_sum_5_r < EXP_SUM_W'(DENORMAL_SUM)) begin
      noise_word_nxt = {POWER_EXP_W'(0), noise_mant << (exp_5_r + POWER_EXP_W'(NORMAL_EXP))};
    end else if (normal_exp > EXP_SUM_W'(EXP_MAX)) begin
      noise_word_nxt = '1;
    end else begin
      noise_word_nxt = {
        normal_exp[POWER_EXP_W-1:0], noise_mant << (LENGTH_W'(POWER_MANT_W) - length_5_r)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    threshold_6_r  <= scaled_high_5_r + (scaled_low_5_r >> SCALE_FRAC);
    cut_6_r        <= cut_5_r;
    noise_word_6_r <= noise_word_nxt;
  end

  // ==========================================================================
  // Stage 7: decision
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    o_pass  <= SCALED_W'(cut_6_r) > threshold_6_r;
    o_noise <= noise_word_6_r;
  end

endmodule
