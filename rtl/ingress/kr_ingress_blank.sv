// ============================================================================
// kr_ingress_blank.sv : tapered interference blanking of both lanes
// ============================================================================

module kr_ingress_blank
  import kr_pkg::*;
  import kr_ingress_pkg::*;
#(
    parameter int NR_MAX    = kr_pkg::NR_MAX,
    parameter int NR_ADDR_W = $clog2(NR_MAX)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Frame settings, stable while the frame is in the stage
    input  logic     [    TAPER_W-1:0]               i_taper,
    input  logic     [LOG2_NR_MAX-1:0]               i_smp_last,
    // Samples from the envelope detector
    input  logic                                     i_valid,
    output logic                                     o_ready,
    input  logic     [      NPORT-1:0][DC_OUT_W-1:0] i_re,
    input  logic     [      NPORT-1:0][DC_OUT_W-1:0] i_im,
    input  smp_tag_t                                 i_tag,
    input  logic     [    NR_ADDR_W:0]               i_addr,
    input  logic                                     i_over,
    // Blanked samples to the window
    input  logic                                     i_advance,
    output logic                                     o_valid,
    output logic     [      NPORT-1:0][DC_OUT_W-1:0] o_re,
    output logic     [      NPORT-1:0][DC_OUT_W-1:0] o_im,
    output smp_tag_t                                 o_tag,
    output logic     [    NR_ADDR_W:0]               o_win_addr,
    // Frame end
    output logic                                     o_end,
    output logic     [BLANK_CNT_W-1:0]               o_blank_count
);

  localparam int WORDS_W = DELAY_ADDR_W + 1;
  localparam int DATA_W = 2 * DC_OUT_W;
  localparam int INFO_W = $bits(slot_info_t);
  localparam int KNOWN_DELAY = 3;
  localparam int PENDING_W = 3;
  localparam int AHEAD_W = SLOT_W + 1;
  localparam int QUEUE_COUNT_W = $clog2(SLOTS + 1);
  localparam logic [DIST_W-1:0] DIST_NONE = DIST_W'(SLOTS);
  localparam logic [CH_W-1:0] CH_LAST = CH_W'(LANE_CH - 1);
  localparam logic [BLANK_CNT_W-1:0] COUNT_STEP = BLANK_CNT_W'(NPORT * LANE_CH);

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic       [     WORDS_W-1:0] words_r;
  logic       [DELAY_ADDR_W-1:0] wr_ptr_r;
  logic                          write;
  logic                          wr_first;
  logic                          wr_last;
  logic                          flag_acc_r;
  logic                          sop_acc_r;
  logic                          prev_flag_r;
  logic                          slot_flag;
  slot_info_t                    wr_info;
  logic                          push;

  assign o_ready   = (words_r != WORDS_W'(DELAY_WORDS));
  assign write     = i_valid && o_ready;
  assign wr_first  = (wr_ptr_r[CH_W-1:0] == '0);
  assign wr_last   = (wr_ptr_r[CH_W-1:0] == CH_LAST);
  assign slot_flag = flag_acc_r || i_over;

  always_comb begin
    wr_info.flag  = slot_flag;
    wr_info.sop   = sop_acc_r;
    wr_info.eop   = i_tag.eop;
    wr_info.eof   = i_tag.eof;
    wr_info.tx    = i_tag.tx;
    wr_info.chirp = i_tag.chirp;
    wr_info.ctx   = i_tag.ctx;
    wr_info.addr  = (LOG2_NR_MAX + 1)'(i_addr);
  end

  // A run starts on a flagged sample time whose predecessor in the chirp is not
  assign push = write && wr_last && slot_flag && (!prev_flag_r || sop_acc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      flag_acc_r  <= 1'b0;
      sop_acc_r   <= 1'b0;
      prev_flag_r <= 1'b0;
    end else if (write) begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
      if (wr_first) begin
        flag_acc_r <= i_over;
        sop_acc_r  <= i_tag.sop;
      end else begin
        flag_acc_r <= slot_flag;
      end
      if (wr_last) prev_flag_r <= slot_flag;
    end
  end

  // Sample times become known a few cycles after their last word, so that a
  // run start pushed with them is already at the queue output when they leave.
  logic [KNOWN_DELAY-1:0] known_done_r;
  logic [KNOWN_DELAY-1:0] known_eop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_done_r <= '0;
      known_eop_r  <= '0;
    end else begin
      known_done_r <= {known_done_r[KNOWN_DELAY-2:0], write && wr_last};
      known_eop_r  <= {known_eop_r[KNOWN_DELAY-2:0], write && wr_last && i_tag.eop};
    end
  end

  // ==========================================================================
  // Delay line and sample-time RAMs
  // ==========================================================================

  logic       [DELAY_ADDR_W-1:0]             rd_ptr_r;
  logic                                      issue;
  logic                                      release_slot;
  slot_info_t                                rd_info;
  logic       [       NPORT-1:0][DATA_W-1:0] rd_data;

  // The delay is a ring written and read in order, so word pairs on a
  // one-port RAM give it a read and a write in every cycle
  for (genvar lane = 0; lane < NPORT; lane++) begin : g_delay
    logic [DELAY_ADDR_W-1:0] lane_wr_ptr_r;
    logic [DELAY_ADDR_W-1:0] lane_rd_ptr_r;

    // Each delay line keeps its own copy of the pointers, so that synthesis
    // gives the macros of each lane their own address nets. Shared pointers
    // put one unbuffered net on the macros of both lanes.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_wr_ptr_r <= '0;
        lane_rd_ptr_r <= '0;
      end else begin
        if (write) lane_wr_ptr_r <= lane_wr_ptr_r + 1'b1;
        if (issue) lane_rd_ptr_r <= lane_rd_ptr_r + 1'b1;
      end
    end

    kr_ram_pair #(
        .DEPTH(DELAY_WORDS),
        .WIDTH(DATA_W)
    ) u_delay_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (write),
        .i_wr_addr(lane_wr_ptr_r),
        .i_wr_data({i_re[lane], i_im[lane]}),
        .i_rd_en  (issue),
        .i_rd_addr(lane_rd_ptr_r),
        .o_rd_data(rd_data[lane])
    );
  end

  kr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write && wr_last),
      .i_wr_addr(wr_ptr_r[DELAY_ADDR_W-1:CH_W]),
      .i_wr_data(wr_info),
      .i_rd_en  (release_slot),
      .i_rd_addr(rd_ptr_r[DELAY_ADDR_W-1:CH_W]),
      .o_rd_data(rd_info)
  );

  // ==========================================================================
  // Run-start queue
  // ==========================================================================

  logic                     queue_ready;
  logic                     queue_valid;
  logic [       SLOT_W-1:0] queue_head;
  logic                     queue_pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  kr_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(queue_ready),
      .i_data (wr_ptr_r[DELAY_ADDR_W-1:CH_W]),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // ==========================================================================
  // Release
  // ==========================================================================

  // A sample time leaves once the next i_taper sample times are known or its
  // chirp has entered completely.
  logic [  AHEAD_W-1:0] ahead_count_r;
  logic [PENDING_W-1:0] pending_r;
  logic                 valid_1_r;
  logic [     CH_W-1:0] ch_1_r;
  logic [   SLOT_W-1:0] slot_1_r;
  logic                 eop_leaves;
  logic                 issue_ok_r;
  logic                 release_ok_r;

  assign issue        = i_advance && issue_ok_r;
  assign release_slot = i_advance && release_ok_r;
  assign eop_leaves   = i_advance && valid_1_r && (ch_1_r == '0) && rd_info.eop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r      <= '0;
      words_r       <= '0;
      ahead_count_r <= '0;
      pending_r     <= '0;
    end else begin
      if (issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      words_r <= words_r + WORDS_W'(write) - WORDS_W'(issue);
      ahead_count_r <= ahead_count_r + AHEAD_W'(known_done_r[KNOWN_DELAY-1]) -
                       AHEAD_W'(release_slot);
      pending_r <= pending_r + PENDING_W'(known_eop_r[KNOWN_DELAY-1]) - PENDING_W'(eop_leaves);
    end
  end

  // Release decision for the next cycle
  logic [  AHEAD_W-1:0] ahead_known;
  logic [PENDING_W-1:0] pending_known;
  logic                 ahead_ok_keep;
  logic                 ahead_ok_drop;
  logic                 pending_ok_keep;
  logic                 pending_ok_drop;
  logic                 next_ok;
  logic                 next_mid;

  assign ahead_known     = ahead_count_r + AHEAD_W'(known_done_r[KNOWN_DELAY-1]);
  assign pending_known   = pending_r + PENDING_W'(known_eop_r[KNOWN_DELAY-1]);
  assign ahead_ok_keep   = (ahead_known > AHEAD_W'(i_taper));
  assign ahead_ok_drop   = ((ahead_known - 1'b1) > AHEAD_W'(i_taper));
  assign pending_ok_keep = (pending_known != '0);
  assign pending_ok_drop = ((pending_known - 1'b1) != '0);

  always_comb begin
    next_ok = release_slot ? ahead_ok_drop : ahead_ok_keep;
    if (eop_leaves) next_ok = next_ok || pending_ok_drop;
    else next_ok = next_ok || pending_ok_keep;

    if (issue) next_mid = (CH_W'(rd_ptr_r[CH_W-1:0] + 1'b1) != '0);
    else next_mid = (rd_ptr_r[CH_W-1:0] != '0);
  end

  // The compare against i_taper is made a cycle early and registered, because
  // the release enable drives the delay-line macro addresses. The taper only
  // changes between frames, with the delay line empty and the compare false
  // for any taper, so the early sample gives the same decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ok_r   <= 1'b0;
      release_ok_r <= 1'b0;
    end else begin
      issue_ok_r   <= next_mid || next_ok;
      release_ok_r <= !next_mid && next_ok;
    end
  end

  // ==========================================================================
  // Word pipeline
  // ==========================================================================

  typedef struct packed {
    smp_tag_t                       tag;
    logic [NR_ADDR_W:0]             addr;
    logic [NPORT-1:0][DC_OUT_W-1:0] re;
    logic [NPORT-1:0][DC_OUT_W-1:0] im;
  } word_t;

  localparam int GAIN_STAGES = 5;

  word_t                   word_1;
  logic  [GAIN_STAGES-1:0] valid_g_r;
  word_t                   word_g_r   [GAIN_STAGES];
  logic  [GAIN_STAGES-2:0] first_ch_g;

  always_comb begin
    word_1.tag.ch    = ch_1_r;
    word_1.tag.tx    = rd_info.tx;
    word_1.tag.chirp = rd_info.chirp;
    word_1.tag.sop   = rd_info.sop && (ch_1_r == '0);
    word_1.tag.eop   = rd_info.eop && (ch_1_r == CH_LAST);
    word_1.tag.eof   = rd_info.eof && (ch_1_r == CH_LAST);
    word_1.tag.ctx   = rd_info.ctx;
    word_1.addr      = rd_info.addr[NR_ADDR_W:0];
    for (int lane = 0; lane < NPORT; lane++) begin
      word_1.re[lane] = rd_data[lane][DATA_W-1:DC_OUT_W];
      word_1.im[lane] = rd_data[lane][DC_OUT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      word_g_r[0] <= word_1;
      for (int stage = 1; stage < GAIN_STAGES; stage++) begin
        word_g_r[stage] <= word_g_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_g_r <= '0;
    end else if (i_advance) begin
      valid_1_r <= issue;
      valid_g_r <= {valid_g_r[GAIN_STAGES-2:0], valid_1_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      ch_1_r   <= rd_ptr_r[CH_W-1:0];
      slot_1_r <= rd_ptr_r[DELAY_ADDR_W-1:CH_W];
    end
  end

  // The gain stages load on the first channel of a sample time and hold for
  // the other seven, which follow it through the same stages.
  logic enter_1;

  assign enter_1 = i_advance && valid_1_r && (ch_1_r == '0);
  for (genvar stage = 0; stage < GAIN_STAGES - 1; stage++) begin : g_first
    assign first_ch_g[stage] = i_advance && valid_g_r[stage] && (word_g_r[stage].tag.ch == '0);
  end

  // ==========================================================================
  // Gain stage 1: distances behind and to the next run
  // ==========================================================================

  logic [     DIST_W-1:0] behind_r;
  logic                   flag_1_r;
  logic                   first_1_r;
  logic                   run_ahead_1_r;
  logic [     SLOT_W-1:0] run_dist_1_r;
  logic [LOG2_NR_MAX-1:0] remaining_1_r;
  logic [     SLOT_W-1:0] head_dist;

  assign head_dist = queue_head - slot_1_r;
  assign queue_pop = enter_1 && queue_valid && (queue_head == slot_1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      behind_r <= DIST_NONE;
    end else if (enter_1) begin
      if (rd_info.flag) behind_r <= '0;
      else if (rd_info.sop || (behind_r == DIST_NONE)) behind_r <= DIST_NONE;
      else behind_r <= behind_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter_1) begin
      flag_1_r      <= rd_info.flag;
      first_1_r     <= rd_info.sop && (rd_info.tx == '0) && (rd_info.chirp == '0);
      run_ahead_1_r <= queue_valid && (queue_head != slot_1_r);
      run_dist_1_r  <= head_dist;
      remaining_1_r <= i_smp_last - LOG2_NR_MAX'(rd_info.addr[NR_ADDR_W-1:0]);
    end
  end

  // ==========================================================================
  // Gain stage 2: distance ahead within the chirp
  // ==========================================================================

  logic              flag_2_r;
  logic              first_2_r;
  logic [DIST_W-1:0] behind_2_r;
  logic [DIST_W-1:0] ahead_2_r;

  always_ff @(posedge i_clk) begin
    if (first_ch_g[0]) begin
      flag_2_r   <= flag_1_r;
      first_2_r  <= first_1_r;
      behind_2_r <= behind_r;
      if (run_ahead_1_r && (LOG2_NR_MAX'(run_dist_1_r) <= remaining_1_r)) begin
        ahead_2_r <= DIST_W'(run_dist_1_r);
      end else begin
        ahead_2_r <= DIST_NONE;
      end
    end
  end

  // ==========================================================================
  // Gain stage 3: nearest flagged sample time
  // ==========================================================================

  logic              flag_3_r;
  logic              first_3_r;
  logic [DIST_W-1:0] dist_3_r;

  always_ff @(posedge i_clk) begin
    if (first_ch_g[1]) begin
      flag_3_r  <= flag_2_r;
      first_3_r <= first_2_r;
      if (flag_2_r) dist_3_r <= '0;
      else if (ahead_2_r < behind_2_r) dist_3_r <= ahead_2_r;
      else dist_3_r <= behind_2_r;
    end
  end

  // ==========================================================================
  // Gain stage 4: taper phase
  // ==========================================================================

  localparam int PHASE_PRODUCT_W = SLOT_W + STEP_W;

  logic [     STEP_W-1:0] step;
  logic [     STEP_W-1:0] step_r;
  logic                   first_4_r;
  logic                   zero_4_r;
  logic                   pass_4_r;
  logic [     SLOT_W-1:0] phase_4_r;
  logic                   blanked;
  logic [BLANK_CNT_W-1:0] count_r;

  // The step depends only on the frame's taper length
  always_ff @(posedge i_clk) begin
    step_r <= step;
  end

  assign blanked = (dist_3_r <= DIST_W'(i_taper));

  always_ff @(posedge i_clk) begin
    if (first_ch_g[2]) begin
      first_4_r <= first_3_r;
      zero_4_r <= (dist_3_r == '0);
      pass_4_r <= !blanked;
      phase_4_r <= SLOT_W'((PHASE_PRODUCT_W'(dist_3_r[SLOT_W-1:0]) * PHASE_PRODUCT_W'(step_r)) >>
                          PHASE_SHIFT);
    end
  end


  // ==========================================================================
  // Gain stage 5: raised-cosine gain and blanked count
  // ==========================================================================

  logic [GAIN_W-1:0] table_gain;
  logic [GAIN_W-1:0] gain_5_r;
  logic              pass_5_r;

  kr_ingress_taper_rom u_taper_rom (
      .i_taper(i_taper),
      .o_step (step),
      .i_phase(phase_4_r),
      .o_gain (table_gain)
  );

  always_ff @(posedge i_clk) begin
    if (first_ch_g[3]) begin
      gain_5_r <= zero_4_r ? '0 : table_gain;
      pass_5_r <= pass_4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (first_ch_g[3]) begin
      count_r <= (first_4_r ? '0 : count_r) + (pass_4_r ? '0 : COUNT_STEP);
    end
  end

  assign o_blank_count = count_r;

  // ==========================================================================
  // Multiply stages 1 to 3: product and rounding decision
  // ==========================================================================

  localparam int NCOMP = 2 * NPORT;
  localparam int MUL_STAGES = 3;

  logic signed [  DC_OUT_W-1:0] y_5       [     NCOMP];
  logic signed [  DC_OUT_W-1:0] floor_m3  [     NCOMP];
  logic                         up_m3     [     NCOMP];
  logic        [MUL_STAGES-1:0] valid_m_r;
  word_t                        word_m_r  [MUL_STAGES];
  logic        [MUL_STAGES-1:0] pass_m_r;

  always_comb begin
    for (int lane = 0; lane < NPORT; lane++) begin
      y_5[2*lane]   = signed'(word_g_r[GAIN_STAGES-1].re[lane]);
      y_5[2*lane+1] = signed'(word_g_r[GAIN_STAGES-1].im[lane]);
    end
  end

  kr_ingress_mul #(
      .NCOMP (NCOMP),
      .Y_W   (DC_OUT_W),
      .COEF_W(GAIN_W),
      .ROUND (GAIN_FRAC)
  ) u_mul (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_y      (y_5),
      .i_coef   (gain_5_r),
      .o_floor  (floor_m3),
      .o_up     (up_m3)
  );

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      word_m_r[0] <= word_g_r[GAIN_STAGES-1];
      pass_m_r[0] <= pass_5_r;
      for (int stage = 1; stage < MUL_STAGES; stage++) begin
        word_m_r[stage] <= word_m_r[stage-1];
        pass_m_r[stage] <= pass_m_r[stage-1];
      end
    end
  end

  // The window coefficient is read with the address of the second stage
  assign o_win_addr = word_m_r[1].addr;

  // ==========================================================================
  // Multiply stage 4: round
  // ==========================================================================

  logic                               valid_m4_r;
  smp_tag_t                           tag_m4_r;
  logic     [NPORT-1:0][DC_OUT_W-1:0] re_m4_r;
  logic     [NPORT-1:0][DC_OUT_W-1:0] im_m4_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_m4_r <= word_m_r[MUL_STAGES-1].tag;
      for (int lane = 0; lane < NPORT; lane++) begin
        if (pass_m_r[MUL_STAGES-1]) begin
          re_m4_r[lane] <= word_m_r[MUL_STAGES-1].re[lane];
          im_m4_r[lane] <= word_m_r[MUL_STAGES-1].im[lane];
        end else begin
          re_m4_r[lane] <= floor_m3[2*lane] + DC_OUT_W'(up_m3[2*lane]);
          im_m4_r[lane] <= floor_m3[2*lane+1] + DC_OUT_W'(up_m3[2*lane+1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_m_r  <= '0;
      valid_m4_r <= 1'b0;
    end else if (i_advance) begin
      valid_m_r  <= {valid_m_r[MUL_STAGES-2:0], valid_g_r[GAIN_STAGES-1]};
      valid_m4_r <= valid_m_r[MUL_STAGES-1];
    end
  end

  assign o_valid = valid_m4_r;
  assign o_re    = re_m4_r;
  assign o_im    = im_m4_r;
  assign o_tag   = tag_m4_r;
  assign o_end   = i_advance && valid_m4_r && tag_m4_r.eof;

  // Assertions
`ifndef SYNTHESIS
  logic release_ok_now;

  assign release_ok_now = (ahead_count_r > AHEAD_W'(i_taper)) || (pending_r != '0);

  a_input_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_ready |=> i_valid && $stable(
      {i_re, i_im, i_tag, i_addr, i_over}
  ));
  a_write_in_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write |-> i_tag.ch == wr_ptr_r[CH_W-1:0]);
  a_delay_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) words_r <= WORDS_W'(DELAY_WORDS));
  a_release_entered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_slot |-> ahead_count_r != '0);
  a_issue_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> words_r != '0);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push |-> queue_ready && (queue_count < QUEUE_COUNT_W'(SLOTS)));
  a_head_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> rd_info.flag);
  a_head_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   enter_1 && queue_valid |-> WORDS_W'({head_dist, CH_LAST}) <= words_r);
  a_gain_zero_on_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_ch_g[2] |-> (dist_3_r == '0) == flag_3_r);
  a_release_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {issue_ok_r, release_ok_r} ==
                   {(rd_ptr_r[CH_W-1:0] != '0) || release_ok_now,
                    (rd_ptr_r[CH_W-1:0] == '0) && release_ok_now});
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PENDING_W'(4));

  for (genvar lane = 0; lane < NPORT; lane++) begin : g_copies
    a_pointer_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (g_delay[lane].lane_wr_ptr_r == wr_ptr_r) &&
                     (g_delay[lane].lane_rd_ptr_r == rd_ptr_r));
  end
`endif

endmodule
