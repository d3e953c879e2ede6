// ============================================================================
// kr_music.sv : model order and MUSIC spectrum search
// ============================================================================

module kr_music
  import kr_pkg::*;
  import kr_refine_pkg::*;
#(
    localparam int LOG2_NAZ_W = $clog2($clog2(AZ_MAX) + 1),
    localparam int LOG2_ND_W  = $clog2(LOG2_ND_MAX + 1),
    localparam int FIELD_W    = APB_DATA_W / 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic         [     CTX_W-1:0] i_ctx,
    input  logic         [LOG2_NAZ_W-1:0] i_log2_naz,
    input  logic         [ LOG2_ND_W-1:0] i_log2_nd,
    input  logic         [   FIELD_W-1:0] i_order_thresh,
    input  logic         [   FIELD_W-1:0] i_music_step,
    input  logic                          i_steer_bank,
    // Steering table load
    input  logic                          i_ram_wr_valid,
    input  cfg_ram_wr_t                   i_ram_wr,
    output logic                          o_idle,
    // Solver result
    input  logic                          i_eig_valid,
    output logic                          o_eig_ready,
    input  jac_out_t                      i_eig,
    // Request metadata
    input  logic                          i_meta_valid,
    output logic                          o_meta_ready,
    input  refine_meta_t                  i_meta,
    // Records
    output logic                          o_rec_valid,
    input  logic                          i_rec_ready,
    output pc_item_t                      o_rec
);

  localparam int NVEC = 16;
  localparam int KEY_FRAC_W = 8;
  localparam int KEY_W = JFLOAT_EXP_W + KEY_FRAC_W;
  localparam int RANK_W = $clog2(NVEC);
  localparam int SMP_W = 18;
  localparam int P_W = 27;
  localparam int NMAC = 4;
  localparam int VEC_ADDR_W = $clog2(NVEC * NVEC);
  localparam int BEATS = NVEC + NVEC * NVEC;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int CONV_W = JFLOAT_MANT_W + 2;
  localparam int CONV_SHIFT_W = $clog2(CONV_W);
  localparam int SRC_W = $clog2(MAX_SRC + 1);
  localparam int STEP_W = 4;
  localparam int AZ_FREQ_W = $bits(i_meta.az_fft);
  localparam int POINT_FRAC_W = AZ_FREQ_W - STEER_POINT_W;
  localparam int ELEM_W = $clog2(STEER_ELEMS);
  localparam int SLOT_W = $clog2(NMAC * STEER_ELEMS);
  localparam int COUNT_W = $clog2(NVEC * STEER_ELEMS);
  localparam int GROUP_W = $clog2(GRID_POINTS / NMAC);
  localparam int MAC_SEL_W = $clog2(NMAC);
  localparam int HOLD_W = $clog2(NMAC + 1);
  localparam int NUM_SRC_W = $bits(o_rec.rec.num_src);
  localparam int LOG2_NAZ_L16 = 5;
  localparam int STEER_ADDR_W = 1 + STEER_POINT_W + ELEM_W;
  localparam int STEER_WORDS = STEER_POINTS * STEER_ELEMS;
  localparam int STEER_GROUP_W = 3;
  localparam int STEER_GROUPS = 1 << STEER_GROUP_W;
  localparam int STEER_LOCAL_W = STEER_ADDR_W - STEER_GROUP_W;
  localparam int STEER_GROUP_WORDS = 1 << STEER_LOCAL_W;
  localparam int FIX_SHIFT_BASE = 132;
  localparam int EXP_ONE = 127;
  localparam int EXP_TINY = 108;
  localparam int DRAIN_CYCLES = 12;
  localparam logic signed [SMP_W-1:0] SMP_MAX = SMP_W'((1 << (SMP_W - 1)) - 1);

  typedef enum logic [3:0] {
    MU_LOAD = 4'd0,
    MU_RANK = 4'd1,
    MU_ORDER1 = 4'd2,
    MU_ORDER2 = 4'd3,
    MU_ORDER3 = 4'd4,
    MU_STEER = 4'd5,
    MU_PROJ = 4'd6,
    MU_DRAIN = 4'd7,
    MU_SCAN = 4'd8,
    MU_PEAK = 4'd9,
    MU_RANK_WAIT = 4'd10
  } state_e;

  state_e state_r;
  logic l16;
  logic [STEP_W-1:0] step;

  logic unused_inputs;

  assign l16  = (i_log2_naz >= LOG2_NAZ_W'(LOG2_NAZ_L16));
  assign step = (i_music_step[STEP_W-1:0] == '0) ? STEP_W'(1) : i_music_step[STEP_W-1:0];

  // ==========================================================================
  // Result load
  // ==========================================================================

  logic                    load_beat;
  logic [      BEAT_W-1:0] beat_count_r;
  logic [       KEY_W-1:0] key_r        [NVEC];
  logic [JFLOAT_EXP_W-1:0] eig_exp;

  assign o_eig_ready = !i_flush && (state_r == MU_LOAD);
  assign load_beat   = i_eig_valid && o_eig_ready;
  assign eig_exp     = i_eig.value[JFLOAT_W-2-:JFLOAT_EXP_W];

  // Log2 key, zero for values at or below zero
  always_ff @(posedge i_clk) begin
    if (load_beat && !i_eig.is_vec) begin
      if (i_eig.value[JFLOAT_W-1] || eig_exp == '0) begin
        key_r[i_eig.col] <= '0;
      end else begin
        key_r[i_eig.col] <= {eig_exp, i_eig.value[JFLOAT_MANT_W-1-:KEY_FRAC_W]};
      end
    end
  end

  // ==========================================================================
  // Eigenvector conversion to Q1.17
  // ==========================================================================

  logic                           conv_valid_r [4];
  logic        [  VEC_ADDR_W-1:0] conv_addr_r  [4];
  logic                           conv_sign_r  [3];
  logic                           conv_sat_r   [2];
  logic                           conv_zero_r  [2];
  logic        [CONV_SHIFT_W-1:0] conv_shift_r;
  logic        [      CONV_W-1:0] conv_mant_r;
  logic        [      CONV_W-1:0] conv_q_r;
  logic        [       SMP_W-1:0] conv_mag_r;
  logic        [        CONV_W:0] conv_round;
  logic signed [       SMP_W-1:0] conv_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int k = 0; k < 4; k++) conv_valid_r[k] <= 1'b0;
    end else begin
      conv_valid_r[0] <= load_beat && i_eig.is_vec;
      for (int k = 1; k < 4; k++) conv_valid_r[k] <= conv_valid_r[k-1];
    end
  end

  assign conv_round    = {1'b0, conv_q_r} + (CONV_W + 1)'(1);
  assign unused_inputs = ^{i_music_step[FIELD_W-1:STEP_W], i_eig.tag, conv_round[0]};

  always_ff @(posedge i_clk) begin
    conv_addr_r[0] <= {i_eig.col, i_eig.row};
    conv_sign_r[0] <= i_eig.value[JFLOAT_W-1];
    conv_sat_r[0]  <= (eig_exp >= JFLOAT_EXP_W'(EXP_ONE));
    conv_zero_r[0] <= (eig_exp <= JFLOAT_EXP_W'(EXP_TINY));
    conv_shift_r   <= CONV_SHIFT_W'(JFLOAT_EXP_W'(FIX_SHIFT_BASE) - eig_exp);
    conv_mant_r    <= {1'b1, i_eig.value[JFLOAT_MANT_W-1:0], 1'b0};
    for (int k = 1; k < 4; k++) conv_addr_r[k] <= conv_addr_r[k-1];
    for (int k = 1; k < 3; k++) conv_sign_r[k] <= conv_sign_r[k-1];
    conv_sat_r[1] <= conv_sat_r[0];
    conv_zero_r[1] <= conv_zero_r[0];

    conv_q_r <= conv_mant_r >> conv_shift_r;

    if (conv_sat_r[1]) begin
      conv_mag_r <= SMP_MAX;
    end else if (conv_zero_r[1]) begin
      conv_mag_r <= '0;
    end else if (conv_round[CONV_W:SMP_W] != '0) begin
      conv_mag_r <= SMP_MAX;
    end else begin
      conv_mag_r <= SMP_W'(conv_round[CONV_W:1]);
    end

    conv_value_r <= conv_sign_r[2] ? -$signed(conv_mag_r) : $signed(conv_mag_r);
  end

  // ==========================================================================
  // Ranking and model order
  // ==========================================================================

  logic        [         RANK_W:0] rank_count_r;
  logic        [       RANK_W-1:0] rank_index;
  logic        [       RANK_W-1:0] rank_value;
  logic                            rank_valid_r;
  logic                            rank_issue_r;
  logic        [       RANK_W-1:0] rank_index_r;
  logic        [       RANK_W-1:0] rank_value_r;
  logic        [        KEY_W-1:0] rank_key_r;
  logic        [        KEY_W-1:0] rank_store_r;
  logic        [       RANK_W-1:0] rank_slot_r;
  logic        [         NVEC-1:0] rank_above;
  logic        [       RANK_W-1:0] rank_r        [   NVEC];
  logic        [        KEY_W-1:0] ref_key_r;
  logic        [        KEY_W-1:0] top_key_r     [MAX_SRC];
  logic signed [          KEY_W:0] key_diff_r    [MAX_SRC];
  logic        [        SRC_W-1:0] kmax_r;
  logic        [         NVEC-1:0] noise_r;
  logic        [STEER_POINT_W-1:0] centre_r;
  logic        [STEER_POINT_W-1:0] point_start_r;
  logic signed [      AZ_FREQ_W:0] az_biased;

  assign rank_index = rank_count_r[RANK_W-1:0];

  // The key under test is registered first, then compared with all sixteen
  always_ff @(posedge i_clk) begin
    rank_key_r   <= key_r[rank_index];
    rank_index_r <= rank_index;
  end

  always_comb begin
    for (int j = 0; j < NVEC; j++) begin
      rank_above[j] = (key_r[j] > rank_key_r) ||
                      ((key_r[j] == rank_key_r) && (RANK_W'(j) < rank_index_r));
    end
    rank_value = RANK_W'($countones(rank_above));
  end

  always_ff @(posedge i_clk) begin
    rank_slot_r  <= rank_index_r;
    rank_value_r <= rank_value;
    rank_store_r <= rank_key_r;
    if (rank_valid_r) begin
      rank_r[rank_slot_r] <= rank_value_r;
      if (rank_value_r == (l16 ? RANK_W'(15) : RANK_W'(7))) ref_key_r <= rank_store_r;
      for (int r = 0; r < MAX_SRC; r++) begin
        if (rank_value_r == RANK_W'(r)) top_key_r[r] <= rank_store_r;
      end
    end
  end

  // Grid centre from the FFT azimuth
  assign az_biased = (AZ_FREQ_W + 1)'(i_meta.az_fft) + (AZ_FREQ_W + 1)'((1 << (POINT_FRAC_W - 1)) - 1) +
                     (AZ_FREQ_W + 1)'(i_meta.az_fft[POINT_FRAC_W]);

  always_ff @(posedge i_clk) begin
    case (state_r)
      MU_ORDER1: begin
        for (int r = 0; r < MAX_SRC; r++) begin
          key_diff_r[r] <= $signed({1'b0, top_key_r[r]}) - $signed({1'b0, ref_key_r});
        end
        centre_r <= STEER_POINT_W'(az_biased >>> POINT_FRAC_W);
      end
      MU_ORDER2: begin
        kmax_r <= SRC_W'(1);
        if (key_diff_r[1] > $signed({1'b0, i_order_thresh})) kmax_r <= SRC_W'(2);
        if (key_diff_r[2] > $signed({1'b0, i_order_thresh})) kmax_r <= SRC_W'(3);
        point_start_r <= centre_r - (STEER_POINT_W'(step) << (GRID_W - 1));
      end
      MU_ORDER3: begin
        for (int k = 0; k < NVEC; k++) noise_r[k] <= (rank_r[k] >= RANK_W'(kmax_r));
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic                    steer_load;
  logic [STEER_ADDR_W-1:0] steer_load_addr;
  logic                    steer_rd_en;
  logic [STEER_ADDR_W-1:0] steer_next_addr;
  logic [       SMP_W-1:0] steer_rd_data;
  logic                    vec_rd_en;
  logic [  VEC_ADDR_W-1:0] vec_rd_addr;
  logic [       SMP_W-1:0] vec_rd_data;
  logic                    spec_wr_en;
  logic [      GRID_W-1:0] spec_wr_addr;
  logic [         P_W-1:0] spec_wr_data;
  logic                    spec_rd_en;
  logic [      GRID_W-1:0] spec_rd_addr;
  logic [         P_W-1:0] spec_rd_data;
  logic                    unused_ram_wr;

  assign steer_load      = i_ram_wr_valid && (i_ram_wr.ram == RAM_STEER) &&
                           (i_ram_wr.addr < CFG_RAM_ADDR_W'(STEER_WORDS));
  assign steer_load_addr = {i_ram_wr.bank, i_ram_wr.addr[STEER_ADDR_W-2:0]};
  assign unused_ram_wr = ^i_ram_wr.data[APB_DATA_W-1:SMP_W];

  // Each group registers its own copy of the load and of the read address,
  // so no port or flop drives the pins of more than one group. The copies
  // load under different enables and are never merged in synthesis.
  logic [STEER_GROUP_W-1:0] steer_load_group;
  logic [STEER_GROUP_W-1:0] steer_next_group;
  logic [STEER_GROUP_W-1:0] steer_issue_group_r;
  logic [STEER_GROUP_W-1:0] steer_rd_group_r;
  logic [ STEER_GROUPS-1:0] steer_wr_en_r;
  logic [STEER_LOCAL_W-1:0] steer_wr_addr_r     [STEER_GROUPS];
  logic [        SMP_W-1:0] steer_wr_data_r     [STEER_GROUPS];
  logic [ STEER_GROUPS-1:0] steer_rd_hit_r;
  logic [STEER_LOCAL_W-1:0] steer_rd_addr_r     [STEER_GROUPS];
  logic [        SMP_W-1:0] steer_group_data    [STEER_GROUPS];

  assign steer_load_group = steer_load_addr[STEER_ADDR_W-1-:STEER_GROUP_W];
  assign steer_next_group = steer_next_addr[STEER_ADDR_W-1-:STEER_GROUP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steer_wr_en_r <= '0;
    end else begin
      for (int group = 0; group < STEER_GROUPS; group++) begin
        steer_wr_en_r[group] <= steer_load && (steer_load_group == STEER_GROUP_W'(group));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < STEER_GROUPS; group++) begin
      if (steer_load && (steer_load_group == STEER_GROUP_W'(group))) begin
        steer_wr_addr_r[group] <= steer_load_addr[STEER_LOCAL_W-1:0];
        steer_wr_data_r[group] <= i_ram_wr.data[SMP_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      steer_rd_hit_r <= '0;
    end else begin
      for (int group = 0; group < STEER_GROUPS; group++) begin
        steer_rd_hit_r[group] <= (state_r == MU_STEER) &&
                                 (steer_next_group == STEER_GROUP_W'(group));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == MU_STEER) steer_issue_group_r <= steer_next_group;
    for (int group = 0; group < STEER_GROUPS; group++) begin
      if ((state_r == MU_STEER) && (steer_next_group == STEER_GROUP_W'(group))) begin
        steer_rd_addr_r[group] <= steer_next_addr[STEER_LOCAL_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (steer_rd_en) steer_rd_group_r <= steer_issue_group_r;
  end

  for (genvar group = 0; group < STEER_GROUPS; group++) begin : g_steer
    kr_ram_1r1w #(
        .DEPTH(STEER_GROUP_WORDS),
        .WIDTH(SMP_W)
    ) u_steer_ram (
        .i_clk    (i_clk),
        .i_wr_en  (steer_wr_en_r[group]),
        .i_wr_addr(steer_wr_addr_r[group]),
        .i_wr_data(steer_wr_data_r[group]),
        .i_rd_en  (steer_rd_hit_r[group]),
        .i_rd_addr(steer_rd_addr_r[group]),
        .o_rd_data(steer_group_data[group])
    );
  end

  assign steer_rd_data = steer_group_data[steer_rd_group_r];

  kr_ram_1r1w #(
      .DEPTH(NVEC * NVEC),
      .WIDTH(SMP_W)
  ) u_vec_ram (
      .i_clk    (i_clk),
      .i_wr_en  (conv_valid_r[3]),
      .i_wr_addr(conv_addr_r[3]),
      .i_wr_data(conv_value_r),
      .i_rd_en  (vec_rd_en),
      .i_rd_addr(vec_rd_addr),
      .o_rd_data(vec_rd_data)
  );

  kr_ram_1r1w #(
      .DEPTH(GRID_POINTS),
      .WIDTH(P_W)
  ) u_spec_ram (
      .i_clk    (i_clk),
      .i_wr_en  (spec_wr_en),
      .i_wr_addr(spec_wr_addr),
      .i_wr_data(spec_wr_data),
      .i_rd_en  (spec_rd_en),
      .i_rd_addr(spec_rd_addr),
      .o_rd_data(spec_rd_data)
  );

  // ==========================================================================
  // Steering load and projection
  // ==========================================================================

  logic        [      COUNT_W-1:0] count_r;
  logic        [      GROUP_W-1:0] group_r;
  logic        [STEER_POINT_W-1:0] point_r;
  logic signed [        SMP_W-1:0] steer_r            [NMAC] [STEER_ELEMS];
  logic                            steer_valid_r;
  logic        [       SLOT_W-1:0] steer_slot_r;
  logic                            proj_valid_r;
  logic        [      COUNT_W-1:0] proj_slot_r;
  logic        [         NMAC-1:0] mac_valid;
  logic        [          P_W-1:0] mac_power          [NMAC];
  logic        [         NMAC-1:0] mac_busy;

  // The steering read is issued one cycle after its state, from its own
  // registers, because the read address reaches every macro of the table.
  // The last element is still in place before the projection reads it.
  logic                            steer_issue_r;
  logic        [       SLOT_W-1:0] steer_issue_slot_r;

  assign vec_rd_en   = (state_r == MU_PROJ);
  assign vec_rd_addr = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      steer_issue_r <= 1'b0;
      steer_valid_r <= 1'b0;
      proj_valid_r  <= 1'b0;
    end else begin
      steer_issue_r <= (state_r == MU_STEER);
      steer_valid_r <= steer_issue_r;
      proj_valid_r  <= vec_rd_en;
    end
  end

  assign steer_rd_en = steer_issue_r;

  assign steer_next_addr = {i_steer_bank, point_r, count_r[ELEM_W-1:0]};

  always_ff @(posedge i_clk) begin
    steer_issue_slot_r <= count_r[SLOT_W-1:0];
    steer_slot_r       <= steer_issue_slot_r;
    proj_slot_r        <= count_r;
    if (steer_valid_r) begin
      steer_r[steer_slot_r[SLOT_W-1:ELEM_W]][steer_slot_r[ELEM_W-1:0]] <= $signed(steer_rd_data);
    end
  end

  for (genvar u = 0; u < NMAC; u++) begin : g_mac
    kr_music_mac #(
        .SMP_W(SMP_W),
        .P_W  (P_W)
    ) u_mac (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_valid     (proj_valid_r),
        .i_vec       ($signed(vec_rd_data)),
        .i_steer     (steer_r[u][proj_slot_r[ELEM_W-1:0]]),
        .i_first_elem(proj_slot_r[ELEM_W-1:0] == '0),
        .i_last_elem (proj_slot_r[ELEM_W-1:0] == '1),
        .i_first_vec (proj_slot_r[COUNT_W-1:ELEM_W] == '0),
        .i_last_vec  (proj_slot_r[COUNT_W-1:ELEM_W] == '1),
        .i_noise     (noise_r[proj_slot_r[COUNT_W-1:ELEM_W]]),
        .o_valid     (mac_valid[u]),
        .o_power     (mac_power[u]),
        .o_busy      (mac_busy[u])
    );
  end

  // ==========================================================================
  // Spectrum write, four points per group
  // ==========================================================================

  logic [    P_W-1:0] hold_r         [NMAC];
  logic [ HOLD_W-1:0] hold_count_r;
  logic [GROUP_W-1:0] result_group_r;

  assign spec_wr_en   = (hold_count_r != '0);
  assign spec_wr_addr = {result_group_r, MAC_SEL_W'(NMAC - hold_count_r)};
  assign spec_wr_data = hold_r[MAC_SEL_W'(NMAC-hold_count_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_count_r   <= '0;
      result_group_r <= '0;
    end else if (mac_valid[0]) begin
      hold_count_r <= HOLD_W'(NMAC);
    end else if (hold_count_r != '0) begin
      hold_count_r <= hold_count_r - HOLD_W'(1);
      if (hold_count_r == HOLD_W'(1)) result_group_r <= result_group_r + GROUP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mac_valid[0]) begin
      for (int u = 0; u < NMAC; u++) hold_r[u] <= mac_power[u];
    end
  end

  // ==========================================================================
  // Spectrum scan and peak unit
  // ==========================================================================

  logic peak_start;
  logic peak_done;
  logic scan_valid_r;

  assign spec_rd_en   = (state_r == MU_SCAN);
  assign spec_rd_addr = count_r[GRID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) scan_valid_r <= 1'b0;
    else scan_valid_r <= spec_rd_en;
  end

  kr_music_peak #(
      .P_W   (P_W),
      .STEP_W(STEP_W)
  ) u_peak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start      (peak_start),
      .i_kmax       (kmax_r),
      .i_point_start(point_start_r),
      .i_step       (step),
      .i_meta       (i_meta),
      .i_ctx        (i_ctx),
      .i_log2_nd    (i_log2_nd),
      .i_power_valid(scan_valid_r),
      .i_power      (spec_rd_data),
      .o_rec_valid  (o_rec_valid),
      .i_rec_ready  (i_rec_ready),
      .o_rec        (o_rec),
      .o_done       (peak_done)
  );

  assign o_meta_ready = o_rec_valid && i_rec_ready &&
                        (NUM_SRC_W'(o_rec.rec.src_index) + NUM_SRC_W'(1) == o_rec.rec.num_src);

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= MU_LOAD;
      beat_count_r <= '0;
      rank_count_r <= '0;
      rank_valid_r <= 1'b0;
      rank_issue_r <= 1'b0;
      count_r      <= '0;
      group_r      <= '0;
      point_r      <= '0;
      peak_start   <= 1'b0;
    end else begin
      peak_start   <= 1'b0;
      rank_issue_r <= 1'b0;
      rank_valid_r <= rank_issue_r;
      case (state_r)
        MU_LOAD: begin
          if (load_beat) begin
            beat_count_r <= beat_count_r + BEAT_W'(1);
            if (i_eig.last) begin
              beat_count_r <= '0;
              rank_count_r <= '0;
              state_r      <= MU_RANK;
            end
          end
        end
        MU_RANK: begin
          rank_count_r <= rank_count_r + (RANK_W + 1)'(1);
          rank_issue_r <= !rank_count_r[RANK_W];
          if (rank_count_r[RANK_W]) state_r <= MU_RANK_WAIT;
        end
        MU_RANK_WAIT: begin
          rank_count_r <= rank_count_r + (RANK_W + 1)'(1);
          if (rank_count_r == (RANK_W + 1)'(NVEC + 2)) state_r <= MU_ORDER1;
        end
        MU_ORDER1: state_r <= MU_ORDER2;
        MU_ORDER2: state_r <= MU_ORDER3;
        MU_ORDER3: begin
          state_r <= MU_STEER;
          count_r <= '0;
          group_r <= '0;
          point_r <= point_start_r;
        end
        MU_STEER: begin
          count_r <= count_r + COUNT_W'(1);
          if (count_r[3:0] == 4'd15) point_r <= point_r + STEER_POINT_W'(step);
          if (count_r[SLOT_W-1:0] == '1) begin
            count_r <= '0;
            state_r <= MU_PROJ;
          end
        end
        MU_PROJ: begin
          count_r <= count_r + COUNT_W'(1);
          if (count_r == '1) begin
            count_r <= '0;
            group_r <= group_r + GROUP_W'(1);
            state_r <= (group_r == '1) ? MU_DRAIN : MU_STEER;
          end
        end
        MU_DRAIN: begin
          count_r <= count_r + COUNT_W'(1);
          if (count_r >= COUNT_W'(DRAIN_CYCLES) && mac_busy == '0 && hold_count_r == '0) begin
            count_r    <= '0;
            state_r    <= MU_SCAN;
            peak_start <= 1'b1;
          end
        end
        MU_SCAN: begin
          count_r <= count_r + COUNT_W'(1);
          if (count_r[GRID_W-1:0] == '1) state_r <= MU_PEAK;
        end
        MU_PEAK: begin
          if (peak_done) state_r <= MU_LOAD;
        end
        default:   state_r <= MU_LOAD;
      endcase
    end
  end

  assign o_idle = (state_r == MU_LOAD) && (beat_count_r == '0);

  // Assertions
`ifndef SYNTHESIS
  a_steer_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(steer_wr_en_r));
  a_steer_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(steer_rd_hit_r));
  a_steer_read_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   steer_rd_en == (steer_rd_hit_r != '0));
  a_steer_before_proj :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   steer_valid_r && (state_r == MU_PROJ) |-> count_r <= COUNT_W'(1));
  a_meta_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   state_r == MU_ORDER1 |-> i_meta_valid);
  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   load_beat |-> i_eig.is_vec == (beat_count_r >= BEAT_W'(NVEC)) &&
                   i_eig.last == (beat_count_r == BEAT_W'(BEATS - 1)));
  a_rec_with_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_rec_valid |-> i_meta_valid);
  a_spectrum_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   mac_valid[0] |-> hold_count_r == '0 && mac_valid == '1);
`endif

endmodule
