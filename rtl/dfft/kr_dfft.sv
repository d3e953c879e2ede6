// ============================================================================
// kr_dfft.sv : Doppler pass, two lanes, write-back and power
// ============================================================================

module kr_dfft
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  frame_cfg_t  [        NCTX-1:0] i_ctx_cfg,
    // Processing control
    input  logic                           i_start,
    input  logic        [       CTX_W-1:0] i_start_ctx,
    input  logic                           i_abort,
    output logic                           o_idle,
    // Doppler window load
    input  logic                           i_ram_wr_valid,
    input  cfg_ram_wr_t                    i_ram_wr,
    // Read client
    output logic                           o_rreq_valid,
    input  logic                           i_rreq_ready,
    output mem_req_t                       o_rreq,
    input  logic                           i_rdata_valid,
    output logic                           o_rdata_ready,
    input  mem_rdata_t                     i_rdata,
    // Write client
    output logic                           o_wreq_valid,
    input  logic                           i_wreq_ready,
    output mem_req_t                       o_wreq,
    output logic                           o_wdata_valid,
    input  logic                           i_wdata_ready,
    output mem_wdata_t                     o_wdata,
    input  logic                           i_bresp_valid,
    input  mem_bresp_t                     i_bresp,
    // Range bins whose every write is acknowledged
    output logic        [RBIN_COUNT_W-1:0] o_commit_rbins,
    // Power rows to kr_cfar
    output logic                           o_pw_valid,
    input  logic                           i_pw_ready,
    output power_word_t                    o_pw
);

  localparam int LANE_DEPTH = 256;
  localparam int LANE_COUNT_W = $clog2(LANE_DEPTH + 1);
  localparam int BEAT_W = AXI_DATA_W + 8 * EXP_W + WIN_W + 1;
  localparam int ACC_ADDR_W = $clog2((ND_MAX >= 256) ? 1024 : 4 * ND_MAX);
  localparam int RD_OUTSTANDING = 24;
  localparam int OUT_DEPTH = 32;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // ==========================================================================
  // Frame state
  // ==========================================================================

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e                         state_r;
  logic                           clear_r;
  logic       [  LOG2_SIZE_W-1:0] log2_nr_r;
  logic       [  LOG2_SIZE_W-1:0] log2_nd_r;
  logic       [     LOG2_R_W-1:0] log2_r_r;
  logic       [     NUM_TX_W-1:0] num_tx_r;
  logic       [BLOCK_COUNT_W-1:0] num_blocks_r;
  logic                           pmap_en_r;
  logic                           dwin_bank_r;
  logic       [       PAGE_W-1:0] cube_page_r;
  logic       [       PAGE_W-1:0] rexp_page_r;
  logic       [       PAGE_W-1:0] dexp_page_r;
  logic       [       PAGE_W-1:0] pmap_page_r;
  logic       [        CTX_W-1:0] ctx_r;
  cube_mant_e                     mant_r;
  logic       [OUTSTANDING_W-1:0] rd_outstanding_r;
  logic                           work_rst_n;
  logic                           run;
  logic                           frame_done;
  logic                           drained;
  logic                           writer_quiet;
  logic       [BLOCK_COUNT_W-1:0] commit_blocks;
  logic                           pw_empty;
  logic       [BLOCK_COUNT_W-1:0] power_blocks_out;

  frame_cfg_t                     start_cfg;

  assign start_cfg = i_ctx_cfg[i_start_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      clear_r      <= 1'b1;
      log2_nr_r    <= 4'(LOG2_NR_MIN);
      log2_nd_r    <= 4'(LOG2_ND_MIN);
      log2_r_r     <= LOG2_R_W'(LOG2_R_MAX);
      num_tx_r     <= 4'd1;
      num_blocks_r <= '0;
      pmap_en_r    <= 1'b0;
      dwin_bank_r  <= 1'b0;
      cube_page_r  <= '0;
      rexp_page_r  <= '0;
      dexp_page_r  <= '0;
      pmap_page_r  <= '0;
      ctx_r        <= '0;
    end else begin
      clear_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_RUN;
            clear_r <= 1'b1;
            log2_nr_r <= start_cfg.log2_nr;
            log2_nd_r <= start_cfg.log2_nd;
            log2_r_r <= (start_cfg.log2_nd > 4'd8) ? 2'd2 : 2'd3;
            num_tx_r <= start_cfg.num_tx;
            num_blocks_r <= 11'((12'd1 << start_cfg.log2_nr) >>
                                ((start_cfg.log2_nd > 4'd8) ? 2'd2 : 2'd3));
            pmap_en_r <= start_cfg.pmap_en;
            dwin_bank_r <= start_cfg.dwin_bank;
            cube_page_r <= start_cfg.cube_page;
            rexp_page_r <= start_cfg.rexp_page;
            dexp_page_r <= start_cfg.dexp_page;
            pmap_page_r <= start_cfg.pmap_page;
            ctx_r <= i_start_ctx;
          end
        end
        ST_RUN: begin
          if (i_abort) state_r <= ST_DRAIN;
          else if (frame_done) state_r <= ST_IDLE;
        end
        default: begin
          if (drained) begin
            state_r <= ST_IDLE;
            clear_r <= 1'b1;
          end
        end
      endcase
    end
  end

  // Data path state is cleared at every start and after an abort
  assign work_rst_n = i_rst_n && !clear_r;
  assign run = (state_r == ST_RUN) && !clear_r;
  // The counters still hold the previous frame in the clear cycle, so a frame
  // of the same size would otherwise end at once
  assign frame_done = !clear_r && (commit_blocks == num_blocks_r) &&
                      (power_blocks_out == num_blocks_r) && pw_empty;
  assign drained = (rd_outstanding_r == '0) && writer_quiet && !o_rreq_valid;
  assign o_idle = (state_r == ST_IDLE);

  assign o_commit_rbins = clear_r ? '0 : RBIN_COUNT_W'(commit_blocks) << log2_r_r;

  // The mantissa width is read from the processing frame's own context,
  // which holds it until the frame retires
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mant_r <= MANT_16;
    end else begin
      mant_r <= i_ctx_cfg[ctx_r].cube_mant;
    end
  end

  // ==========================================================================
  // Read data routing and outstanding reads
  // ==========================================================================

  // During a drain read data is taken and dropped
  logic reader_rdata_ready;
  logic reader_rdata_valid;

  assign reader_rdata_valid = i_rdata_valid && run;
  assign o_rdata_ready      = (state_r == ST_DRAIN) || reader_rdata_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_outstanding_r <= '0;
    end else begin
      rd_outstanding_r <= rd_outstanding_r + OUTSTANDING_W'(o_rreq_valid && i_rreq_ready) -
                          OUTSTANDING_W'(i_rdata_valid && o_rdata_ready && i_rdata.last);
    end
  end

  // ==========================================================================
  // Reader
  // ==========================================================================

  logic [ NLANE-1:0][LANE_COUNT_W-1:0] lane_count;
  logic [ NLANE-1:0]                   beat_valid;
  logic [BEAT_W-1:0]                   beat;
  logic [ NLANE-1:0]                   exp_space;
  logic                                exp_valid;
  logic [ NLANE-1:0][   JOB_EXP_W-1:0] exp_value;
  logic                                reader_rreq_valid;

  kr_dfft_reader #(
      .ND_MAX        (ND_MAX),
      .RD_OUTSTANDING(RD_OUTSTANDING),
      .LANE_DEPTH    (LANE_DEPTH),
      .BEAT_W        (BEAT_W)
  ) u_reader (
      .i_clk           (i_clk),
      .i_rst_n         (work_rst_n),
      .i_run           (run),
      .i_log2_nr       (log2_nr_r),
      .i_log2_nd       (log2_nd_r),
      .i_log2_r        (log2_r_r),
      .i_num_tx        (num_tx_r),
      .i_num_blocks    (num_blocks_r),
      .i_dwin_bank     (dwin_bank_r),
      .i_cube_page     (cube_page_r),
      .i_rexp_page     (rexp_page_r),
      .i_ctx           (ctx_r),
      .i_mant          (mant_r),
      .i_ram_wr_valid  (i_ram_wr_valid),
      .i_ram_wr        (i_ram_wr),
      .i_rd_outstanding(rd_outstanding_r),
      .o_rreq_valid    (reader_rreq_valid),
      .i_rreq_ready    (i_rreq_ready),
      .o_rreq          (o_rreq),
      .i_rdata_valid   (reader_rdata_valid),
      .o_rdata_ready   (reader_rdata_ready),
      .i_rdata         (i_rdata),
      .i_lane_count    (lane_count),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .i_exp_space     (exp_space),
      .o_exp_valid     (exp_valid),
      .o_exp           (exp_value)
  );

  // A request held at the abort is still presented until it is taken
  assign o_rreq_valid = reader_rreq_valid;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [        NLANE-1:0]                 lane_beat_valid;
  logic [        NLANE-1:0]                 lane_beat_ready;
  logic [        NLANE-1:0][AXI_DATA_W-1:0] lane_beat;
  logic [        NLANE-1:0]                 power_block_done;
  logic [        NLANE-1:0]                 exp_block_done;
  logic [BLOCK_COUNT_W-1:0]                 exp_blocks_out;
  logic [        NLANE-1:0]                 acc_rd_en;
  logic                                     acc_rd_bank;
  logic [   ACC_ADDR_W-1:0]                 acc_rd_addr;
  logic [        NLANE-1:0][   POWER_W-1:0] acc_rd_data;
  logic [        NLANE-1:0]                 xs_rd_en;
  logic [    XS_ADDR_W-1:0]                 xs_rd_addr;
  logic [        NLANE-1:0][      XS_W-1:0] xs_rd_data;

  for (genvar lane = 0; lane < NLANE; lane++) begin : g_lane
    kr_dfft_lane #(
        .ND_MAX    (ND_MAX),
        .LANE_DEPTH(LANE_DEPTH),
        .BEAT_W    (BEAT_W),
        .ACC_ADDR_W(ACC_ADDR_W)
    ) u_lane (
        .i_clk             (i_clk),
        .i_rst_n           (work_rst_n),
        .i_log2_nd         (log2_nd_r),
        .i_log2_r          (log2_r_r),
        .i_num_tx          (num_tx_r),
        .i_mant            (mant_r),
        .i_beat_valid      (beat_valid[lane]),
        .i_beat            (beat),
        .o_count           (lane_count[lane]),
        .i_exp_valid       (exp_valid),
        .i_exp             (exp_value[lane]),
        .o_exp_space       (exp_space[lane]),
        .o_beat_valid      (lane_beat_valid[lane]),
        .i_beat_ready      (lane_beat_ready[lane]),
        .o_beat            (lane_beat[lane]),
        .i_power_blocks_out(power_blocks_out),
        .i_exp_blocks_out  (exp_blocks_out),
        .o_power_block_done(power_block_done[lane]),
        .o_exp_block_done  (exp_block_done[lane]),
        .i_acc_rd_en       (acc_rd_en[lane]),
        .i_acc_rd_bank     (acc_rd_bank),
        .i_acc_rd_addr     (acc_rd_addr),
        .o_acc_rd_data     (acc_rd_data[lane]),
        .i_xs_rd_en        (xs_rd_en[lane]),
        .i_xs_rd_addr      (xs_rd_addr),
        .o_xs_rd_data      (xs_rd_data[lane])
    );
  end

  // ==========================================================================
  // Power rows and exponent entries
  // ==========================================================================

  logic [OUT_COUNT_W-1:0] pmap_count;
  logic                   pmap_valid;
  logic [ AXI_DATA_W-1:0] pmap_beat;
  logic [OUT_COUNT_W-1:0] dexp_count;
  logic                   dexp_valid;
  logic [ AXI_DATA_W-1:0] dexp_beat;

  kr_dfft_drain #(
      .ACC_ADDR_W(ACC_ADDR_W),
      .OUT_DEPTH (OUT_DEPTH)
  ) u_drain (
      .i_clk             (i_clk),
      .i_rst_n           (work_rst_n),
      .i_log2_nd         (log2_nd_r),
      .i_log2_r          (log2_r_r),
      .i_num_tx          (num_tx_r),
      .i_num_blocks      (num_blocks_r),
      .i_pmap_en         (pmap_en_r),
      .i_ctx             (ctx_r),
      .i_power_block_done(power_block_done),
      .i_exp_block_done  (exp_block_done),
      .o_power_blocks_out(power_blocks_out),
      .o_exp_blocks_out  (exp_blocks_out),
      .o_acc_rd_en       (acc_rd_en),
      .o_acc_rd_bank     (acc_rd_bank),
      .o_acc_rd_addr     (acc_rd_addr),
      .i_acc_rd_data     (acc_rd_data),
      .o_xs_rd_en        (xs_rd_en),
      .o_xs_rd_addr      (xs_rd_addr),
      .i_xs_rd_data      (xs_rd_data),
      .o_pw_valid        (o_pw_valid),
      .i_pw_ready        (i_pw_ready),
      .o_pw              (o_pw),
      .o_pw_empty        (pw_empty),
      .i_pmap_count      (pmap_count),
      .o_pmap_valid      (pmap_valid),
      .o_pmap_beat       (pmap_beat),
      .i_dexp_count      (dexp_count),
      .o_dexp_valid      (dexp_valid),
      .o_dexp_beat       (dexp_beat)
  );

  // ==========================================================================
  // Writer
  // ==========================================================================

  // The writer keeps its state through a drain, so a burst already requested
  // still sends its beats and every response is counted
  kr_dfft_writer #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (work_rst_n),
      .i_run          (run),
      .i_log2_nd      (log2_nd_r),
      .i_log2_r       (log2_r_r),
      .i_num_tx       (num_tx_r),
      .i_num_blocks   (num_blocks_r),
      .i_pmap_en      (pmap_en_r),
      .i_cube_page    (cube_page_r),
      .i_dexp_page    (dexp_page_r),
      .i_pmap_page    (pmap_page_r),
      .i_ctx          (ctx_r),
      .i_mant         (mant_r),
      .i_lane_valid   (lane_beat_valid),
      .o_lane_ready   (lane_beat_ready),
      .i_lane_beat    (lane_beat),
      .o_pmap_count   (pmap_count),
      .i_pmap_valid   (pmap_valid),
      .i_pmap_beat    (pmap_beat),
      .o_dexp_count   (dexp_count),
      .i_dexp_valid   (dexp_valid),
      .i_dexp_beat    (dexp_beat),
      .o_wreq_valid   (o_wreq_valid),
      .i_wreq_ready   (i_wreq_ready),
      .o_wreq         (o_wreq),
      .o_wdata_valid  (o_wdata_valid),
      .i_wdata_ready  (i_wdata_ready),
      .o_wdata        (o_wdata),
      .i_bresp_valid  (i_bresp_valid),
      .o_commit_blocks(commit_blocks),
      .o_quiet        (writer_quiet)
  );

  // Response errors are reported by the AXI manager
  logic unused_fields;

  assign unused_fields = ^{i_bresp, start_cfg};

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_no_read_data_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rdata_valid && o_rdata_ready && i_rdata.last |-> rd_outstanding_r != '0);
  a_commit_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_r && $past(
      !clear_r
  ) |-> o_commit_rbins >= $past(
      o_commit_rbins
  ));
  a_mant_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> mant_r != cube_mant_e'(2'd3));
  a_mant_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run && $past(run) |-> $stable(mant_r));
  a_idle_nothing_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_idle |-> rd_outstanding_r == '0 && !o_wreq_valid && !o_rreq_valid);
`endif

endmodule
