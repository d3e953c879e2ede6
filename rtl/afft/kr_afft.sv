// ============================================================================
// kr_afft.sv : two-dimensional angle FFT and peak interpolation
// ============================================================================

module kr_afft
  import kr_pkg::*;
  import kr_afft_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  frame_cfg_t  [ NCTX-1:0] i_ctx_cfg,
    input  logic                    i_start,
    input  logic        [CTX_W-1:0] i_start_ctx,
    input  logic                    i_abort,
    output logic                    o_idle,
    // Snapshot from kr_snap
    input  logic                    i_grid_valid,
    output logic                    o_grid_ready,
    input  grid_smp_t               i_grid,
    // Point records to the point-cloud writer
    output logic                    o_pc_valid,
    input  logic                    i_pc_ready,
    output pc_item_t                o_pc,
    // Refinement requests
    output logic                    o_ref_valid,
    input  logic                    i_ref_ready,
    output refine_smp_t             o_ref
);

  localparam int BUF_W = CPLX_W;

  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  frame_cfg_t                   cfg;
  logic       [LOG2_GRID_W-1:0] log2_naz_r;
  logic       [LOG2_GRID_W-1:0] log2_nel_r;
  logic       [  LOG2_ND_W-1:0] log2_nd_r;
  logic       [   THRESH_W-1:0] refine_thresh_r;
  logic                         refine_en_r;
  logic       [      DET_W-1:0] refine_limit_r;
  logic                         dop_avg_en_r;
  logic                         active_r;
  logic                         unused_cfg;

  assign cfg        = i_ctx_cfg[i_start_ctx];
  assign unused_cfg = ^cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_abort || (o_pc_valid && i_pc_ready && o_pc.eof)) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_naz_r      <= cfg.log2_naz;
      log2_nel_r      <= cfg.log2_nel;
      log2_nd_r       <= cfg.log2_nd;
      refine_thresh_r <= cfg.refine_thresh;
      refine_en_r     <= cfg.refine_en;
      refine_limit_r  <= cfg.refine_limit;
      dop_avg_en_r    <= cfg.dop_avg_en;
    end
  end

  // ==========================================================================
  // Transpose and power buffers
  // ==========================================================================

  logic                  tp_wr_en;
  logic [BUF_ADDR_W-1:0] tp_wr_addr;
  logic [     BUF_W-1:0] tp_wr_data;
  logic                  tp_rd_en;
  logic [BUF_ADDR_W-1:0] tp_rd_addr;
  logic [     BUF_W-1:0] tp_rd_data;
  logic                  pw_wr_en;
  logic [BUF_ADDR_W-1:0] pw_wr_addr;
  logic [     BUF_W-1:0] pw_wr_data;
  logic                  pw_rd_en;
  logic [BUF_ADDR_W-1:0] pw_rd_addr;
  logic [     BUF_W-1:0] pw_rd_data;

  kr_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BUF_W)
  ) u_transpose_ram (
      .i_clk    (i_clk),
      .i_wr_en  (tp_wr_en),
      .i_wr_addr(tp_wr_addr),
      .i_wr_data(tp_wr_data),
      .i_rd_en  (tp_rd_en),
      .i_rd_addr(tp_rd_addr),
      .o_rd_data(tp_rd_data)
  );

  kr_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BUF_W)
  ) u_power_ram (
      .i_clk    (i_clk),
      .i_wr_en  (pw_wr_en),
      .i_wr_addr(pw_wr_addr),
      .i_wr_data(pw_wr_data),
      .i_rd_en  (pw_rd_en),
      .i_rd_addr(pw_rd_addr),
      .o_rd_data(pw_rd_data)
  );

  // ==========================================================================
  // Engines
  // ==========================================================================

  logic                           az_busy;
  logic        [        NBUF-1:0] buf_done;
  det_t                           buf_det      [NBUF];
  logic        [      EL_MAX-1:0] buf_rows     [NBUF];
  logic        [        NBUF-1:0] buf_release;
  logic                           el_busy;
  logic        [        NBUF-1:0] pw_done;
  det_t                           pw_det       [NBUF];
  logic        [        AZ_W-1:0] pw_az        [NBUF];
  logic        [        EL_W-1:0] pw_el        [NBUF];
  logic        [CELL_POWER_W-1:0] pw_peak      [NBUF];
  logic        [        NBUF-1:0] pw_release;
  logic                           post_busy;
  logic                           send;
  logic        [        EL_W-1:0] send_row;
  logic signed [     FIELD_W-1:0] ref_az_fft;
  logic signed [     FIELD_W-1:0] ref_el_fft;
  logic signed [     FIELD_W-1:0] ref_snr;
  det_t                           ref_det;
  logic                           send_done;
  logic                           grid_fire;
  logic                           post_release;

  assign post_release = (pw_release != '0);

  // ==========================================================================
  // Grid input register
  // ==========================================================================

  logic      grid_valid_r;
  grid_smp_t grid_r;
  logic      az_ready;

  assign o_grid_ready = active_r && (!grid_valid_r || az_ready);
  assign grid_fire    = grid_valid_r && az_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      grid_valid_r <= 1'b0;
    end else if (o_grid_ready) begin
      grid_valid_r <= i_grid_valid;
    end else if (grid_fire) begin
      grid_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grid_valid && o_grid_ready) grid_r <= i_grid;
  end

  kr_afft_az u_az (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_active     (active_r),
      .i_log2_naz   (log2_naz_r),
      .o_busy       (az_busy),
      .i_grid_valid (grid_valid_r),
      .o_grid_ready (az_ready),
      .i_grid       (grid_r),
      .o_tp_wr_en   (tp_wr_en),
      .o_tp_wr_addr (tp_wr_addr),
      .o_tp_wr_data (tp_wr_data),
      .o_buf_done   (buf_done),
      .o_buf_det    (buf_det),
      .o_buf_rows   (buf_rows),
      .i_buf_release(buf_release)
  );

  kr_afft_el u_el (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_log2_naz   (log2_naz_r),
      .i_log2_nel   (log2_nel_r),
      .o_busy       (el_busy),
      .i_buf_done   (buf_done),
      .i_buf_det    (buf_det),
      .i_buf_rows   (buf_rows),
      .o_buf_release(buf_release),
      .o_tp_rd_en   (tp_rd_en),
      .o_tp_rd_addr (tp_rd_addr),
      .i_tp_rd_data (tp_rd_data),
      .o_pw_wr_en   (pw_wr_en),
      .o_pw_wr_addr (pw_wr_addr),
      .o_pw_wr_data (pw_wr_data),
      .o_pw_done    (pw_done),
      .o_pw_det     (pw_det),
      .o_pw_az      (pw_az),
      .o_pw_el      (pw_el),
      .o_pw_peak    (pw_peak),
      .i_pw_release (pw_release)
  );

  kr_afft_post u_post (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_abort        (i_abort),
      .i_log2_naz     (log2_naz_r),
      .i_log2_nel     (log2_nel_r),
      .i_log2_nd      (log2_nd_r),
      .i_refine_thresh(refine_thresh_r),
      .i_refine_en    (refine_en_r),
      .i_refine_limit (refine_limit_r),
      .o_busy         (post_busy),
      .i_pw_done      (pw_done),
      .i_pw_det       (pw_det),
      .i_pw_az        (pw_az),
      .i_pw_el        (pw_el),
      .i_pw_peak      (pw_peak),
      .o_pw_release   (pw_release),
      .o_pw_rd_en     (pw_rd_en),
      .o_pw_rd_addr   (pw_rd_addr),
      .i_pw_rd_data   (pw_rd_data),
      .o_pc_valid     (o_pc_valid),
      .i_pc_ready     (i_pc_ready),
      .o_pc           (o_pc),
      .o_send         (send),
      .o_send_row     (send_row),
      .o_az_fft       (ref_az_fft),
      .o_el_fft       (ref_el_fft),
      .o_snr          (ref_snr),
      .o_det          (ref_det),
      .i_send_done    (send_done)
  );

  kr_afft_ref u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_log2_naz (log2_naz_r),
      .i_dop_avg  (dop_avg_en_r),
      .i_grid_fire(grid_fire),
      .i_grid     (grid_r),
      .i_release  (post_release),
      .i_send     (send),
      .i_send_row (send_row),
      .i_az_fft   (ref_az_fft),
      .i_el_fft   (ref_el_fft),
      .i_snr      (ref_snr),
      .i_det      (ref_det),
      .o_send_done(send_done),
      .o_ref_valid(o_ref_valid),
      .i_ref_ready(i_ref_ready),
      .o_ref      (o_ref)
  );

  assign o_idle = !active_r && !az_busy && !el_busy && !post_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grid_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grid_valid && o_grid_ready |-> active_r);
  a_grid_reg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   grid_valid_r && !az_ready |=> grid_valid_r && $stable(
      grid_r
  ));
  a_pc_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pc_valid |-> active_r);
  a_ref_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_valid |-> active_r);
  a_ref_before_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pc_valid && o_pc.eof |-> !o_ref_valid);
`endif

endmodule
