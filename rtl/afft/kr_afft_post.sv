// ============================================================================
// kr_afft_post.sv : peak interpolation, refinement rule and record
// ============================================================================

module kr_afft_post
  import kr_pkg::*;
  import kr_afft_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_abort,
    input  logic        [ LOG2_GRID_W-1:0] i_log2_naz,
    input  logic        [ LOG2_GRID_W-1:0] i_log2_nel,
    input  logic        [   LOG2_ND_W-1:0] i_log2_nd,
    input  logic        [    THRESH_W-1:0] i_refine_thresh,
    input  logic                           i_refine_en,
    input  logic        [       DET_W-1:0] i_refine_limit,
    output logic                           o_busy,
    // Power buffers from the elevation engine
    input  logic        [        NBUF-1:0] i_pw_done,
    input  det_t                           i_pw_det       [NBUF],
    input  logic        [        AZ_W-1:0] i_pw_az        [NBUF],
    input  logic        [        EL_W-1:0] i_pw_el        [NBUF],
    input  logic        [CELL_POWER_W-1:0] i_pw_peak      [NBUF],
    output logic        [        NBUF-1:0] o_pw_release,
    output logic                           o_pw_rd_en,
    output logic        [  BUF_ADDR_W-1:0] o_pw_rd_addr,
    input  logic        [CELL_POWER_W-1:0] i_pw_rd_data,
    // Point records
    output logic                           o_pc_valid,
    input  logic                           i_pc_ready,
    output pc_item_t                       o_pc,
    // Refinement requests
    output logic                           o_send,
    output logic        [        EL_W-1:0] o_send_row,
    output logic signed [     FIELD_W-1:0] o_az_fft,
    output logic signed [     FIELD_W-1:0] o_el_fft,
    output logic signed [     FIELD_W-1:0] o_snr,
    output det_t                           o_det,
    input  logic                           i_send_done
);

  localparam int NORM_W = 24;
  localparam int DEN_W = 27;
  localparam int QUOT_W = 15;
  localparam int LOG_W = FIELD_W;
  localparam int LOG_FRAC_W = 8;
  localparam int LEAD_W = $clog2(CELL_POWER_W);
  localparam int BIT_W = $clog2(FIELD_W);
  localparam int DET_INDEX_W = $clog2(DET_MAX);
  localparam int STATE_W = 4;

  // Power buffer reads
  localparam int READ_AZ_MINUS = 0;
  localparam int READ_AZ_PLUS = 1;
  localparam int READ_EL_MINUS = 2;
  localparam int READ_EL_PLUS = 3;
  localparam int NEIGHBOURS = 4;
  localparam int READ_W = $clog2(AZ_MAX + NEIGHBOURS + 2);

  // Divider tag bits
  localparam int DIV_TAG_W = 3;
  localparam int TAG_NEGATIVE = 0;
  localparam int TAG_ZERO = 1;
  localparam int TAG_EL = 2;

  typedef enum logic [STATE_W-1:0] {
    POST_IDLE,
    POST_READ,
    POST_NORM,
    POST_SUM,
    POST_DEN,
    POST_DIV_AZ,
    POST_DIV_EL,
    POST_WAIT,
    POST_ANGLE,
    POST_ROUND,
    POST_PLACE,
    POST_OUT,
    POST_SEND
  } post_state_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic greater(input logic [CELL_POWER_W-1:0] a,
                                   input logic [CELL_POWER_W-1:0] b);
    logic high_gt;
    logic high_eq;
    high_gt = a[CELL_POWER_W-1:HALF_W] > b[CELL_POWER_W-1:HALF_W];
    high_eq = a[CELL_POWER_W-1:HALF_W] == b[CELL_POWER_W-1:HALF_W];
    return high_gt || (high_eq && (a[HALF_W-1:0] > b[HALF_W-1:0]));
  endfunction

  function automatic logic [LEAD_W-1:0] lead_one(input logic [CELL_POWER_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < CELL_POWER_W; bit_index++) begin
      if (value[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  // Piecewise-linear log2 in Q7.8: leading-one index, then the next 8 bits
  function automatic logic [LOG_W-1:0] log2_linear(input logic [CELL_POWER_W-1:0] value);
    logic [    LEAD_W-1:0] position;
    logic [LOG_FRAC_W-1:0] aligned;
    position = lead_one(value);
    aligned  = LOG_FRAC_W'({value, LOG_FRAC_W'(0)} >> position);
    if (value == '0) return '0;
    return LOG_W'({position, aligned});
  endfunction

  function automatic logic [LOG_W-1:0] log2_word(input logic [kr_pkg::POWER_W-1:0] word);
    logic [LOG_W-1:0] mantissa_log;
    mantissa_log = log2_linear(CELL_POWER_W'(word[POWER_MANT_W-1:0]));
    if (word[POWER_MANT_W-1:0] == '0) return '0;
    return mantissa_log + LOG_W'({word[kr_pkg::POWER_W-1:POWER_MANT_W], LOG_FRAC_W'(0)});
  endfunction

  function automatic logic round_bit(input logic [FIELD_W-1:0] value,
                                     input logic [LOG2_GRID_W-1:0] shift);
    logic [FIELD_W-1:0] below_half;
    logic [  BIT_W-1:0] position;
    if (shift == '0) return 1'b0;
    position   = BIT_W'(shift) - 1'b1;
    below_half = value & ((FIELD_W'(1) << position) - 1'b1);
    return value[position] && ((below_half != '0) || value[position+1'b1]);
  endfunction

  // ==========================================================================
  // Detection and reads
  // ==========================================================================

  post_state_e                    state_r;
  logic                           buf_r;
  det_t                           det_r;
  logic        [        AZ_W-1:0] peak_az_r;
  logic        [        EL_W-1:0] peak_el_r;
  logic        [CELL_POWER_W-1:0] peak_r;
  logic        [      READ_W-1:0] read_index_r;
  logic                           read_valid_r;
  logic        [      READ_W-1:0] read_tag_r;
  logic        [  BUF_ADDR_W-1:0] read_addr_r;
  logic        [      READ_W-1:0] data_index_r;
  logic                           data_valid_r;
  logic        [      READ_W-1:0] word_index_r;
  logic                           word_valid_r;
  logic        [CELL_POWER_W-1:0] word_r;
  logic        [        AZ_W-1:0] az_mask;
  logic        [        EL_W-1:0] el_mask;
  logic        [        AZ_W-1:0] read_az;
  logic        [        EL_W-1:0] read_el;
  logic        [      READ_W-1:0] read_count;

  assign az_mask = AZ_W'(((AZ_W + 1)'(1) << i_log2_naz) - 1'b1);
  assign el_mask = EL_W'(((EL_W + 1)'(1) << i_log2_nel) - 1'b1);
  assign read_count = READ_W'(((READ_W + 1)'(1) << i_log2_naz) + (READ_W + 1)'(NEIGHBOURS + 2));

  // Reads: two azimuth neighbours, two elevation neighbours, then the peak
  // row from azimuth Naz-1 round to azimuth 0 again.
  always_comb begin
    read_el = peak_el_r;
    case (read_index_r)
      READ_W'(READ_AZ_MINUS): read_az = (peak_az_r - 1'b1) & az_mask;
      READ_W'(READ_AZ_PLUS): read_az = (peak_az_r + 1'b1) & az_mask;
      READ_W'(READ_EL_MINUS): begin
        read_az = peak_az_r;
        read_el = (peak_el_r - 1'b1) & el_mask;
      end
      READ_W'(READ_EL_PLUS): begin
        read_az = peak_az_r;
        read_el = (peak_el_r + 1'b1) & el_mask;
      end
      default: read_az = AZ_W'(read_index_r - READ_W'(NEIGHBOURS + 1)) & az_mask;
    endcase
  end

  // The read address is registered because one driver fans out to every
  // power RAM macro, and the read data is registered behind the macro
  // multiplexer. A word therefore reaches the scan three cycles after its
  // index.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= (state_r == POST_READ);
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r <= {buf_r, read_az, read_el};
    read_tag_r  <= read_index_r;
  end

  assign o_pw_rd_en   = read_valid_r;
  assign o_pw_rd_addr = read_addr_r;

  // ==========================================================================
  // Neighbours and row scan
  // ==========================================================================

  logic [CELL_POWER_W-1:0] az_minus_r;
  logic [CELL_POWER_W-1:0] az_plus_r;
  logic [CELL_POWER_W-1:0] el_minus_r;
  logic [CELL_POWER_W-1:0] el_plus_r;
  logic [CELL_POWER_W-1:0] left_r;
  logic [CELL_POWER_W-1:0] middle_r;
  logic [CELL_POWER_W-1:0] second_r;
  logic                    found_r;
  logic [        AZ_W-1:0] middle_az;
  logic                    local_peak;

  assign middle_az = AZ_W'(word_index_r - READ_W'(NEIGHBOURS + 2));
  assign local_peak = (word_index_r >= READ_W'(NEIGHBOURS + 2)) && greater(
      middle_r, left_r
  ) && !greater(
      word_r, middle_r
  ) && (middle_az != peak_az_r) && (!found_r || greater(
      middle_r, second_r
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_valid_r <= 1'b0;
      word_valid_r <= 1'b0;
    end else begin
      data_valid_r <= read_valid_r;
      word_valid_r <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_index_r <= read_tag_r;
    word_index_r <= data_index_r;
    word_r       <= i_pw_rd_data;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == POST_IDLE) begin
      found_r  <= 1'b0;
      second_r <= '0;
    end else if (word_valid_r) begin
      case (word_index_r)
        READ_W'(READ_AZ_MINUS): az_minus_r <= word_r;
        READ_W'(READ_AZ_PLUS): az_plus_r <= word_r;
        READ_W'(READ_EL_MINUS): el_minus_r <= word_r;
        READ_W'(READ_EL_PLUS): el_plus_r <= word_r;
        default: ;
      endcase
      left_r   <= middle_r;
      middle_r <= word_r;
      if (local_peak) begin
        found_r  <= 1'b1;
        second_r <= middle_r;
      end
    end
  end

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  logic        [LEAD_W-1:0] norm_shift;
  logic        [LEAD_W-1:0] peak_lead_r;
  logic        [NORM_W-1:0] centre_r;
  logic        [NORM_W-1:0] az_lo_r;
  logic        [NORM_W-1:0] az_hi_r;
  logic        [NORM_W-1:0] el_lo_r;
  logic        [NORM_W-1:0] el_hi_r;
  logic        [NORM_W+1:0] az_twice_r;
  logic        [NORM_W+1:0] el_twice_r;
  logic signed [  NORM_W:0] az_num_r;
  logic signed [  NORM_W:0] el_num_r;
  logic        [ DEN_W-1:0] az_den_r;
  logic        [ DEN_W-1:0] el_den_r;
  logic        [ LOG_W-1:0] peak_log_r;
  logic        [ LOG_W-1:0] second_log_r;
  logic        [ LOG_W-1:0] power_log_r;
  logic        [ LOG_W-1:0] noise_log_r;
  logic                     noise_zero_r;

  always_ff @(posedge i_clk) begin
    if (state_r == POST_READ) peak_lead_r <= lead_one(peak_r);
  end

  assign norm_shift = (peak_lead_r > LEAD_W'(NORM_W - 1)) ? peak_lead_r - LEAD_W'(NORM_W - 1) : '0;

  always_ff @(posedge i_clk) begin
    case (state_r)
      POST_NORM: begin
        centre_r     <= NORM_W'(peak_r >> norm_shift);
        az_lo_r      <= NORM_W'(az_minus_r >> norm_shift);
        az_hi_r      <= NORM_W'(az_plus_r >> norm_shift);
        el_lo_r      <= NORM_W'(el_minus_r >> norm_shift);
        el_hi_r      <= NORM_W'(el_plus_r >> norm_shift);
        peak_log_r   <= log2_linear(peak_r);
        second_log_r <= log2_linear(second_r);
        power_log_r  <= log2_word(det_r.power);
        noise_log_r  <= log2_word(det_r.noise);
        noise_zero_r <= (det_r.noise[POWER_MANT_W-1:0] == '0);
      end
      POST_SUM: begin
        az_twice_r <= {centre_r, 1'b0} - (NORM_W + 2)'(az_lo_r);
        el_twice_r <= {centre_r, 1'b0} - (NORM_W + 2)'(el_lo_r);
        az_num_r   <= $signed({1'b0, az_hi_r}) - $signed({1'b0, az_lo_r});
        el_num_r   <= $signed({1'b0, el_hi_r}) - $signed({1'b0, el_lo_r});
      end
      POST_DEN: begin
        az_den_r <= {az_twice_r - (NORM_W + 2)'(az_hi_r), 1'b0};
        el_den_r <= {el_twice_r - (NORM_W + 2)'(el_hi_r), 1'b0};
      end
      default: ;
    endcase
  end

  // Divider, azimuth then elevation; the tag carries dimension, sign and a
  // zero denominator
  logic                        div_valid;
  logic                        div_ready;
  logic        [    DEN_W-1:0] div_num;
  logic        [    DEN_W-1:0] div_den;
  logic        [DIV_TAG_W-1:0] div_tag;
  logic                        quot_valid;
  logic        [   QUOT_W-1:0] quot;
  logic        [DIV_TAG_W-1:0] quot_tag;
  logic signed [     NORM_W:0] num_sel;
  logic        [    DEN_W-1:0] den_sel;
  logic        [     NORM_W:0] num_abs;

  assign div_valid = (state_r == POST_DIV_AZ) || (state_r == POST_DIV_EL);
  assign num_sel   = (state_r == POST_DIV_EL) ? el_num_r : az_num_r;
  assign den_sel   = (state_r == POST_DIV_EL) ? el_den_r : az_den_r;
  assign num_abs   = num_sel[NORM_W] ? (NORM_W + 1)'(-num_sel) : (NORM_W + 1)'(num_sel);
  assign div_num   = (den_sel == '0) ? '0 : DEN_W'(num_abs);
  assign div_den   = (den_sel == '0) ? DEN_W'(1) : den_sel;
  assign div_tag   = {state_r == POST_DIV_EL, den_sel == '0, num_sel[NORM_W]};

  kr_afft_div #(
      .DATA_W(DEN_W),
      .QUOT_W(QUOT_W),
      .TAG_W (DIV_TAG_W)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_abort),
      .i_valid(div_valid),
      .o_ready(div_ready),
      .i_num  (div_num),
      .i_den  (div_den),
      .i_tag  (div_tag),
      .o_valid(quot_valid),
      .o_quot (quot),
      .o_tag  (quot_tag)
  );

  logic signed [FIELD_W-1:0] az_delta_r;
  logic signed [FIELD_W-1:0] el_delta_r;
  logic                      el_ready_r;
  logic signed [FIELD_W-1:0] delta;

  assign delta = quot_tag[TAG_ZERO] ? '0 : (quot_tag[TAG_NEGATIVE] ? -$signed(
      FIELD_W'(quot)
  ) : $signed(
      FIELD_W'(quot)
  ));

  always_ff @(posedge i_clk) begin
    if (state_r == POST_IDLE) begin
      el_ready_r <= 1'b0;
    end else if (quot_valid) begin
      if (quot_tag[TAG_EL]) begin
        el_delta_r <= delta;
        el_ready_r <= 1'b1;
      end else begin
        az_delta_r <= delta;
      end
    end
  end

  // ==========================================================================
  // Angles, SNR and the record
  // ==========================================================================

  logic        [LOG2_GRID_W-1:0] az_round_shift;
  logic        [LOG2_GRID_W-1:0] el_round_shift;
  logic signed [    FIELD_W-1:0] az_floor_r;
  logic signed [    FIELD_W-1:0] el_floor_r;
  logic                          az_up_r;
  logic                          el_up_r;
  logic signed [    FIELD_W-1:0] az_frac_r;
  logic signed [    FIELD_W-1:0] el_frac_r;
  logic signed [    FIELD_W-1:0] snr_r;
  logic                          refine_r;
  logic                          send_r;
  logic        [      DET_W-1:0] refine_count_r;
  pc_rec_t                       record_r;
  logic        [    FIELD_W-1:0] az_coarse;
  logic        [    FIELD_W-1:0] el_coarse;
  logic        [ DOP_SIZE_W-1:0] doppler_size;

  // Coarse angles are the peak index as a fraction of the whole circle
  assign az_round_shift = i_log2_naz - 1'b1;
  assign el_round_shift = (i_log2_nel == '0) ? '0 : i_log2_nel - 1'b1;
  assign az_coarse = FIELD_W'({peak_az_r, (FIELD_W - AZ_W)'(0)} << (LOG2_GRID_W'(AZ_W) - i_log2_naz));
  assign el_coarse = FIELD_W'({peak_el_r, (FIELD_W - EL_W)'(0)} << (LOG2_GRID_W'(EL_W) - i_log2_nel));
  assign doppler_size = DOP_SIZE_W'(1) << i_log2_nd;

  always_ff @(posedge i_clk) begin
    case (state_r)
      POST_IDLE: record_r <= '0;
      POST_ANGLE: begin
        az_floor_r <= az_delta_r >>> az_round_shift;
        el_floor_r <= el_delta_r >>> el_round_shift;
        az_up_r <= round_bit(az_delta_r, az_round_shift);
        el_up_r <= round_bit(el_delta_r, el_round_shift);
        snr_r <= noise_zero_r ? {1'b0, {(FIELD_W - 1) {1'b1}}} : $signed(power_log_r - noise_log_r);
        refine_r <= found_r && ((peak_log_r - second_log_r) <= i_refine_thresh);
      end
      POST_ROUND: begin
        az_frac_r <= az_floor_r + FIELD_W'(az_up_r);
        el_frac_r <= el_floor_r + FIELD_W'(el_up_r);
        send_r    <= refine_r && i_refine_en && (refine_count_r < i_refine_limit);
      end
      POST_PLACE: begin
        record_r <= '0;
        record_r.range <= FIELD_W'(det_r.rbin);
        record_r.doppler <= (DOP_SIZE_W'(det_r.dbin) >= (doppler_size >> 1)) ? FIELD_W'($signed(
            DOP_SIZE_W'(det_r.dbin) - doppler_size
        )) : FIELD_W'(det_r.dbin);
        record_r.azimuth <= az_coarse + az_frac_r;
        record_r.elevation <= (i_log2_nel == '0) ? '0 : el_coarse + el_frac_r;
        record_r.snr <= snr_r;
        record_r.flags[PC_FLAG_REFINE_REQ] <= refine_r && !send_r;
        record_r.flags[PC_FLAG_REFINE_SKIP] <= refine_r && !send_r;
        record_r.det_index <= det_r.index[DET_INDEX_W-1:0];
        record_r.num_src <= 1;
      end
      default:   ;
    endcase
  end

  // Refinement budget
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      refine_count_r <= '0;
    end else if ((state_r == POST_PLACE) && send_r) begin
      refine_count_r <= refine_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic out_fire;
  logic send_end;

  assign out_fire = o_pc_valid && i_pc_ready;
  assign send_end = (state_r == POST_SEND) && i_send_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= POST_IDLE;
      buf_r   <= 1'b0;
    end else begin
      case (state_r)
        POST_IDLE: begin
          if (i_pw_done[buf_r]) state_r <= i_pw_det[buf_r].eof ? POST_OUT : POST_READ;
        end
        POST_READ:   if (read_index_r == read_count - 1'b1) state_r <= POST_NORM;
        POST_NORM:   if (!read_valid_r && !data_valid_r && !word_valid_r) state_r <= POST_SUM;
        POST_SUM:    state_r <= POST_DEN;
        POST_DEN:    state_r <= POST_DIV_AZ;
        POST_DIV_AZ: if (div_ready) state_r <= POST_DIV_EL;
        POST_DIV_EL: if (div_ready) state_r <= POST_WAIT;
        POST_WAIT:   if (el_ready_r) state_r <= POST_ANGLE;
        POST_ANGLE:  state_r <= POST_ROUND;
        POST_ROUND:  state_r <= POST_PLACE;
        POST_PLACE:  state_r <= send_r ? POST_SEND : POST_OUT;
        POST_OUT: begin
          if (out_fire) begin
            state_r <= POST_IDLE;
            buf_r   <= !buf_r;
          end
        end
        POST_SEND: begin
          if (send_end) begin
            state_r <= POST_IDLE;
            buf_r   <= !buf_r;
          end
        end
        default: state_r <= POST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == POST_IDLE) begin
      read_index_r <= '0;
      det_r        <= i_pw_det[buf_r];
      peak_az_r    <= i_pw_az[buf_r];
      peak_el_r    <= i_pw_el[buf_r];
      peak_r       <= i_pw_peak[buf_r];
    end else if (state_r == POST_READ) begin
      read_index_r <= read_index_r + 1'b1;
    end
  end

  assign o_pw_release = {2{out_fire || send_end}} & {buf_r, !buf_r};
  assign o_pc_valid   = (state_r == POST_OUT);
  assign o_pc.rec     = record_r;
  assign o_pc.eof     = det_r.eof;
  assign o_pc.ctx     = det_r.ctx;
  assign o_busy       = (state_r != POST_IDLE);
  assign o_send       = (state_r == POST_PLACE) && send_r;
  assign o_send_row   = peak_el_r;
  assign o_az_fft     = record_r.azimuth;
  assign o_el_fft     = record_r.elevation;
  assign o_snr        = record_r.snr;
  assign o_det        = det_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pc_valid && !i_pc_ready && !i_abort |=> o_pc_valid && $stable(
      o_pc
  ));
  a_neighbours_below_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == POST_SUM |-> !greater(
      az_minus_r, peak_r
  ) && !greater(
      az_plus_r, peak_r
  ));
  a_send_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_send |-> refine_r && i_refine_en);
  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_send |-> refine_count_r < i_refine_limit);
  a_no_send_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_send |-> !det_r.eof);
  a_fraction_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   quot_valid |-> quot <= QUOT_W'(1 << (QUOT_W - 1)));
`endif

endmodule
