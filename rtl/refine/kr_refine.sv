// ============================================================================
// kr_refine.sv : angle refinement path and record merge
// ============================================================================

module kr_refine
  import kr_pkg::*;
  import kr_refine_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  frame_cfg_t  [ NCTX-1:0] i_ctx_cfg,
    input  logic                    i_start,
    input  logic        [CTX_W-1:0] i_start_ctx,
    input  logic                    i_abort,
    output logic                    o_idle,
    input  logic                    i_ram_wr_valid,
    input  cfg_ram_wr_t             i_ram_wr,
    input  logic                    i_ref_valid,
    output logic                    o_ref_ready,
    input  refine_smp_t             i_ref,
    input  logic                    i_pc_valid,
    output logic                    o_pc_ready,
    input  pc_item_t                i_pc,
    output logic                    o_pc_valid,
    input  logic                    i_pc_ready,
    output pc_item_t                o_pc
);

  localparam int META_DEPTH = 8;
  localparam int META_COUNT_W = $clog2(META_DEPTH + 1);

  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  frame_cfg_t                               cfg;
  logic       [    $bits(cfg.log2_naz)-1:0] log2_naz_r;
  logic       [     $bits(cfg.log2_nd)-1:0] log2_nd_r;
  logic                                     dop_avg_en_r;
  logic                                     ucode_bank_r;
  logic       [    $bits(cfg.jac_iter)-1:0] jac_iter_r;
  logic       [  $bits(cfg.jac_sweeps)-1:0] jac_sweeps_r;
  logic       [$bits(cfg.order_thresh)-1:0] order_thresh_r;
  logic       [  $bits(cfg.music_step)-1:0] music_step_r;
  logic                                     steer_bank_r;
  logic       [                  CTX_W-1:0] ctx_r;
  logic                                     active_r;
  logic                                     flush_r;
  logic                                     flush;
  logic                                     unused_cfg;

  assign cfg        = i_ctx_cfg[i_start_ctx];
  assign unused_cfg = ^cfg;
  assign flush      = i_abort || flush_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_naz_r     <= cfg.log2_naz;
      log2_nd_r      <= cfg.log2_nd;
      dop_avg_en_r   <= cfg.dop_avg_en;
      ucode_bank_r   <= cfg.ucode_bank;
      jac_iter_r     <= cfg.jac_iter;
      jac_sweeps_r   <= cfg.jac_sweeps;
      order_thresh_r <= cfg.order_thresh;
      music_step_r   <= cfg.music_step;
      steer_bank_r   <= cfg.steer_bank;
      ctx_r          <= i_start_ctx;
    end
  end

  // The solver has no flush input, so it and the metadata FIFO get a one-cycle reset after an
  // abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_abort;
    end
  end

  // ==========================================================================
  // Requests and metadata
  // ==========================================================================

  logic                            accept_ok;
  logic                            cov_ref_ready;
  logic                            ref_beat;
  logic                            cov_idle;
  logic                            meta_push_ready;
  refine_meta_t                    meta_in;
  logic                            meta_valid;
  logic                            meta_pop;
  refine_meta_t                    meta_out;
  logic         [META_COUNT_W-1:0] meta_count;
  logic         [       SEQ_W-1:0] seq_r;

  assign accept_ok   = active_r && !flush && meta_push_ready;
  assign o_ref_ready = cov_ref_ready && accept_ok;
  assign ref_beat    = i_ref_valid && o_ref_ready;

  assign meta_in.seq    = seq_r;
  assign meta_in.az_fft = i_ref.az_fft;
  assign meta_in.el_fft = i_ref.el_fft;
  assign meta_in.snr    = i_ref.snr;
  assign meta_in.rbin   = i_ref.det.rbin;
  assign meta_in.dbin   = i_ref.det.dbin;
  assign meta_in.index  = i_ref.det.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      seq_r <= '0;
    end else if (ref_beat && i_ref.last) begin
      seq_r <= seq_r + SEQ_W'(1);
    end
  end

  kr_fifo #(
      .DEPTH(META_DEPTH),
      .WIDTH($bits(refine_meta_t))
  ) u_meta_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !flush_r),
      .i_valid(ref_beat && i_ref.last),
      .o_ready(meta_push_ready),
      .i_data (meta_in),
      .o_valid(meta_valid),
      .i_ready(meta_pop),
      .o_data (meta_out),
      .o_count(meta_count)
  );

  // ==========================================================================
  // Covariance, solver and MUSIC
  // ==========================================================================

  logic     mat_valid;
  logic     mat_ready;
  jac_in_t  mat;
  logic     eig_valid;
  logic     eig_ready;
  jac_out_t eig;
  logic     music_idle;
  logic     rec_valid;
  logic     rec_ready;
  pc_item_t rec;

  kr_cov u_cov (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_log2_naz (log2_naz_r),
      .i_dop_avg  (dop_avg_en_r),
      .o_idle     (cov_idle),
      .i_ref_valid(i_ref_valid && accept_ok),
      .o_ref_ready(cov_ref_ready),
      .i_ref      (i_ref),
      .o_mat_valid(mat_valid),
      .i_mat_ready(mat_ready),
      .o_mat      (mat)
  );

  kr_jac u_jac (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n && !flush_r),
      .i_ram_wr_valid(i_ram_wr_valid),
      .i_ram_wr      (i_ram_wr),
      .i_ucode_bank  (ucode_bank_r),
      .i_iter        (jac_iter_r),
      .i_sweeps      (jac_sweeps_r),
      .i_mat_valid   (mat_valid),
      .o_mat_ready   (mat_ready),
      .i_mat         (mat),
      .o_eig_valid   (eig_valid),
      .i_eig_ready   (eig_ready),
      .o_eig         (eig)
  );

  kr_music u_music (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_ctx         (ctx_r),
      .i_log2_naz    (log2_naz_r),
      .i_log2_nd     (log2_nd_r),
      .i_order_thresh(order_thresh_r),
      .i_music_step  (music_step_r),
      .i_steer_bank  (steer_bank_r),
      .i_ram_wr_valid(i_ram_wr_valid),
      .i_ram_wr      (i_ram_wr),
      .o_idle        (music_idle),
      .i_eig_valid   (eig_valid),
      .o_eig_ready   (eig_ready),
      .i_eig         (eig),
      .i_meta_valid  (meta_valid),
      .o_meta_ready  (meta_pop),
      .i_meta        (meta_out),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec)
  );

  // ==========================================================================
  // Record merge and end-of-frame hold
  // ==========================================================================

  logic     drained;
  logic     pc_pass;
  logic     merge_valid;
  logic     merge_ready;
  pc_item_t merge_item;

  assign drained     = (meta_count == '0) && !rec_valid;
  assign pc_pass     = i_pc_valid && !rec_valid && (!i_pc.eof || drained) && !flush;
  assign merge_valid = rec_valid || pc_pass;
  assign merge_item  = rec_valid ? rec : i_pc;
  assign rec_ready   = merge_ready;
  assign o_pc_ready  = merge_ready && !rec_valid && (!i_pc.eof || drained) && !flush;

  kr_skid #(
      .WIDTH($bits(pc_item_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !flush_r),
      .i_valid(merge_valid),
      .o_ready(merge_ready),
      .i_data (merge_item),
      .o_valid(o_pc_valid),
      .i_ready(i_pc_ready),
      .o_data (o_pc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      active_r <= 1'b0;
    end else if (i_pc_valid && o_pc_ready && i_pc.eof) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  assign o_idle = !active_r && !flush_r && cov_idle && music_idle && (meta_count == '0) &&
                  !o_pc_valid;

  // Assertions
`ifndef SYNTHESIS
  a_eof_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   i_pc_valid && o_pc_ready && i_pc.eof |-> meta_count == '0);
  a_result_matches_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   eig_valid && eig_ready |-> meta_valid && eig.tag[SEQ_W-1:0] == meta_out.seq);
  a_ref_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   o_pc_valid && !i_pc_ready |=> o_pc_valid && $stable(
      o_pc
  ));
  a_no_ref_without_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_beat |-> active_r);
  a_start_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   i_start |-> !active_r && cov_idle && (meta_count == '0));
  a_meta_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   ref_beat && i_ref.last |-> meta_push_ready);
`endif

endmodule
