// ============================================================================
// kr_ingress.sv : sample ingress, two lanes of eight channels
// ============================================================================

module kr_ingress
  import kr_pkg::*;
  import kr_ingress_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // AXI4-Stream sample ports
    input  logic        [  NPORT-1:0]                  i_axis_tvalid,
    output logic        [  NPORT-1:0]                  o_axis_tready,
    input  logic        [  NPORT-1:0][AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic        [  NPORT-1:0][AXIS_USER_W-1:0] i_axis_tuser,
    // Frame contexts and arming
    input  frame_cfg_t  [   NCTX-1:0]                  i_ctx_cfg,
    input  logic                                       i_arm_valid,
    input  logic        [  CTX_W-1:0]                  i_arm_ctx,
    output logic                                       o_frame_start,
    output logic        [  CTX_W-1:0]                  o_frame_start_ctx,
    input  logic                                       i_acq_abort,
    input  logic        [  CTX_W-1:0]                  i_acq_abort_ctx,
    // End of a frame's input, normal or by an input error
    output logic                                       o_acq_end_valid,
    output logic        [  CTX_W-1:0]                  o_acq_end_ctx,
    output input_err_e                                 o_acq_end_err,
    output logic        [INDEX_W-1:0]                  o_acq_end_chirp,
    output logic        [ STAT_W-1:0]                  o_acq_end_sat_count,
    output logic        [ STAT_W-1:0]                  o_acq_end_blank_count,
    output logic                                       o_discard_chirp,
    // Range window load
    input  logic                                       i_ram_wr_valid,
    input  cfg_ram_wr_t                                i_ram_wr,
    // To kr_rfft
    output logic        [  NPORT-1:0]                  o_smp_valid,
    input  logic        [  NPORT-1:0]                  i_smp_ready,
    output lane_smp_t   [  NPORT-1:0]                  o_smp
);

  localparam int NR_ADDR_W = $clog2(NR_MAX);

  // ==========================================================================
  // Ports and lane FIFOs
  // ==========================================================================

  logic  [    NPORT-1:0] head_valid;
  beat_t [    NPORT-1:0] head;
  logic  [    NPORT-1:0] head_pop;
  logic  [    NPORT-1:0] fifo_empty;
  logic  [    NPORT-1:0] timeout_flag;
  logic  [    NPORT-1:0] timeout_take;
  logic                  timing;
  logic  [TIMEOUT_W-1:0] timeout_limit;

  for (genvar port = 0; port < NPORT; port++) begin : g_port
    kr_ingress_port u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_tvalid      (i_axis_tvalid[port]),
        .o_tready      (o_axis_tready[port]),
        .i_tdata       (i_axis_tdata[port]),
        .i_tuser       (i_axis_tuser[port]),
        .i_timing      (timing),
        .i_timeout     (timeout_limit),
        .o_head_valid  (head_valid[port]),
        .o_head        (head[port]),
        .i_head_pop    (head_pop[port]),
        .o_empty       (fifo_empty[port]),
        .o_timeout     (timeout_flag[port]),
        .i_timeout_take(timeout_take[port])
    );
  end

  // ==========================================================================
  // Frame controller
  // ==========================================================================

  logic                                     advance_up;
  logic                                     advance_down;
  logic                                     smp_valid;
  logic     [      NPORT-1:0][SAMPLE_W-1:0] smp_re;
  logic     [      NPORT-1:0][SAMPLE_W-1:0] smp_im;
  smp_tag_t                                 smp_tag;
  dc_ctl_t                                  smp_dc;
  logic     [    NR_ADDR_W:0]               win_addr;
  logic     [   THRESH_W-1:0]               thresh;
  logic     [    TAPER_W-1:0]               taper;
  logic     [LOG2_NR_MAX-1:0]               frame_smp_last;
  logic                                     blank_end;
  logic     [BLANK_CNT_W-1:0]               blank_count;

  kr_ingress_ctrl #(
      .NR_MAX(NR_MAX)
  ) u_ctrl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ctx_cfg            (i_ctx_cfg),
      .i_arm_valid          (i_arm_valid),
      .i_arm_ctx            (i_arm_ctx),
      .o_frame_start        (o_frame_start),
      .o_frame_start_ctx    (o_frame_start_ctx),
      .i_acq_abort          (i_acq_abort),
      .i_acq_abort_ctx      (i_acq_abort_ctx),
      .o_acq_end_valid      (o_acq_end_valid),
      .o_acq_end_ctx        (o_acq_end_ctx),
      .o_acq_end_err        (o_acq_end_err),
      .o_acq_end_chirp      (o_acq_end_chirp),
      .o_acq_end_sat_count  (o_acq_end_sat_count),
      .o_acq_end_blank_count(o_acq_end_blank_count),
      .o_discard_chirp      (o_discard_chirp),
      .i_head_valid         (head_valid),
      .i_head               (head),
      .o_head_pop           (head_pop),
      .i_empty              (fifo_empty),
      .i_timeout            (timeout_flag),
      .o_timeout_take       (timeout_take),
      .o_timing             (timing),
      .o_timeout            (timeout_limit),
      .i_advance            (advance_up),
      .o_smp_valid          (smp_valid),
      .o_smp_re             (smp_re),
      .o_smp_im             (smp_im),
      .o_smp_tag            (smp_tag),
      .o_smp_dc             (smp_dc),
      .o_win_addr           (win_addr),
      .o_thresh             (thresh),
      .o_taper              (taper),
      .o_smp_last           (frame_smp_last),
      .i_blank_end          (blank_end),
      .i_blank_count        (blank_count)
  );

  // ==========================================================================
  // DC removal
  // ==========================================================================

  localparam int DC_STAGES = 4;

  logic     [  NPORT-1:0]               dc_valid;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] dc_re;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] dc_im;
  smp_tag_t [  NPORT-1:0]               dc_tag;
  logic     [NR_ADDR_W:0]               dc_addr_r[DC_STAGES];

  for (genvar lane = 0; lane < NPORT; lane++) begin : g_dc
    kr_ingress_dc u_dc (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(advance_up),
        .i_valid  (smp_valid),
        .i_re     (smp_re[lane]),
        .i_im     (smp_im[lane]),
        .i_tag    (smp_tag),
        .i_ctl    (smp_dc),
        .o_valid  (dc_valid[lane]),
        .o_re     (dc_re[lane]),
        .o_im     (dc_im[lane]),
        .o_tag    (dc_tag[lane])
    );
  end

  // Window address alongside the DC removal stages
  always_ff @(posedge i_clk) begin
    if (advance_up) begin
      dc_addr_r[0] <= win_addr;
      for (int stage = 1; stage < DC_STAGES; stage++) begin
        dc_addr_r[stage] <= dc_addr_r[stage-1];
      end
    end
  end

  // ==========================================================================
  // Interference detection and blanking, shared by both lanes
  // ==========================================================================

  logic                                 env_valid;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] env_re;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] env_im;
  smp_tag_t                             env_tag;
  logic     [NR_ADDR_W:0]               env_addr;
  logic                                 env_over;

  kr_ingress_env #(
      .ADDR_W(NR_ADDR_W + 1)
  ) u_env (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(advance_up),
      .i_thresh (thresh),
      .i_valid  (dc_valid[0]),
      .i_re     (dc_re),
      .i_im     (dc_im),
      .i_tag    (dc_tag[0]),
      .i_addr   (dc_addr_r[DC_STAGES-1]),
      .o_valid  (env_valid),
      .o_re     (env_re),
      .o_im     (env_im),
      .o_tag    (env_tag),
      .o_addr   (env_addr),
      .o_over   (env_over)
  );

  logic                                 blank_valid;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] blank_re;
  logic     [  NPORT-1:0][DC_OUT_W-1:0] blank_im;
  smp_tag_t                             blank_tag;
  logic     [NR_ADDR_W:0]               blank_win_addr;

  kr_ingress_blank #(
      .NR_MAX(NR_MAX)
  ) u_blank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_taper      (taper),
      .i_smp_last   (frame_smp_last),
      .i_valid      (env_valid),
      .o_ready      (advance_up),
      .i_re         (env_re),
      .i_im         (env_im),
      .i_tag        (env_tag),
      .i_addr       (env_addr),
      .i_over       (env_over),
      .i_advance    (advance_down),
      .o_valid      (blank_valid),
      .o_re         (blank_re),
      .o_im         (blank_im),
      .o_tag        (blank_tag),
      .o_win_addr   (blank_win_addr),
      .o_end        (blank_end),
      .o_blank_count(blank_count)
  );

  // ==========================================================================
  // Range window RAM, shared by both lanes
  // ==========================================================================

  logic               win_wr_en;
  logic [NR_ADDR_W:0] win_wr_addr;
  logic [  WIN_W-1:0] coef;
  logic [  WIN_W-1:0] coef_r;

  assign win_wr_en   = i_ram_wr_valid && (i_ram_wr.ram == RAM_RWIN) &&
                       (i_ram_wr.addr < CFG_RAM_ADDR_W'(NR_MAX));
  assign win_wr_addr = {i_ram_wr.bank, i_ram_wr.addr[NR_ADDR_W-1:0]};

  // The read is issued two stages ahead and the coefficient registered, so
  // that the bank multiplexer of the RAM stays out of the window multiply.
  kr_ram_1r1w #(
      .DEPTH(2 * NR_MAX),
      .WIDTH(WIN_W)
  ) u_win_ram (
      .i_clk    (i_clk),
      .i_wr_en  (win_wr_en),
      .i_wr_addr(win_wr_addr),
      .i_wr_data(i_ram_wr.data[WIN_W-1:0]),
      .i_rd_en  (advance_down),
      .i_rd_addr(blank_win_addr),
      .o_rd_data(coef)
  );

  always_ff @(posedge i_clk) begin
    if (advance_down) coef_r <= coef;
  end

  // ==========================================================================
  // Lane windows and output buffers
  // ==========================================================================

  logic     [NPORT-1:0] skid_ready;
  logic     [NPORT-1:0] win_valid;
  smp_tag_t [NPORT-1:0] win_tag;

  assign advance_down = &skid_ready;

  for (genvar lane = 0; lane < NPORT; lane++) begin : g_lane
    logic signed [RFFT_IN_W-1:0] win_re;
    logic signed [RFFT_IN_W-1:0] win_im;
    lane_smp_t                   lane_smp;

    kr_ingress_win u_win (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(advance_down),
        .i_valid  (blank_valid),
        .i_re     (signed'(blank_re[lane])),
        .i_im     (signed'(blank_im[lane])),
        .i_tag    (blank_tag),
        .i_coef   (coef_r),
        .o_valid  (win_valid[lane]),
        .o_re     (win_re),
        .o_im     (win_im),
        .o_tag    (win_tag[lane])
    );

    always_comb begin
      lane_smp.re    = win_re;
      lane_smp.im    = win_im;
      lane_smp.ch    = win_tag[lane].ch;
      lane_smp.tx    = win_tag[lane].tx;
      lane_smp.chirp = win_tag[lane].chirp;
      lane_smp.sop   = win_tag[lane].sop;
      lane_smp.eop   = win_tag[lane].eop;
      lane_smp.eof   = win_tag[lane].eof;
      lane_smp.ctx   = win_tag[lane].ctx;
    end

    kr_skid #(
        .WIDTH($bits(lane_smp_t))
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(win_valid[lane] && advance_down),
        .o_ready(skid_ready[lane]),
        .i_data (lane_smp),
        .o_valid(o_smp_valid[lane]),
        .i_ready(i_smp_ready[lane]),
        .o_data (o_smp[lane])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  a_lanes_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (win_valid[0] == win_valid[1]) && (!win_valid[0] || (win_tag[0] == win_tag[1])));
  a_dc_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (dc_valid[0] == dc_valid[1]) && (!dc_valid[0] || (dc_tag[0] == dc_tag[1])));

  // Output order per lane: channel, sample time and chirp
  for (genvar lane = 0; lane < NPORT; lane++) begin : g_order
    logic               fire;
    logic [   CH_W-1:0] next_ch_r;
    logic [ RBIN_W-1:0] next_smp_r;
    logic [   TX_W-1:0] next_tx_r;
    logic [CHIRP_W-1:0] next_chirp_r;
    logic [ RBIN_W-1:0] smp_last;
    logic [   TX_W-1:0] tx_last;

    assign fire     = o_smp_valid[lane] && i_smp_ready[lane];
    assign smp_last = RBIN_W'((1 << i_ctx_cfg[o_smp[lane].ctx].log2_nr) - 1);
    assign tx_last  = i_ctx_cfg[o_smp[lane].ctx].num_tx - 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        next_ch_r    <= '0;
        next_smp_r   <= '0;
        next_tx_r    <= '0;
        next_chirp_r <= '0;
      end else if (fire) begin
        next_ch_r <= o_smp[lane].ch + 1'b1;
        if (o_smp[lane].eof) begin
          next_smp_r   <= '0;
          next_tx_r    <= '0;
          next_chirp_r <= '0;
        end else if (o_smp[lane].eop) begin
          next_smp_r <= '0;
          if (o_smp[lane].tx == tx_last) begin
            next_tx_r    <= '0;
            next_chirp_r <= o_smp[lane].chirp + 1'b1;
          end else begin
            next_tx_r <= o_smp[lane].tx + 1'b1;
          end
        end else if (o_smp[lane].ch == CH_W'(LANE_CH - 1)) begin
          next_smp_r <= next_smp_r + 1'b1;
        end
      end
    end

    a_channel_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> o_smp[lane].ch == next_ch_r);
    a_chirp_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fire |-> (o_smp[lane].tx == next_tx_r) && (o_smp[lane].chirp == next_chirp_r));
    a_sop_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fire |-> o_smp[lane].sop == ((next_smp_r == '0) && (next_ch_r == '0)));
    a_eop_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fire |-> o_smp[lane].eop == ((next_smp_r == smp_last) && (next_ch_r == CH_W'(LANE_CH - 1))));
    a_eof_on_eop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && o_smp[lane].eof |-> o_smp[lane].eop);
  end
`endif

endmodule
