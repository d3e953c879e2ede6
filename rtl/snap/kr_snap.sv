// ============================================================================
// kr_snap.sv : snapshot gather, phase compensation and calibration
// ============================================================================

module kr_snap
  import kr_pkg::*;
  import kr_snap_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  frame_cfg_t  [    NCTX-1:0] i_ctx_cfg,
    input  logic                       i_start,
    input  logic        [   CTX_W-1:0] i_start_ctx,
    input  logic                       i_abort,
    output logic                       o_idle,
    // Calibration and grid map load
    input  logic                       i_ram_wr_valid,
    input  cfg_ram_wr_t                i_ram_wr,
    // Detections from kr_cfar
    input  logic                       i_det_valid,
    output logic                       o_det_ready,
    input  det_t                       i_det,
    input  logic        [COMMIT_W-1:0] i_commit_rbins,
    // Read client
    output logic                       o_rreq_valid,
    input  logic                       i_rreq_ready,
    output mem_req_t                   o_rreq,
    input  logic                       i_rdata_valid,
    output logic                       o_rdata_ready,
    input  mem_rdata_t                 i_rdata,
    // Virtual-grid snapshot to kr_afft
    output logic                       o_grid_valid,
    input  logic                       i_grid_ready,
    output grid_smp_t                  o_grid
);

  localparam int CAL_WORDS = 2 * NVCH;

  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  frame_cfg_t                   cfg;
  logic       [LOG2_SIZE_W-1:0] log2_nd_r;
  logic       [       TX_W-1:0] num_tx_r;
  logic                         dop_avg_en_r;
  logic       [LOG2_GRID_W-1:0] log2_naz_r;
  logic       [LOG2_GRID_W-1:0] log2_nel_r;
  logic                         cal_bank_r;
  logic       [     PAGE_W-1:0] cube_page_r;
  logic       [     PAGE_W-1:0] dexp_page_r;
  logic                         active_r;
  logic                         eof_sent;
  logic                         unused_cfg;

  assign cfg = i_ctx_cfg[i_start_ctx];

  // The cube format of each detection is taken from its own context
  cube_mant_e [NCTX-1:0] ctx_mant;

  always_comb begin
    for (int ctx = 0; ctx < NCTX; ctx++) ctx_mant[ctx] = i_ctx_cfg[ctx].cube_mant;
  end
  assign unused_cfg = ^cfg;

  assign eof_sent   = o_grid_valid && i_grid_ready && o_grid.det.eof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_abort || eof_sent) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_nd_r    <= cfg.log2_nd;
      num_tx_r     <= cfg.num_tx;
      dop_avg_en_r <= cfg.dop_avg_en;
      log2_naz_r   <= cfg.log2_naz;
      log2_nel_r   <= cfg.log2_nel;
      cal_bank_r   <= cfg.cal_bank;
      cube_page_r  <= cfg.cube_page;
      dexp_page_r  <= cfg.dexp_page;
    end
  end

  // ==========================================================================
  // Calibration RAM, coefficients and map words
  // ==========================================================================

  logic                  cal_wr;
  logic [CAL_ADDR_W-1:0] cal_wr_addr;
  logic                  cal_rd_en;
  logic [CAL_ADDR_W-1:0] cal_rd_addr;
  logic [CAL_COEF_W-1:0] cal_coef;
  logic [ CAL_MAP_W-1:0] cal_map;

  assign cal_wr = i_ram_wr_valid && (i_ram_wr.ram == RAM_CAL) &&
      (i_ram_wr.addr < CFG_RAM_ADDR_W'(CAL_WORDS));
  assign cal_wr_addr = {i_ram_wr.bank, i_ram_wr.addr[8:1]};

  kr_ram_1r1w #(
      .DEPTH(2 ** CAL_ADDR_W),
      .WIDTH(CAL_COEF_W)
  ) u_coef_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cal_wr && !i_ram_wr.addr[0]),
      .i_wr_addr(cal_wr_addr),
      .i_wr_data(i_ram_wr.data),
      .i_rd_en  (cal_rd_en),
      .i_rd_addr(cal_rd_addr),
      .o_rd_data(cal_coef)
  );

  kr_ram_1r1w #(
      .DEPTH(2 ** CAL_ADDR_W),
      .WIDTH(CAL_MAP_W)
  ) u_map_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cal_wr && i_ram_wr.addr[0]),
      .i_wr_addr(cal_wr_addr),
      .i_wr_data(i_ram_wr.data[CAL_MAP_W-1:0]),
      .i_rd_en  (cal_rd_en),
      .i_rd_addr(cal_rd_addr),
      .o_rd_data(cal_map)
  );

  // ==========================================================================
  // Gather
  // ==========================================================================

  logic                        draining;
  logic                        outstanding;
  logic        [    BANKS-1:0] bank_free;
  logic                        start;
  logic                        start_bank;
  det_t                        start_det;
  logic        [    EXP_W-1:0] start_xmax;
  logic                        tok_valid;
  logic                        tok_last;
  logic                        tok_skip;
  logic                        tok_bank;
  logic        [DOP_ROW_W-1:0] tok_row;
  logic signed [DOPPLER_W-1:0] tok_doppler;
  logic        [     TX_W-1:0] tok_tx;
  logic        [     RX_W-1:0] tok_rx;
  logic signed [ SAMPLE_W-1:0] tok_re;
  logic signed [ SAMPLE_W-1:0] tok_im;
  logic        [  SHIFT_W-1:0] tok_shift;

  kr_snap_gather u_gather (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (active_r),
      .i_abort       (i_abort),
      .o_draining    (draining),
      .o_outstanding (outstanding),
      .i_log2_nd     (log2_nd_r),
      .i_num_tx      (num_tx_r),
      .i_dop_avg_en  (dop_avg_en_r),
      .i_cube_page   (cube_page_r),
      .i_dexp_page   (dexp_page_r),
      .i_ctx_mant    (ctx_mant),
      .i_det_valid   (i_det_valid),
      .o_det_ready   (o_det_ready),
      .i_det         (i_det),
      .i_commit_rbins(i_commit_rbins),
      .o_rreq_valid  (o_rreq_valid),
      .i_rreq_ready  (i_rreq_ready),
      .o_rreq        (o_rreq),
      .i_rdata_valid (i_rdata_valid),
      .o_rdata_ready (o_rdata_ready),
      .i_rdata       (i_rdata),
      .i_bank_free   (bank_free),
      .o_start       (start),
      .o_start_bank  (start_bank),
      .o_start_det   (start_det),
      .o_start_xmax  (start_xmax),
      .o_tok_valid   (tok_valid),
      .o_tok_last    (tok_last),
      .o_tok_skip    (tok_skip),
      .o_tok_bank    (tok_bank),
      .o_tok_row     (tok_row),
      .o_tok_doppler (tok_doppler),
      .o_tok_tx      (tok_tx),
      .o_tok_rx      (tok_rx),
      .o_tok_re      (tok_re),
      .o_tok_im      (tok_im),
      .o_tok_shift   (tok_shift)
  );

  // ==========================================================================
  // Channel pipeline
  // ==========================================================================

  logic                        chan_valid;
  logic                        chan_last;
  logic                        chan_skip;
  logic                        chan_bank;
  logic        [DOP_ROW_W-1:0] chan_row;
  logic        [     EL_W-1:0] chan_el;
  logic        [     AZ_W-1:0] chan_az;
  logic signed [   CHAN_W-1:0] chan_re;
  logic signed [   CHAN_W-1:0] chan_im;

  kr_snap_chan u_chan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_abort),
      .i_num_tx     (num_tx_r),
      .i_log2_nd    (log2_nd_r),
      .i_log2_naz   (log2_naz_r),
      .i_log2_nel   (log2_nel_r),
      .i_cal_bank   (cal_bank_r),
      .i_valid      (tok_valid),
      .i_last       (tok_last),
      .i_skip       (tok_skip),
      .i_bank       (tok_bank),
      .i_row        (tok_row),
      .i_doppler    (tok_doppler),
      .i_tx         (tok_tx),
      .i_rx         (tok_rx),
      .i_re         (tok_re),
      .i_im         (tok_im),
      .i_shift      (tok_shift),
      .o_cal_rd_en  (cal_rd_en),
      .o_cal_rd_addr(cal_rd_addr),
      .i_cal_coef   (cal_coef),
      .i_cal_map    (cal_map),
      .o_valid      (chan_valid),
      .o_last       (chan_last),
      .o_skip       (chan_skip),
      .o_bank       (chan_bank),
      .o_row        (chan_row),
      .o_el         (chan_el),
      .o_az         (chan_az),
      .o_re         (chan_re),
      .o_im         (chan_im)
  );

  // ==========================================================================
  // Grid banks
  // ==========================================================================

  logic clearing;

  kr_snap_grid u_grid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .o_clearing  (clearing),
      .i_log2_naz  (log2_naz_r),
      .i_log2_nel  (log2_nel_r),
      .o_bank_free (bank_free),
      .i_start     (start),
      .i_start_bank(start_bank),
      .i_start_det (start_det),
      .i_start_xmax(start_xmax),
      .i_valid     (chan_valid),
      .i_last      (chan_last),
      .i_skip      (chan_skip),
      .i_bank      (chan_bank),
      .i_row       (chan_row),
      .i_el        (chan_el),
      .i_az        (chan_az),
      .i_re        (chan_re),
      .i_im        (chan_im),
      .o_grid_valid(o_grid_valid),
      .i_grid_ready(i_grid_ready),
      .o_grid      (o_grid)
  );

  assign o_idle = !active_r && !draining && !outstanding;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_det_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_det_valid && !o_det_ready && !i_abort |=> i_det_valid);
  a_det_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_det_valid && !o_det_ready && !i_abort |=> $stable(
      i_det
  ));
  a_rdata_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rdata_valid && !o_rdata_ready |=> i_rdata_valid && $stable(
      i_rdata
  ));
  a_no_det_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_det_ready |-> active_r);
  a_no_grid_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing |-> !start);
`endif

endmodule
