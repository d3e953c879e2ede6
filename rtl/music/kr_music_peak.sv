// ============================================================================
// kr_music_peak.sv : spectrum minima, interpolation and records
// ============================================================================

module kr_music_peak
  import kr_pkg::*;
  import kr_refine_pkg::*;
#(
    parameter  int P_W       = 27,
    parameter  int STEP_W    = 4,
    localparam int SRC_W     = $clog2(MAX_SRC + 1),
    localparam int LOG2_ND_W = $clog2(LOG2_ND_MAX + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    // Result settings, sampled on i_start
    input  logic                             i_start,
    input  logic         [        SRC_W-1:0] i_kmax,
    input  logic         [STEER_POINT_W-1:0] i_point_start,
    input  logic         [       STEP_W-1:0] i_step,
    input  refine_meta_t                     i_meta,
    input  logic         [        CTX_W-1:0] i_ctx,
    input  logic         [    LOG2_ND_W-1:0] i_log2_nd,
    // Spectrum, grid points 0 to 63 in order
    input  logic                             i_power_valid,
    input  logic         [          P_W-1:0] i_power,
    // Records
    output logic                             o_rec_valid,
    input  logic                             i_rec_ready,
    output pc_item_t                         o_rec,
    output logic                             o_done
);

  localparam int NORM_W = 24;
  localparam int NUM_W = NORM_W + 1;
  localparam int DEN_W = NORM_W + 3;
  localparam int QUO_W = 16;
  localparam int DIV_STEPS = 15;
  localparam int OFF_W = QUO_W + 5;
  localparam int NORM_SHIFT_W = $clog2(P_W - NORM_W + 1);
  localparam int DIV_COUNT_W = $clog2(DIV_STEPS);
  localparam int ROUND_SHIFT = 8;
  localparam int FIELD_W = $bits(o_rec.rec.azimuth);
  localparam int POINT_FRAC_W = FIELD_W - STEER_POINT_W;
  localparam int DOP_SIZE_W = LOG2_ND_MAX + 1;
  localparam int NUM_SRC_W = $bits(o_rec.rec.num_src);
  localparam int DET_INDEX_W = $bits(o_rec.rec.det_index);

  typedef enum logic [3:0] {
    PK_IDLE   = 4'd0,
    PK_SCAN   = 4'd1,
    PK_SELECT = 4'd2,
    PK_MAX    = 4'd3,
    PK_NORM   = 4'd4,
    PK_SHIFT  = 4'd5,
    PK_DIFF   = 4'd6,
    PK_DEN    = 4'd7,
    PK_DIV    = 4'd8,
    PK_DELTA  = 4'd9,
    PK_SCALE  = 4'd10,
    PK_ROUND  = 4'd11,
    PK_AZ     = 4'd12,
    PK_OUT    = 4'd13
  } state_e;

  typedef struct packed {
    logic [P_W-1:0]    power;
    logic [P_W-1:0]    power_lo;
    logic [P_W-1:0]    power_hi;
    logic [GRID_W-1:0] point;
  } minimum_t;

  state_e                           state_r;
  logic         [        SRC_W-1:0] kmax_r;
  logic         [STEER_POINT_W-1:0] point_start_r;
  logic         [       STEP_W-1:0] step_r;
  refine_meta_t                     meta_r;
  logic         [        CTX_W-1:0] ctx_r;
  logic         [    LOG2_ND_W-1:0] log2_nd_r;

  // ==========================================================================
  // Settings
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      kmax_r        <= i_kmax;
      point_start_r <= i_point_start;
      step_r        <= i_step;
      meta_r        <= i_meta;
      ctx_r         <= i_ctx;
      log2_nd_r     <= i_log2_nd;
    end
  end

  // ==========================================================================
  // Scan for local minima
  // ==========================================================================

  logic     [    P_W-1:0] win_lo_r;
  logic     [    P_W-1:0] win_mid_r;
  logic     [ GRID_W-1:0] scan_count_r;
  logic                   scan_last;
  minimum_t               list_r       [MAX_SRC];
  logic     [MAX_SRC-1:0] list_valid_r;
  minimum_t               candidate;
  logic                   candidate_ok;
  logic     [MAX_SRC-1:0] ahead;
  logic     [  SRC_W-1:0] insert_pos;

  assign candidate.power = win_mid_r;
  assign candidate.power_lo = win_lo_r;
  assign candidate.power_hi = i_power;
  assign candidate.point = scan_count_r - GRID_W'(1);
  assign candidate_ok       = (state_r == PK_SCAN) && i_power_valid &&
                              (scan_count_r >= GRID_W'(2)) &&
                              (win_mid_r < win_lo_r) && (win_mid_r <= i_power);
  assign scan_last          = (state_r == PK_SCAN) && i_power_valid &&
                              (scan_count_r == GRID_W'(GRID_POINTS - 1));

  always_comb begin
    for (int k = 0; k < MAX_SRC; k++) begin
      ahead[k] = list_valid_r[k] && (list_r[k].power <= candidate.power);
    end
    insert_pos = SRC_W'(ahead[0]) + SRC_W'(ahead[1]) + SRC_W'(ahead[2]);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PK_SCAN && i_power_valid) begin
      win_lo_r  <= win_mid_r;
      win_mid_r <= i_power;
    end
    if (candidate_ok) begin
      if (insert_pos == '0) list_r[0] <= candidate;
      for (int k = 1; k < MAX_SRC; k++) begin
        if (SRC_W'(k) == insert_pos) begin
          list_r[k] <= candidate;
        end else if (SRC_W'(k) > insert_pos) begin
          list_r[k] <= list_r[k-1];
        end
      end
    end
  end

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  logic        [            SRC_W-1:0] source_r;
  logic        [            SRC_W-1:0] num_src_r;
  minimum_t                            current;
  logic        [              P_W-1:0] max_r;
  logic        [     NORM_SHIFT_W-1:0] norm_shift_r;
  logic        [     NORM_SHIFT_W-1:0] norm_shift;
  logic        [           NORM_W-1:0] norm_lo_r;
  logic        [           NORM_W-1:0] norm_mid_r;
  logic        [           NORM_W-1:0] norm_hi_r;
  logic signed [            NUM_W-1:0] num_r;
  logic        [            NUM_W-1:0] sum_r;
  logic        [            DEN_W-1:0] den_r;
  logic        [            DEN_W-1:0] rem_r;
  logic        [            QUO_W-1:0] quo_r;
  logic                                negative_r;
  logic        [      DIV_COUNT_W-1:0] div_count_r;
  logic        [            DEN_W-1:0] rem_shift;
  logic        [              DEN_W:0] rem_diff;
  logic signed [            QUO_W-1:0] delta_r;
  logic        [    STEER_POINT_W-1:0] point_offset_r;
  logic signed [            OFF_W-1:0] offset_r;
  logic signed [            OFF_W-1:0] offset_biased;
  logic signed [OFF_W-ROUND_SHIFT-1:0] offset_round_r;
  logic        [    STEER_POINT_W-1:0] point_r;
  logic        [          FIELD_W-1:0] azimuth_r;

  assign current = list_r[source_r];

  always_comb begin
    norm_shift = '0;
    for (int k = NORM_W; k < P_W; k++) begin
      if (max_r[k]) norm_shift = NORM_SHIFT_W'(k - NORM_W + 1);
    end
  end

  assign rem_shift = {rem_r[DEN_W-2:0], 1'b0};
  assign rem_diff = {1'b0, rem_shift} - {1'b0, den_r};
  assign offset_biased = offset_r + OFF_W'((1 << (ROUND_SHIFT - 1)) - 1) + OFF_W'(offset_r[ROUND_SHIFT]);

  always_ff @(posedge i_clk) begin
    case (state_r)
      PK_MAX: max_r <= (current.power_lo > current.power_hi) ? current.power_lo : current.power_hi;
      PK_NORM: norm_shift_r <= norm_shift;
      PK_SHIFT: begin
        norm_lo_r  <= NORM_W'(current.power_lo >> norm_shift_r);
        norm_mid_r <= NORM_W'(current.power >> norm_shift_r);
        norm_hi_r  <= NORM_W'(current.power_hi >> norm_shift_r);
      end
      PK_DIFF: begin
        num_r <= $signed({1'b0, norm_lo_r}) - $signed({1'b0, norm_hi_r});
        sum_r <= {1'b0, norm_lo_r} + {1'b0, norm_hi_r};
      end
      PK_DEN: begin
        den_r       <= (DEN_W'(sum_r) - (DEN_W'(norm_mid_r) << 1)) << 1;
        rem_r       <= num_r[NUM_W-1] ? DEN_W'(-num_r) : DEN_W'(num_r);
        negative_r  <= num_r[NUM_W-1];
        quo_r       <= '0;
        div_count_r <= '0;
      end
      PK_DIV: begin
        if (!rem_diff[DEN_W]) begin
          rem_r <= rem_diff[DEN_W-1:0];
          quo_r <= {quo_r[QUO_W-2:0], 1'b1};
        end else begin
          rem_r <= rem_shift;
          quo_r <= {quo_r[QUO_W-2:0], 1'b0};
        end
        div_count_r <= div_count_r + DIV_COUNT_W'(1);
      end
      PK_DELTA: begin
        delta_r        <= negative_r ? -$signed(quo_r) : $signed(quo_r);
        point_offset_r <= STEER_POINT_W'(current.point * step_r);
      end
      PK_SCALE: begin
        offset_r <= delta_r * $signed({1'b0, step_r});
        point_r  <= point_start_r + point_offset_r;
      end
      PK_ROUND: offset_round_r <= (OFF_W - ROUND_SHIFT)'(offset_biased >>> ROUND_SHIFT);
      PK_AZ: azimuth_r <= {point_r, POINT_FRAC_W'(0)} + FIELD_W'(offset_round_r);
      default: ;
    endcase
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic [SRC_W-1:0] found;

  assign found = SRC_W'(list_valid_r[0]) + SRC_W'(list_valid_r[1]) + SRC_W'(list_valid_r[2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= PK_IDLE;
      scan_count_r <= '0;
      list_valid_r <= '0;
      source_r     <= '0;
      num_src_r    <= '0;
      o_done       <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (candidate_ok) list_valid_r <= {list_valid_r[MAX_SRC-2:0], 1'b1};
      case (state_r)
        PK_IDLE: begin
          if (i_start) begin
            state_r      <= PK_SCAN;
            scan_count_r <= '0;
            list_valid_r <= '0;
          end
        end
        PK_SCAN: begin
          if (i_power_valid) scan_count_r <= scan_count_r + GRID_W'(1);
          if (scan_last) state_r <= PK_SELECT;
        end
        PK_SELECT: begin
          source_r  <= '0;
          num_src_r <= (found < kmax_r) ? found : kmax_r;
          state_r   <= (found == '0) ? PK_OUT : PK_MAX;
        end
        PK_MAX:   state_r <= PK_NORM;
        PK_NORM:  state_r <= PK_SHIFT;
        PK_SHIFT: state_r <= PK_DIFF;
        PK_DIFF:  state_r <= PK_DEN;
        PK_DEN:   state_r <= PK_DIV;
        PK_DIV: begin
          if (div_count_r == DIV_COUNT_W'(DIV_STEPS - 1)) state_r <= PK_DELTA;
        end
        PK_DELTA: state_r <= PK_SCALE;
        PK_SCALE: state_r <= PK_ROUND;
        PK_ROUND: state_r <= PK_AZ;
        PK_AZ:    state_r <= PK_OUT;
        PK_OUT: begin
          if (i_rec_ready) begin
            if (num_src_r == '0 || source_r + SRC_W'(1) == num_src_r) begin
              state_r <= PK_IDLE;
              o_done  <= 1'b1;
            end else begin
              source_r <= source_r + SRC_W'(1);
              state_r  <= PK_MAX;
            end
          end
        end
        default: state_r <= PK_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Record
  // ==========================================================================

  logic [   FIELD_W-1:0] doppler;
  logic [DOP_SIZE_W-1:0] dop_size;
  logic                  fallback;
  logic                  unused_seq;

  assign dop_size = DOP_SIZE_W'(1) << log2_nd_r;
  assign doppler  = ({1'b0, meta_r.dbin} >= (dop_size >> 1)) ?
                    FIELD_W'({1'b0, meta_r.dbin}) - FIELD_W'(dop_size) : FIELD_W'(meta_r.dbin);
  assign fallback = (num_src_r == '0);
  assign unused_seq = ^meta_r.seq;

  always_comb begin
    o_rec                               = '0;
    o_rec.ctx                           = ctx_r;
    o_rec.rec.range                     = FIELD_W'(meta_r.rbin);
    o_rec.rec.doppler                   = doppler;
    o_rec.rec.azimuth                   = fallback ? meta_r.az_fft : azimuth_r;
    o_rec.rec.elevation                 = meta_r.el_fft;
    o_rec.rec.snr                       = meta_r.snr;
    o_rec.rec.flags[PC_FLAG_REFINE_REQ] = 1'b1;
    o_rec.rec.flags[PC_FLAG_REFINED]    = !fallback;
    o_rec.rec.det_index                 = meta_r.index[DET_INDEX_W-1:0];
    o_rec.rec.src_index                 = source_r;
    o_rec.rec.num_src                   = fallback ? NUM_SRC_W'(1) : NUM_SRC_W'(num_src_r);
  end

  assign o_rec_valid = (state_r == PK_OUT) && !i_flush;

  // Assertions
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
  a_den_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   state_r == PK_DIV |-> den_r != '0);
  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   state_r == PK_DIV |-> rem_r < den_r);
  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   list_valid_r[1] |-> list_r[0].power <= list_r[1].power);
`endif

endmodule
