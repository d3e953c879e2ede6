// ============================================================================
// kr_ingress_ctrl.sv : frame controller and beat serialiser for both lanes
// ============================================================================

module kr_ingress_ctrl
  import kr_pkg::*;
  import kr_ingress_pkg::*;
#(
    parameter int NR_MAX    = kr_pkg::NR_MAX,
    parameter int NR_ADDR_W = $clog2(NR_MAX),
    parameter int SMP_W     = LOG2_NR_MAX
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Frame contexts and arming
    input  frame_cfg_t [       NCTX-1:0]               i_ctx_cfg,
    input  logic                                       i_arm_valid,
    input  logic       [      CTX_W-1:0]               i_arm_ctx,
    output logic                                       o_frame_start,
    output logic       [      CTX_W-1:0]               o_frame_start_ctx,
    input  logic                                       i_acq_abort,
    input  logic       [      CTX_W-1:0]               i_acq_abort_ctx,
    output logic                                       o_acq_end_valid,
    output logic       [      CTX_W-1:0]               o_acq_end_ctx,
    output input_err_e                                 o_acq_end_err,
    output logic       [    INDEX_W-1:0]               o_acq_end_chirp,
    output logic       [     STAT_W-1:0]               o_acq_end_sat_count,
    output logic       [     STAT_W-1:0]               o_acq_end_blank_count,
    output logic                                       o_discard_chirp,
    // Lane FIFO heads
    input  logic       [      NPORT-1:0]               i_head_valid,
    input  beat_t      [      NPORT-1:0]               i_head,
    output logic       [      NPORT-1:0]               o_head_pop,
    input  logic       [      NPORT-1:0]               i_empty,
    input  logic       [      NPORT-1:0]               i_timeout,
    output logic       [      NPORT-1:0]               o_timeout_take,
    output logic                                       o_timing,
    output logic       [  TIMEOUT_W-1:0]               o_timeout,
    // Serialised samples, one channel per cycle and lane
    input  logic                                       i_advance,
    output logic                                       o_smp_valid,
    output logic       [      NPORT-1:0][SAMPLE_W-1:0] o_smp_re,
    output logic       [      NPORT-1:0][SAMPLE_W-1:0] o_smp_im,
    output smp_tag_t                                   o_smp_tag,
    output dc_ctl_t                                    o_smp_dc,
    output logic       [    NR_ADDR_W:0]               o_win_addr,
    // Blanking settings and the frame's exit from the blanking stage
    output logic       [   THRESH_W-1:0]               o_thresh,
    output logic       [    TAPER_W-1:0]               o_taper,
    output logic       [      SMP_W-1:0]               o_smp_last,
    input  logic                                       i_blank_end,
    input  logic       [BLANK_CNT_W-1:0]               i_blank_count
);

  typedef enum logic [1:0] {
    CTRL_HUNT,
    CTRL_ACQ,
    CTRL_FILL,
    CTRL_DRAIN
  } ctrl_state_e;


  function automatic logic is_full_scale(input logic [SAMPLE_W-1:0] value);
    return (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) || (value == {1'b0, {(SAMPLE_W - 1) {1'b1}}});
  endfunction

  ctrl_state_e                  state_r;
  logic        [     CTX_W-1:0] ctx_r;

  // ==========================================================================
  // Frame configuration, latched one cycle after the start pulse
  // ==========================================================================

  logic                         cfg_load_r;
  logic        [     SMP_W-1:0] smp_last_r;
  logic        [   CHIRP_W-1:0] chirp_last_r;
  logic        [      TX_W-1:0] tx_last_r;
  logic                         bank_r;
  logic        [DC_SHIFT_W-1:0] shift_r;
  logic        [ TIMEOUT_W-1:0] timeout_r;
  logic        [  THRESH_W-1:0] thresh_r;
  logic        [   TAPER_W-1:0] taper_r;
  logic                         timing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_last_r   <= '0;
      chirp_last_r <= '0;
      tx_last_r    <= '0;
      bank_r       <= 1'b0;
      shift_r      <= '0;
      timeout_r    <= '0;
      thresh_r     <= '0;
      taper_r      <= '0;
    end else if (cfg_load_r) begin
      smp_last_r   <= SMP_W'((1 << i_ctx_cfg[ctx_r].log2_nr) - 1);
      chirp_last_r <= CHIRP_W'((1 << i_ctx_cfg[ctx_r].log2_nd) - 1);
      tx_last_r    <= i_ctx_cfg[ctx_r].num_tx - TX_W'(1);
      bank_r       <= i_ctx_cfg[ctx_r].rwin_bank;
      shift_r      <= i_ctx_cfg[ctx_r].dc_shift;
      timeout_r    <= i_ctx_cfg[ctx_r].chirp_timeout;
      thresh_r     <= i_ctx_cfg[ctx_r].intf_thresh;
      taper_r      <= i_ctx_cfg[ctx_r].intf_taper;
    end
  end

  assign o_timing   = timing_r;
  assign o_timeout  = timeout_r;
  assign o_thresh   = thresh_r;
  assign o_taper    = taper_r;
  assign o_smp_last = smp_last_r;

  // ==========================================================================
  // Position in the frame
  // ==========================================================================

  logic [  SMP_W-1:0] smp_r;
  logic               group_r;
  logic [   TX_W-1:0] tx_r;
  logic [CHIRP_W-1:0] chirp_r;
  logic [INDEX_W-1:0] index_r;
  logic               at_boundary;
  logic               chirp_end;
  logic               last_chirp;

  assign at_boundary = (smp_r == '0) && !group_r;
  assign chirp_end   = (smp_r == smp_last_r) && group_r;
  assign last_chirp  = (tx_r == tx_last_r) && (chirp_r == chirp_last_r);

  // ==========================================================================
  // Head checks
  // ==========================================================================

  logic       [ NPORT-1:0] marker;
  logic       [ NPORT-1:0] present;
  input_err_e [ NPORT-1:0] lane_err;
  logic       [ NPORT-1:0] candidate;
  logic       [ NPORT-1:0] stray_soc;
  logic       [IDLE_W-1:0] frame_gap_r;

  logic                    arm_valid_r;
  logic       [ CTX_W-1:0] arm_ctx_r;

  // The arm and its frame gap are registered to keep the context select off the
  // start decision. The arm is held until the start, so one cycle costs nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_valid_r <= 1'b0;
      arm_ctx_r   <= '0;
      frame_gap_r <= '0;
    end else begin
      arm_valid_r <= i_arm_valid && !o_frame_start;
      arm_ctx_r   <= i_arm_ctx;
      frame_gap_r <= i_ctx_cfg[i_arm_ctx].frame_gap;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NPORT; lane++) begin
      marker[lane]  = !i_head_valid[lane] && i_empty[lane] && i_timeout[lane];
      present[lane] = i_head_valid[lane] || marker[lane];

      if (marker[lane] || i_head[lane].timeout_before) begin
        lane_err[lane] = at_boundary ? IERR_MISSING : IERR_TIMEOUT;
      end else if (at_boundary && !i_head[lane].soc) begin
        lane_err[lane] = IERR_LONG;
      end else if (at_boundary && (i_head[lane].tx != tx_r)) begin
        lane_err[lane] = IERR_TX_SEQ;
      end else if (!at_boundary && i_head[lane].soc) begin
        lane_err[lane] = IERR_SHORT;
      end else if (i_head[lane].group != group_r) begin
        lane_err[lane] = IERR_GROUP;
      end else begin
        lane_err[lane] = IERR_NONE;
      end

      candidate[lane] = i_head_valid[lane] && arm_valid_r && i_head[lane].soc &&
                        (i_head[lane].tx == '0) && !i_head[lane].group &&
                        (i_head[lane].idle >= frame_gap_r);
      stray_soc[lane] = i_head_valid[lane] && i_head[lane].soc && !candidate[lane];
    end
  end

  // ==========================================================================
  // Step decision
  // ==========================================================================

  logic             beat_valid_r;
  logic             next_valid_r;
  logic       [1:0] beat_chan_r;
  logic             hold;
  logic             ser_free;
  logic             ser_idle;
  logic             both_present;
  logic             input_error;
  input_err_e       error_code;
  logic             abort_r;
  logic             start;
  logic             data_step;
  logic             fill_step;
  logic             step;
  logic             stop;

  assign hold = o_frame_start || cfg_load_r;
  assign ser_free = !next_valid_r && !hold;
  assign ser_idle = !next_valid_r && !beat_valid_r;
  assign both_present = &present;
  assign input_error = both_present && ((lane_err[0] != IERR_NONE) || (lane_err[1] != IERR_NONE));
  assign error_code = (lane_err[0] != IERR_NONE) ? lane_err[0] : lane_err[1];

  assign start = (state_r == CTRL_HUNT) && (&candidate) && ser_idle;
  assign stop = (state_r == CTRL_ACQ) && (input_error || abort_r);
  assign data_step = (state_r == CTRL_ACQ) && both_present && !input_error && !abort_r && ser_free;
  assign fill_step = (state_r == CTRL_FILL) && ser_free;
  assign step = start || data_step || fill_step;

  always_comb begin
    o_head_pop     = '0;
    o_timeout_take = '0;
    if (start || data_step) begin
      o_head_pop = '1;
    end else if (state_r == CTRL_HUNT) begin
      for (int lane = 0; lane < NPORT; lane++) begin
        o_head_pop[lane] = i_head_valid[lane] && (!candidate[lane] || stray_soc[1-lane]);
      end
    end
    if ((state_r == CTRL_HUNT) || stop) o_timeout_take = marker;
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================

  logic                     frame_end;
  logic                     stopped_r;
  input_err_e               err_r;
  logic       [INDEX_W-1:0] err_index_r;

  assign frame_end = (data_step && chirp_end && last_chirp) || (fill_step && chirp_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= CTRL_HUNT;
      ctx_r         <= '0;
      o_frame_start <= 1'b0;
      cfg_load_r    <= 1'b0;
      timing_r      <= 1'b0;
      abort_r       <= 1'b0;
      stopped_r     <= 1'b0;
      err_r         <= IERR_NONE;
      err_index_r   <= '0;
    end else begin
      o_frame_start <= start;
      cfg_load_r    <= o_frame_start;

      if (start) begin
        state_r   <= CTRL_ACQ;
        ctx_r     <= arm_ctx_r;
        stopped_r <= 1'b0;
        err_r     <= IERR_NONE;
      end else if (stop) begin
        state_r     <= CTRL_FILL;
        stopped_r   <= 1'b1;
        err_r       <= input_error ? error_code : IERR_NONE;
        err_index_r <= index_r;
      end else if (frame_end) begin
        state_r <= CTRL_DRAIN;
      end else if (i_blank_end) begin
        state_r <= CTRL_HUNT;
      end

      if (cfg_load_r) timing_r <= 1'b1;
      else if (state_r != CTRL_ACQ) timing_r <= 1'b0;

      if (state_r != CTRL_ACQ) abort_r <= 1'b0;
      else if (i_acq_abort && (i_acq_abort_ctx == ctx_r)) abort_r <= 1'b1;
    end
  end

  assign o_frame_start_ctx = ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_r   <= '0;
      group_r <= 1'b0;
      tx_r    <= '0;
      chirp_r <= '0;
      index_r <= '0;
    end else if (start) begin
      smp_r   <= '0;
      group_r <= 1'b1;
      tx_r    <= '0;
      chirp_r <= '0;
      index_r <= '0;
    end else if (data_step || fill_step) begin
      group_r <= !group_r;
      if (chirp_end) begin
        smp_r   <= '0;
        index_r <= index_r + 1'b1;
        if (tx_r == tx_last_r) begin
          tx_r    <= '0;
          chirp_r <= chirp_r + 1'b1;
        end else begin
          tx_r <= tx_r + 1'b1;
        end
      end else if (group_r) begin
        smp_r <= smp_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Saturation count and end report
  // ==========================================================================

  logic [  SAT_INC_W-1:0] sat_inc;
  logic [  SAT_INC_W-1:0] sat_inc_r;
  logic [  SAT_CNT_W-1:0] sat_count_r;
  logic                   end_r;
  logic                   discard_r;
  logic [BLANK_CNT_W-1:0] blank_count_r;

  always_comb begin
    sat_inc = '0;
    for (int lane = 0; lane < NPORT; lane++) begin
      for (int chan = 0; chan < GROUP_CH; chan++) begin
        if (is_full_scale(
                i_head[lane].data[2*SAMPLE_W*chan+:SAMPLE_W]
            ) || is_full_scale(
                i_head[lane].data[2*SAMPLE_W*chan+SAMPLE_W+:SAMPLE_W]
            )) begin
          sat_inc = sat_inc + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_inc_r       <= '0;
      sat_count_r     <= '0;
      end_r           <= 1'b0;
      discard_r       <= 1'b0;
      o_acq_end_valid <= 1'b0;
      o_acq_end_ctx   <= '0;
      o_acq_end_err   <= IERR_NONE;
      o_acq_end_chirp <= '0;
      blank_count_r   <= '0;
    end else begin
      sat_inc_r <= (start || data_step) ? sat_inc : '0;
      sat_count_r <= start ? '0 : sat_count_r + SAT_CNT_W'(sat_inc_r);
      end_r <= frame_end;
      discard_r       <= (state_r == CTRL_HUNT) && o_head_pop[0] && !start && i_head[0].soc &&
                         !arm_valid_r;
      o_acq_end_valid <= (state_r == CTRL_DRAIN) && i_blank_end;
      if (i_blank_end) blank_count_r <= i_blank_count;
      if (end_r) begin
        o_acq_end_ctx   <= ctx_r;
        o_acq_end_err   <= err_r;
        o_acq_end_chirp <= stopped_r ? err_index_r : index_r;
      end
    end
  end

  assign o_acq_end_sat_count   = STAT_W'(sat_count_r);
  assign o_acq_end_blank_count = STAT_W'(blank_count_r);
  assign o_discard_chirp       = discard_r;

  // ==========================================================================
  // Beat serialiser
  // ==========================================================================

  // A step fills the next-beat register, so the step decision and the FIFO
  // pop never wait for the lane pipeline's advance. A frame starts only on an
  // empty serialiser, and its second step waits for its configuration, because
  // the step counters and the sample register both read it.
  typedef struct packed {
    logic [NPORT-1:0][AXIS_DATA_W-1:0] data;
    logic                              fill;
    logic                              first;
    logic                              sop;
    logic                              eop;
    logic                              eof;
    logic                              group;
    logic [TX_W-1:0]                   tx;
    logic [CHIRP_W-1:0]                chirp;
    logic [SMP_W-1:0]                  smp;
  } ser_beat_t;

  ser_beat_t next_r;
  ser_beat_t beat_r;
  ser_beat_t step_beat;
  logic      shift_out;
  logic      beat_done;

  assign shift_out = i_advance && beat_valid_r && !hold;
  assign beat_done = !beat_valid_r || (shift_out && (beat_chan_r == 2'd3));

  always_comb begin
    for (int lane = 0; lane < NPORT; lane++) begin
      step_beat.data[lane] = fill_step ? '0 : i_head[lane].data;
    end
    step_beat.fill  = fill_step;
    step_beat.first = start || ((index_r == '0) && (smp_r == '0));
    step_beat.sop   = start || at_boundary;
    step_beat.eop   = !start && chirp_end;
    step_beat.eof   = !start && chirp_end && (fill_step || last_chirp);
    step_beat.group = !start && group_r;
    step_beat.tx    = start ? '0 : tx_r;
    step_beat.chirp = start ? '0 : chirp_r;
    step_beat.smp   = start ? '0 : smp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      beat_valid_r <= 1'b0;
      beat_chan_r  <= '0;
    end else begin
      if (step) next_valid_r <= 1'b1;
      else if (beat_done) next_valid_r <= 1'b0;

      if (beat_done) begin
        beat_valid_r <= next_valid_r;
        beat_chan_r  <= '0;
      end else if (shift_out) begin
        beat_chan_r <= beat_chan_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!next_valid_r) next_r <= step_beat;
    if (beat_done) beat_r <= next_r;
  end

  // ==========================================================================
  // Sample register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_smp_valid <= 1'b0;
    end else if (i_advance) begin
      o_smp_valid <= beat_valid_r && !hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int lane = 0; lane < NPORT; lane++) begin
        o_smp_re[lane] <= beat_r.data[lane][2*SAMPLE_W*beat_chan_r+:SAMPLE_W];
        o_smp_im[lane] <= beat_r.data[lane][2*SAMPLE_W*beat_chan_r+SAMPLE_W+:SAMPLE_W];
      end
      o_smp_tag.ch    <= {beat_r.group, beat_chan_r};
      o_smp_tag.tx    <= beat_r.tx;
      o_smp_tag.chirp <= beat_r.chirp;
      o_smp_tag.sop   <= beat_r.sop && (beat_chan_r == 2'd0);
      o_smp_tag.eop   <= beat_r.eop && (beat_chan_r == 2'd3);
      o_smp_tag.eof   <= beat_r.eof && (beat_chan_r == 2'd3);
      o_smp_tag.ctx   <= ctx_r;
      o_smp_dc.fill   <= beat_r.fill;
      o_smp_dc.first  <= beat_r.first;
      o_smp_dc.shift  <= shift_r;
      o_win_addr      <= {bank_r, NR_ADDR_W'(beat_r.smp)};
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic frame_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) frame_open_r <= 1'b0;
    else if (o_frame_start) frame_open_r <= 1'b1;
    else if (o_acq_end_valid) frame_open_r <= 1'b0;
  end

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({start, data_step, fill_step}));
  a_step_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> !next_valid_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !beat_valid_r);

  a_pop_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r != CTRL_HUNT) |-> (o_head_pop == '0) || (o_head_pop == '1));
  a_pop_only_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == CTRL_ACQ) && (o_head_pop != '0) |-> data_step);
  a_no_pop_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CTRL_FILL) |-> o_head_pop == '0);
  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |-> !frame_open_r);
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_end_valid |-> frame_open_r);
  a_blank_end_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blank_end |-> state_r == CTRL_DRAIN);
  a_eof_ends_chirp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_end |-> chirp_end);
  a_counters_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((state_r == CTRL_ACQ) || (state_r == CTRL_FILL)) && !hold |-> (smp_r <= smp_last_r) && (tx_r <= tx_last_r) &&
                   (chirp_r <= chirp_last_r));
`endif

endmodule
