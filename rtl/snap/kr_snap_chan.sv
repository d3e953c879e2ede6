// ============================================================================
// kr_snap_chan.sv : per-channel alignment, rotation and calibration
// ============================================================================

module kr_snap_chan
  import kr_pkg::*;
  import kr_snap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    // Frame configuration
    input  logic        [       TX_W-1:0] i_num_tx,
    input  logic        [LOG2_SIZE_W-1:0] i_log2_nd,
    input  logic        [LOG2_GRID_W-1:0] i_log2_naz,
    input  logic        [LOG2_GRID_W-1:0] i_log2_nel,
    input  logic                          i_cal_bank,
    // Channel tokens from the gather
    input  logic                          i_valid,
    input  logic                          i_last,
    input  logic                          i_skip,
    input  logic                          i_bank,
    input  logic        [  DOP_ROW_W-1:0] i_row,
    input  logic signed [  DOPPLER_W-1:0] i_doppler,
    input  logic        [       TX_W-1:0] i_tx,
    input  logic        [       RX_W-1:0] i_rx,
    input  logic signed [   SAMPLE_W-1:0] i_re,
    input  logic signed [   SAMPLE_W-1:0] i_im,
    input  logic        [    SHIFT_W-1:0] i_shift,
    // Calibration RAM read
    output logic                          o_cal_rd_en,
    output logic        [ CAL_ADDR_W-1:0] o_cal_rd_addr,
    input  logic        [ CAL_COEF_W-1:0] i_cal_coef,
    input  logic        [  CAL_MAP_W-1:0] i_cal_map,
    // Weighted contribution to the grid
    output logic                          o_valid,
    output logic                          o_last,
    output logic                          o_skip,
    output logic                          o_bank,
    output logic        [  DOP_ROW_W-1:0] o_row,
    output logic        [       EL_W-1:0] o_el,
    output logic        [       AZ_W-1:0] o_az,
    output logic signed [     CHAN_W-1:0] o_re,
    output logic signed [     CHAN_W-1:0] o_im
);

  localparam int ALIGN_W = 18;
  localparam int CORDIC_W = 22;
  localparam int CORDIC_STEPS = 16;
  localparam int ROT_W = 18;
  localparam int PHASE_W = 16;
  localparam int PROD_W = 27;

  // Register stage of each result, counted from the input registers
  localparam int ST_ALIGN = 1;
  localparam int ST_PHASE = 3;
  localparam int ST_CORDIC = ST_PHASE + 1;
  localparam int ST_ROUND = ST_CORDIC + CORDIC_STEPS + 1;
  localparam int ST_CAL = ST_ROUND + 5;
  localparam int ST_LAST = ST_CAL + 1;

  localparam int ANGLE_TABLE[CORDIC_STEPS] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  // ==========================================================================
  // Token side band
  // ==========================================================================

  typedef struct packed {
    logic                 last;
    logic                 skip;
    logic                 bank;
    logic [DOP_ROW_W-1:0] row;
    logic [TX_W+RX_W-1:0] chan;
  } token_t;

  logic   [ST_LAST:0] valid_r;
  token_t             token_r [ST_LAST+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_LAST-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    token_r[0] <= '{last: i_last, skip: i_skip, bank: i_bank, row: i_row, chan: {i_tx, i_rx}};
    for (int stage = 1; stage <= ST_LAST; stage++) begin
      token_r[stage] <= token_r[stage-1];
    end
  end

  // ==========================================================================
  // Rounding helpers
  // ==========================================================================

  // Floor part and convergent increment of a right shift by 0 to 31
  function automatic logic round_bit(input logic [63:0] value, input logic [SHIFT_W-1:0] shift);
    logic [63:0] below_half;
    logic [ 5:0] position;
    if (shift == '0) return 1'b0;
    position   = 6'(shift) - 6'd1;
    below_half = value & ((64'd1 << position) - 64'd1);
    return value[position] && ((below_half != '0) || value[position+6'd1]);
  endfunction

  function automatic logic [16:0] recip(input logic [TX_W-1:0] num_tx);
    case (num_tx)
      4'd1: return 17'd65536;
      4'd2: return 17'd32768;
      4'd3: return 17'd21845;
      4'd4: return 17'd16384;
      4'd5: return 17'd13107;
      4'd6: return 17'd10923;
      4'd7: return 17'd9362;
      4'd8: return 17'd8192;
      4'd9: return 17'd7282;
      4'd10: return 17'd6554;
      4'd11: return 17'd5958;
      default: return 17'd5461;
    endcase
  endfunction

  // ==========================================================================
  // Alignment and Doppler phase
  // ==========================================================================

  logic signed [         63:0] scaled_re;
  logic signed [         63:0] scaled_im;
  logic signed [  ALIGN_W-1:0] align_floor_re_r;
  logic signed [  ALIGN_W-1:0] align_floor_im_r;
  logic                        align_up_re_r;
  logic                        align_up_im_r;
  logic        [         20:0] slot_frac;
  logic                        unused_frac;
  logic        [  PHASE_W-1:0] frac_r;
  logic signed [DOPPLER_W-1:0] doppler_r;

  assign scaled_re   = 64'(i_re) <<< 2;
  assign scaled_im   = 64'(i_im) <<< 2;
  assign slot_frac   = 21'(i_tx) * 21'(recip(i_num_tx));
  assign unused_frac = |slot_frac[20:PHASE_W];

  always_ff @(posedge i_clk) begin
    align_floor_re_r <= ALIGN_W'(scaled_re >>> i_shift);
    align_floor_im_r <= ALIGN_W'(scaled_im >>> i_shift);
    align_up_re_r    <= round_bit(scaled_re, i_shift);
    align_up_im_r    <= round_bit(scaled_im, i_shift);
    frac_r           <= slot_frac[PHASE_W-1:0];
    doppler_r        <= i_doppler;
  end

  logic signed [ALIGN_W-1:0] align_re_r[ST_ALIGN:ST_PHASE];
  logic signed [ALIGN_W-1:0] align_im_r[ST_ALIGN:ST_PHASE];
  logic signed [PROD_W-1:0] phase_prod_r;

  always_ff @(posedge i_clk) begin
    align_re_r[ST_ALIGN] <= align_floor_re_r + ALIGN_W'(align_up_re_r);
    align_im_r[ST_ALIGN] <= align_floor_im_r + ALIGN_W'(align_up_im_r);
    for (int stage = ST_ALIGN + 1; stage <= ST_PHASE; stage++) begin
      align_re_r[stage] <= align_re_r[stage-1];
      align_im_r[stage] <= align_im_r[stage-1];
    end
    phase_prod_r <= $signed({1'b0, frac_r}) * doppler_r;
  end

  logic signed [63:0] phase_wide;
  logic [PHASE_W-1:0] phase_floor_r;
  logic phase_up_r;
  logic [PHASE_W-1:0] phase_r;

  assign phase_wide = 64'(phase_prod_r);

  always_ff @(posedge i_clk) begin
    phase_floor_r <= PHASE_W'(phase_wide >>> i_log2_nd);
    phase_up_r    <= round_bit(phase_wide, {1'b0, i_log2_nd});
    phase_r       <= ~phase_floor_r + PHASE_W'(!phase_up_r);
  end

  // ==========================================================================
  // CORDIC rotator
  // ==========================================================================

  // Angles in the second and third quarter are folded by negating the input.
  logic fold;
  logic signed [CORDIC_W-1:0] cordic_x[CORDIC_STEPS+1];
  logic signed [CORDIC_W-1:0] cordic_y[CORDIC_STEPS+1];
  logic signed [CORDIC_W-1:0] cordic_z[CORDIC_STEPS+1];
  logic signed [PHASE_W-1:0] folded_phase;

  assign fold = phase_r[PHASE_W-1] ^ phase_r[PHASE_W-2];
  assign folded_phase = {phase_r[PHASE_W-1] ^ fold, phase_r[PHASE_W-2:0]};

  always_ff @(posedge i_clk) begin
    if (fold) begin
      cordic_x[0] <= -(CORDIC_W'(align_re_r[ST_PHASE]) <<< 2);
      cordic_y[0] <= -(CORDIC_W'(align_im_r[ST_PHASE]) <<< 2);
    end else begin
      cordic_x[0] <= CORDIC_W'(align_re_r[ST_PHASE]) <<< 2;
      cordic_y[0] <= CORDIC_W'(align_im_r[ST_PHASE]) <<< 2;
    end
    cordic_z[0] <= CORDIC_W'(folded_phase) <<< 4;
  end

  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : g_cordic
    kr_cordic_stage #(
        .DATA_W(CORDIC_W),
        .STEP  (step),
        .ANGLE (ANGLE_TABLE[step])
    ) u_stage (
        .i_clk(i_clk),
        .i_x  (cordic_x[step]),
        .i_y  (cordic_y[step]),
        .i_z  (cordic_z[step]),
        .o_x  (cordic_x[step+1]),
        .o_y  (cordic_y[step+1]),
        .o_z  (cordic_z[step+1])
    );
  end

  logic signed [ROT_W-1:0] rot_re_r;
  logic signed [ROT_W-1:0] rot_im_r;

  always_ff @(posedge i_clk) begin
    rot_re_r <= ROT_W'(cordic_x[CORDIC_STEPS] >>> 4) + ROT_W'(round_bit(
        64'(cordic_x[CORDIC_STEPS]), 5'd4
    ));
    rot_im_r <= ROT_W'(cordic_y[CORDIC_STEPS] >>> 4) + ROT_W'(round_bit(
        64'(cordic_y[CORDIC_STEPS]), 5'd4
    ));
  end

  // ==========================================================================
  // Calibration
  // ==========================================================================

  // The read is issued two stages early and its data registered, so the RAM
  // output mux is off the multiply path.
  assign o_cal_rd_en   = 1'b1;
  assign o_cal_rd_addr = {i_cal_bank, token_r[ST_ROUND-2].chan};

  logic signed [ROT_W:0] cal_re;
  logic signed [ROT_W:0] cal_im;
  logic signed [ROT_W-1:0] cal_out_re;
  logic signed [ROT_W-1:0] cal_out_im;
  logic [CAL_COEF_W-1:0] coef_r;
  logic [CAL_MAP_W-1:0] map_r[ST_ROUND:ST_CAL];

  always_ff @(posedge i_clk) begin
    coef_r <= i_cal_coef;
  end

  kr_cmul #(
      .A_W  (ROT_W),
      .B_W  (CAL_PART_W),
      .SHIFT(15),
      .OUT_W(ROT_W)
  ) u_cal_mul (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a_re(rot_re_r),
      .i_a_im(rot_im_r),
      .i_b_re(coef_r[CAL_PART_W-1:0]),
      .i_b_im(coef_r[CAL_COEF_W-1:CAL_PART_W]),
      .o_re  (cal_out_re),
      .o_im  (cal_out_im)
  );

  always_ff @(posedge i_clk) begin
    map_r[ST_ROUND] <= i_cal_map;
    for (int stage = ST_ROUND + 1; stage <= ST_CAL; stage++) begin
      map_r[stage] <= map_r[stage-1];
    end
  end

  assign cal_re = (ROT_W + 1)'(cal_out_re);
  assign cal_im = (ROT_W + 1)'(cal_out_im);

  // ==========================================================================
  // Placement
  // ==========================================================================

  localparam int NEIGHBOUR_AZ_W = $clog2(REF_ELEM_MAX);

  logic [CAL_MAP_W-1:0] map_word;
  logic                 unused_map;
  logic                 place_ok;
  logic                 neighbour_ok;

  assign map_word = map_r[ST_CAL];
  assign unused_map = |{map_word[MAP_VALID-1:MAP_EL_LSB+EL_W], map_word[MAP_EL_LSB-1:MAP_AZ_LSB+AZ_W]};
  assign place_ok = map_word[MAP_VALID] && ((map_word[MAP_AZ_LSB+:AZ_W] >> i_log2_naz) == '0) &&
      ((map_word[MAP_EL_LSB+:EL_W] >> i_log2_nel) == '0);
  assign neighbour_ok = (token_r[ST_CAL].row == DOP_ROW_W'(DOP_ROW_CENTRE)) ||
      (map_word[MAP_AZ_LSB+AZ_W-1:NEIGHBOUR_AZ_W] == '0);

  always_ff @(posedge i_clk) begin
    o_re   <= cal_re;
    o_im   <= cal_im;
    o_skip <= token_r[ST_CAL].skip || !place_ok || !neighbour_ok;
    o_el   <= map_word[MAP_EL_LSB+:EL_W];
    o_az   <= map_word[MAP_AZ_LSB+:AZ_W];
  end

  assign o_valid = valid_r[ST_LAST];
  assign o_last  = token_r[ST_LAST].last;
  assign o_bank  = token_r[ST_LAST].bank;
  assign o_row   = token_r[ST_LAST].row;

endmodule
