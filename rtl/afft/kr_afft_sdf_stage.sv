// ============================================================================
// kr_afft_sdf_stage.sv : one radix-2 single-delay-feedback stage
// ============================================================================

module kr_afft_sdf_stage
  import kr_afft_pkg::*;
#(
    parameter int SPAN_LOG2 = 0,
    parameter int USER_W    = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_restart,
    input  logic                     i_en,
    input  logic                     i_active,
    input  logic                     i_valid,
    input  logic        [USER_W-1:0] i_user,
    input  logic signed [ SMP_W-1:0] i_re,
    input  logic signed [ SMP_W-1:0] i_im,
    output logic                     o_valid,
    output logic        [USER_W-1:0] o_user,
    output logic signed [ SMP_W-1:0] o_re,
    output logic signed [ SMP_W-1:0] o_im
);

  localparam int SPAN = 2 ** SPAN_LOG2;
  localparam int DATA_W = SMP_W;
  localparam int WIDE_W = SMP_W + 1;
  localparam int CMUL_LATENCY = 5;
  localparam int REGFILE_MIN_SPAN = 8;
  localparam int ROTATE_SPAN_LOG2_MAX = 1;
  localparam int EIGHTH_SPAN_LOG2 = 2;
  localparam int TWIDDLE_SHIFT = 16;

  // round(2^16 cos(pi/4)), entry 16 of the twiddle table
  localparam logic [TWIDDLE_SHIFT-1:0] COS_EIGHTH = TWIDDLE_SHIFT'(46341);
  localparam int FLOP_LINE_MAX_BITS = 4096;
  localparam int ENTRY_W = 1 + USER_W + 2 * WIDE_W;

  typedef struct packed {
    logic                     valid;
    logic [USER_W-1:0]        user;
    logic signed [WIDE_W-1:0] re;
    logic signed [WIDE_W-1:0] im;
  } entry_t;

  // ==========================================================================
  // Block phase
  // ==========================================================================

  logic               started_r;
  logic               first_block_r;
  logic [SPAN_LOG2:0] count_r;
  logic               step;
  logic               fill;
  logic [SPAN_LOG2:0] phase;

  assign step  = i_en && i_active && (started_r || i_valid);
  assign phase = started_r ? count_r : '0;
  assign fill  = (phase < (SPAN_LOG2 + 1)'(SPAN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      started_r     <= 1'b0;
      first_block_r <= 1'b1;
      count_r       <= '0;
    end else if (step) begin
      started_r <= 1'b1;
      count_r   <= phase + 1'b1;
      if (phase == (SPAN_LOG2 + 1)'(2 * SPAN - 1)) first_block_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Delay line
  // ==========================================================================

  entry_t head;
  entry_t push;
  entry_t input_entry;

  assign input_entry = '{valid: i_valid, user: i_user, re: WIDE_W'(i_re), im: WIDE_W'(i_im)};

  if (SPAN == 1) begin : g_delay_reg
    entry_t hold_r;
    always_ff @(posedge i_clk) begin
      if (step) hold_r <= push;
    end
    assign head = hold_r;
  end else begin : g_delay_ram
    // The RAM reads one step ahead, so its output is the head at the next step
    logic [SPAN_LOG2-1:0] pointer_r;
    logic [  ENTRY_W-1:0] read_data;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart) begin
        pointer_r <= '0;
      end else if (step) begin
        pointer_r <= pointer_r + 1'b1;
      end
    end

    // Lines of eight words and more go on a register file, which is smaller
    // than their flops and read multiplexer
    kr_ram_1r1w #(
        .DEPTH        (SPAN),
        .WIDTH        (ENTRY_W),
        .FLOP_MAX_BITS((SPAN >= REGFILE_MIN_SPAN) ? 0 : FLOP_LINE_MAX_BITS)
    ) u_delay (
        .i_clk    (i_clk),
        .i_wr_en  (step),
        .i_wr_addr(pointer_r),
        .i_wr_data(push),
        .i_rd_en  (step),
        .i_rd_addr(pointer_r + 1'b1),
        .o_rd_data(read_data)
    );

    assign head = read_data;
  end

  // ==========================================================================
  // Butterfly
  // ==========================================================================

  entry_t butterfly;
  logic [TWIDDLE_INDEX_W-1:0] twiddle_index;

  always_comb begin
    if (fill) begin
      push            = input_entry;
      butterfly       = head;
      butterfly.valid = head.valid && !first_block_r;
      twiddle_index   = TWIDDLE_INDEX_W'({phase, TWIDDLE_INDEX_W'(0)} >> SPAN_LOG2);
    end else begin
      // The sum leaves now and the difference later, so each keeps the side
      // band of the sample that holds its place in the output order.
      push            = input_entry;
      push.re         = head.re - input_entry.re;
      push.im         = head.im - input_entry.im;
      butterfly       = head;
      butterfly.valid = input_entry.valid;
      butterfly.re    = head.re + input_entry.re;
      butterfly.im    = head.im + input_entry.im;
      twiddle_index   = '0;
    end
    if (!step) butterfly.valid = 1'b0;
  end

  entry_t sum_r;
  logic   sum_valid_r;
  logic   unused_sum_valid;

  assign unused_sum_valid = sum_r.valid;
  logic [TWIDDLE_INDEX_W-1:0] sum_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      sum_valid_r <= 1'b0;
    end else if (i_en) begin
      sum_valid_r <= butterfly.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sum_r       <= butterfly;
      sum_index_r <= twiddle_index;
    end
  end

  // ==========================================================================
  // Halving and twiddle
  // ==========================================================================

  function automatic logic signed [DATA_W-1:0] halve(input logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] floor_half;
    logic signed [WIDE_W-1:0] rounded;
    floor_half = value >>> 1;
    rounded = floor_half + $signed({{(WIDE_W - 1) {1'b0}}, value[0] && value[1]});
    if (rounded > WIDE_W'((1 << (DATA_W - 1)) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    return rounded[DATA_W-1:0];
  endfunction

  function automatic logic signed [DATA_W-1:0] negate(input logic signed [DATA_W-1:0] value);
    if (value == {1'b1, {(DATA_W - 1) {1'b0}}}) return {1'b0, {(DATA_W - 1) {1'b1}}};
    return -value;
  endfunction

  logic signed [DATA_W-1:0] half_re_r;
  logic signed [DATA_W-1:0] half_im_r;
  logic signed [DATA_W-1:0] product_re;
  logic signed [DATA_W-1:0] product_im;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      half_re_r <= halve(sum_r.re);
      half_im_r <= halve(sum_r.im);
    end
  end

  // The last two stages only use the twiddles 1 and -j, which a swap and a
  // saturating negate give exactly as the multiply would, so they have none
  if (SPAN_LOG2 > EIGHTH_SPAN_LOG2) begin : g_multiply
    logic signed [DATA_W-1:0] twiddle_re;
    logic signed [DATA_W-1:0] twiddle_im;
    logic signed [DATA_W-1:0] twiddle_re_r;
    logic signed [DATA_W-1:0] twiddle_im_r;

    kr_afft_twiddle u_twiddle (
        .i_index(sum_index_r),
        .o_re   (twiddle_re),
        .o_im   (twiddle_im)
    );

    // Looked up beside the halving, so the table is off the multiply path
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        twiddle_re_r <= twiddle_re;
        twiddle_im_r <= twiddle_im;
      end
    end

    kr_cmul #(
        .A_W  (DATA_W),
        .B_W  (DATA_W),
        .SHIFT(TWIDDLE_SHIFT),
        .OUT_W(DATA_W)
    ) u_twiddle_mul (
        .i_clk (i_clk),
        .i_en  (i_en),
        .i_a_re(half_re_r),
        .i_a_im(half_im_r),
        .i_b_re(twiddle_re_r),
        .i_b_im(twiddle_im_r),
        .o_re  (product_re),
        .o_im  (product_im)
    );
  end else if (SPAN_LOG2 == EIGHTH_SPAN_LOG2) begin : g_eighth
    // The span-4 stage uses the twiddles 1, (C, -C), -j and (-C, -C) only.
    // Each product component is then one input sum scaled by C or 2^16,
    // exact before the same rounding and saturation as the multiply. C is
    // 0xB0 2^8 + 5 (2^8 + 1), so the scale is formed from the partial
    // products by 0xB0 and by 5, each a sum of at most three shifted terms,
    // and completed in the next stage.
    localparam int SUM_W = DATA_W + 1;
    localparam int EXACT_W = SUM_W + TWIDDLE_SHIFT + 1;
    localparam int FLOOR_W = EXACT_W - TWIDDLE_SHIFT;
    localparam int QUARTER_W = 2;
    localparam int SCALE_SPLIT = 8;
    localparam int PART_HI_W = EXACT_W - SCALE_SPLIT;
    localparam int PART_LO_W = SUM_W + SCALE_SPLIT;
    localparam logic [SCALE_SPLIT-1:0] COS_LOW = COS_EIGHTH[SCALE_SPLIT-1:0];
    localparam logic [SCALE_SPLIT:0] COS_HIGH = (SCALE_SPLIT + 1)'((COS_EIGHTH >> SCALE_SPLIT) - COS_LOW);

    logic        [QUARTER_W-1:0] quarter_r;
    logic signed [    SUM_W-1:0] term_re_r;
    logic signed [    SUM_W-1:0] term_im_r;
    logic                        scaled_r;
    logic signed [PART_HI_W-1:0] part_re_hi_r;
    logic signed [PART_HI_W-1:0] part_im_hi_r;
    logic signed [PART_LO_W-1:0] part_re_lo_r;
    logic signed [PART_LO_W-1:0] part_im_lo_r;
    logic signed [  EXACT_W-1:0] exact_re_r;
    logic signed [  EXACT_W-1:0] exact_im_r;
    logic signed [  FLOOR_W-1:0] floor_re_r;
    logic signed [  FLOOR_W-1:0] floor_im_r;
    logic                        up_re_r;
    logic                        up_im_r;
    logic signed [   DATA_W-1:0] eighth_re_r;
    logic signed [   DATA_W-1:0] eighth_im_r;
    logic                        unused_index;

    assign unused_index = ^sum_index_r[TWIDDLE_INDEX_W-QUARTER_W-1:0];

    function automatic logic signed [PART_HI_W-1:0] scale_high(input logic signed [SUM_W-1:0] term,
                                                               input logic cosine);
      if (cosine) return PART_HI_W'(term) * $signed({1'b0, COS_HIGH});
      return PART_HI_W'(term) <<< (TWIDDLE_SHIFT - SCALE_SPLIT);
    endfunction

    function automatic logic signed [PART_LO_W-1:0] scale_low(input logic signed [SUM_W-1:0] term,
                                                              input logic cosine);
      if (cosine) return PART_LO_W'(term) * $signed({1'b0, COS_LOW});
      return '0;
    endfunction

    function automatic logic round_up(input logic signed [EXACT_W-1:0] exact);
      return exact[TWIDDLE_SHIFT-1] && ((exact[TWIDDLE_SHIFT-2:0] != '0) || exact[TWIDDLE_SHIFT]);
    endfunction

    function automatic logic signed [DATA_W-1:0] saturate(input logic signed [FLOOR_W:0] value);
      if (value > (FLOOR_W + 1)'((1 << (DATA_W - 1)) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
      if (value < -(FLOOR_W + 1)'(1 << (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
      return value[DATA_W-1:0];
    endfunction

    always_ff @(posedge i_clk) begin
      if (i_en) quarter_r <= sum_index_r[TWIDDLE_INDEX_W-1-:QUARTER_W];
    end

    // Input terms
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        case (quarter_r)
          QUARTER_W'(0): begin
            term_re_r <= SUM_W'(half_re_r);
            term_im_r <= SUM_W'(half_im_r);
            scaled_r  <= 1'b0;
          end
          QUARTER_W'(1): begin
            term_re_r <= SUM_W'(half_re_r) + SUM_W'(half_im_r);
            term_im_r <= SUM_W'(half_im_r) - SUM_W'(half_re_r);
            scaled_r  <= 1'b1;
          end
          QUARTER_W'(2): begin
            term_re_r <= SUM_W'(half_im_r);
            term_im_r <= -SUM_W'(half_re_r);
            scaled_r  <= 1'b0;
          end
          default: begin
            term_re_r <= SUM_W'(half_im_r) - SUM_W'(half_re_r);
            term_im_r <= -(SUM_W'(half_re_r) + SUM_W'(half_im_r));
            scaled_r  <= 1'b1;
          end
        endcase
      end
    end

    // Partial products, scale, round, saturate
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        part_re_hi_r <= scale_high(term_re_r, scaled_r);
        part_im_hi_r <= scale_high(term_im_r, scaled_r);
        part_re_lo_r <= scale_low(term_re_r, scaled_r);
        part_im_lo_r <= scale_low(term_im_r, scaled_r);
        exact_re_r <= {
          part_re_hi_r + PART_HI_W'(part_re_lo_r) + PART_HI_W'(part_re_lo_r >>> SCALE_SPLIT),
          part_re_lo_r[SCALE_SPLIT-1:0]
        };
        exact_im_r <= {
          part_im_hi_r + PART_HI_W'(part_im_lo_r) + PART_HI_W'(part_im_lo_r >>> SCALE_SPLIT),
          part_im_lo_r[SCALE_SPLIT-1:0]
        };
        floor_re_r <= FLOOR_W'(exact_re_r >>> TWIDDLE_SHIFT);
        floor_im_r <= FLOOR_W'(exact_im_r >>> TWIDDLE_SHIFT);
        up_re_r <= round_up(exact_re_r);
        up_im_r <= round_up(exact_im_r);
        eighth_re_r <= saturate((FLOOR_W + 1)'(floor_re_r) + (FLOOR_W + 1)'(up_re_r));
        eighth_im_r <= saturate((FLOOR_W + 1)'(floor_im_r) + (FLOOR_W + 1)'(up_im_r));
      end
    end

    assign product_re = eighth_re_r;
    assign product_im = eighth_im_r;
  end else begin : g_rotate
    logic signed [DATA_W-1:0] rotate_re_r  [CMUL_LATENCY];
    logic signed [DATA_W-1:0] rotate_im_r  [CMUL_LATENCY];
    logic                     minus_j_r;
    logic                     unused_index;

    assign unused_index = ^sum_index_r[TWIDDLE_INDEX_W-2:0];

    always_ff @(posedge i_clk) begin
      if (i_en) minus_j_r <= sum_index_r[TWIDDLE_INDEX_W-1];
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rotate_re_r[0] <= minus_j_r ? half_im_r : half_re_r;
        rotate_im_r[0] <= minus_j_r ? negate(half_re_r) : half_im_r;
        for (int stage = 1; stage < CMUL_LATENCY; stage++) begin
          rotate_re_r[stage] <= rotate_re_r[stage-1];
          rotate_im_r[stage] <= rotate_im_r[stage-1];
        end
      end
    end

    assign product_re = rotate_re_r[CMUL_LATENCY-1];
    assign product_im = rotate_im_r[CMUL_LATENCY-1];
  end

  // Valid and user follow the data through the halving and the multiply
  logic [CMUL_LATENCY:0] valid_pipe_r;
  logic [    USER_W-1:0] user_pipe_r  [CMUL_LATENCY+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      valid_pipe_r <= '0;
    end else if (i_en) begin
      valid_pipe_r <= {valid_pipe_r[CMUL_LATENCY-1:0], sum_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      user_pipe_r[0] <= sum_r.user;
      for (int stage = 1; stage <= CMUL_LATENCY; stage++) begin
        user_pipe_r[stage] <= user_pipe_r[stage-1];
      end
    end
  end

  // The transform selects the input of a stage that does not run
  assign o_valid = valid_pipe_r[CMUL_LATENCY];
  assign o_user  = user_pipe_r[CMUL_LATENCY];
  assign o_re    = product_re;
  assign o_im    = product_im;

  // Assertions
`ifndef SYNTHESIS
  if (SPAN_LOG2 <= ROTATE_SPAN_LOG2_MAX) begin : g_rotate_check
    a_rotate_twiddle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     sum_valid_r |-> sum_index_r[TWIDDLE_INDEX_W-2:0] == '0);
  end else if (SPAN_LOG2 == EIGHTH_SPAN_LOG2) begin : g_eighth_check
    a_eighth_twiddle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     sum_valid_r |-> sum_index_r[TWIDDLE_INDEX_W-3:0] == '0);
  end
`endif

endmodule
