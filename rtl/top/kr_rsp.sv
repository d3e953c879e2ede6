// ============================================================================
// kr_rsp.sv : Karratha-RSP radar signal processor top level
// ============================================================================

module kr_rsp
  import kr_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX,
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // AXI4-Stream sample port 0 (RX 0 to 7)
    input  logic                    i_s0_axis_tvalid,
    output logic                    o_s0_axis_tready,
    input  logic [ AXIS_DATA_W-1:0] i_s0_axis_tdata,
    input  logic [ AXIS_USER_W-1:0] i_s0_axis_tuser,
    // AXI4-Stream sample port 1 (RX 8 to 15)
    input  logic                    i_s1_axis_tvalid,
    output logic                    o_s1_axis_tready,
    input  logic [ AXIS_DATA_W-1:0] i_s1_axis_tdata,
    input  logic [ AXIS_USER_W-1:0] i_s1_axis_tuser,
    // APB4 subordinate
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pready,
    output logic                    o_apb_pslverr,
    // AXI4 manager
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [  AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic [             3:0] o_axi_arcache,
    output logic [             2:0] o_axi_arprot,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    // Interrupts
    output logic                    o_irq_done,
    output logic                    o_irq_overflow,
    output logic                    o_irq_error
);

  // ==========================================================================
  // Shared control
  // ==========================================================================

  frame_cfg_t  [                    NCTX-1:0] ctx_cfg;
  logic                                       ram_wr_valid;
  cfg_ram_wr_t                                ram_wr;

  logic                                       arm_valid;
  logic        [                   CTX_W-1:0] arm_ctx;
  logic                                       frame_start;
  logic        [                   CTX_W-1:0] frame_start_ctx;
  logic                                       acq_abort;
  logic        [                   CTX_W-1:0] acq_abort_ctx;
  logic                                       acq_end_valid;
  logic        [                   CTX_W-1:0] acq_end_ctx;
  input_err_e                                 acq_end_err;
  logic        [ kr_ingress_pkg::INDEX_W-1:0] acq_end_chirp;
  logic        [                  STAT_W-1:0] acq_end_sat_count;
  logic        [                  STAT_W-1:0] acq_end_blank_count;
  logic                                       discard_chirp;
  logic                                       acq_done_valid;
  logic        [                   CTX_W-1:0] acq_done_ctx;
  logic        [kr_cube_pkg::ECC_TOTAL_W-1:0] acq_done_ecc_corr;
  logic        [kr_cube_pkg::ECC_TOTAL_W-1:0] acq_done_ecc_uncorr;

  logic                                       proc_start;
  logic        [                   CTX_W-1:0] proc_ctx;
  logic                                       proc_abort;
  logic                                       dfft_idle;
  logic                                       cfar_idle;
  logic                                       snap_idle;
  logic                                       afft_idle;
  logic                                       refine_idle;
  logic                                       proc_idle;

  assign proc_idle = dfft_idle && cfar_idle && snap_idle && afft_idle && refine_idle;

  // ==========================================================================
  // Front end
  // ==========================================================================

  logic       [NPORT-1:0] smp_valid;
  logic       [NPORT-1:0] smp_ready;
  lane_smp_t  [NPORT-1:0] smp;
  logic                   rbin_valid;
  logic                   rbin_ready;
  rbin_word_t             rbin;

  logic                   cube_wreq_valid;
  logic                   cube_wreq_ready;
  mem_req_t               cube_wreq;
  logic                   cube_wdata_valid;
  logic                   cube_wdata_ready;
  mem_wdata_t             cube_wdata;
  logic                   cube_bresp_valid;
  mem_bresp_t             cube_bresp;

  kr_ingress #(
      .NR_MAX(NR_MAX)
  ) u_ingress (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_axis_tvalid        ({i_s1_axis_tvalid, i_s0_axis_tvalid}),
      .o_axis_tready        ({o_s1_axis_tready, o_s0_axis_tready}),
      .i_axis_tdata         ({i_s1_axis_tdata, i_s0_axis_tdata}),
      .i_axis_tuser         ({i_s1_axis_tuser, i_s0_axis_tuser}),
      .i_ctx_cfg            (ctx_cfg),
      .i_arm_valid          (arm_valid),
      .i_arm_ctx            (arm_ctx),
      .o_frame_start        (frame_start),
      .o_frame_start_ctx    (frame_start_ctx),
      .i_acq_abort          (acq_abort),
      .i_acq_abort_ctx      (acq_abort_ctx),
      .o_acq_end_valid      (acq_end_valid),
      .o_acq_end_ctx        (acq_end_ctx),
      .o_acq_end_err        (acq_end_err),
      .o_acq_end_chirp      (acq_end_chirp),
      .o_acq_end_sat_count  (acq_end_sat_count),
      .o_acq_end_blank_count(acq_end_blank_count),
      .o_discard_chirp      (discard_chirp),
      .i_ram_wr_valid       (ram_wr_valid),
      .i_ram_wr             (ram_wr),
      .o_smp_valid          (smp_valid),
      .i_smp_ready          (smp_ready),
      .o_smp                (smp)
  );

  kr_rfft #(
      .NR_MAX(NR_MAX)
  ) u_rfft (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_cfg   (ctx_cfg),
      .i_smp_valid (smp_valid),
      .o_smp_ready (smp_ready),
      .i_smp       (smp),
      .o_word_valid(rbin_valid),
      .i_word_ready(rbin_ready),
      .o_word      (rbin)
  );

  kr_cube u_cube (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ctx_cfg            (ctx_cfg),
      .i_word_valid         (rbin_valid),
      .o_word_ready         (rbin_ready),
      .i_word               (rbin),
      .o_wreq_valid         (cube_wreq_valid),
      .i_wreq_ready         (cube_wreq_ready),
      .o_wreq               (cube_wreq),
      .o_wdata_valid        (cube_wdata_valid),
      .i_wdata_ready        (cube_wdata_ready),
      .o_wdata              (cube_wdata),
      .i_bresp_valid        (cube_bresp_valid),
      .i_bresp              (cube_bresp),
      .o_acq_done_valid     (acq_done_valid),
      .o_acq_done_ctx       (acq_done_ctx),
      .o_acq_done_ecc_corr  (acq_done_ecc_corr),
      .o_acq_done_ecc_uncorr(acq_done_ecc_uncorr)
  );

  // ==========================================================================
  // Back end
  // ==========================================================================

  logic                                    dfft_rreq_valid;
  logic                                    dfft_rreq_ready;
  mem_req_t                                dfft_rreq;
  logic                                    dfft_rdata_valid;
  logic                                    dfft_rdata_ready;
  mem_rdata_t                              dfft_rdata;
  logic                                    dfft_wreq_valid;
  logic                                    dfft_wreq_ready;
  mem_req_t                                dfft_wreq;
  logic                                    dfft_wdata_valid;
  logic                                    dfft_wdata_ready;
  mem_wdata_t                              dfft_wdata;
  logic                                    dfft_bresp_valid;
  mem_bresp_t                              dfft_bresp;
  logic        [kr_snap_pkg::COMMIT_W-1:0] commit_rbins;

  logic                                    pw_valid;
  logic                                    pw_ready;
  power_word_t                             pw;
  logic                                    det_valid;
  logic                                    det_ready;
  det_t                                    det;
  logic        [               STAT_W-1:0] det_total;
  logic                                    det_overflow;

  logic                                    snap_rreq_valid;
  logic                                    snap_rreq_ready;
  mem_req_t                                snap_rreq;
  logic                                    snap_rdata_valid;
  logic                                    snap_rdata_ready;
  mem_rdata_t                              snap_rdata;
  logic                                    grid_valid;
  logic                                    grid_ready;
  grid_smp_t                               grid;

  logic                                    ref_valid;
  logic                                    ref_ready;
  refine_smp_t                             ref_smp;
  logic                                    fft_pc_valid;
  logic                                    fft_pc_ready;
  pc_item_t                                fft_pc;
  logic                                    pc_valid;
  logic                                    pc_ready;
  pc_item_t                                pc;

  kr_dfft #(
      .ND_MAX(ND_MAX)
  ) u_dfft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (proc_start),
      .i_start_ctx   (proc_ctx),
      .i_abort       (proc_abort),
      .o_idle        (dfft_idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .o_rreq_valid  (dfft_rreq_valid),
      .i_rreq_ready  (dfft_rreq_ready),
      .o_rreq        (dfft_rreq),
      .i_rdata_valid (dfft_rdata_valid),
      .o_rdata_ready (dfft_rdata_ready),
      .i_rdata       (dfft_rdata),
      .o_wreq_valid  (dfft_wreq_valid),
      .i_wreq_ready  (dfft_wreq_ready),
      .o_wreq        (dfft_wreq),
      .o_wdata_valid (dfft_wdata_valid),
      .i_wdata_ready (dfft_wdata_ready),
      .o_wdata       (dfft_wdata),
      .i_bresp_valid (dfft_bresp_valid),
      .i_bresp       (dfft_bresp),
      .o_commit_rbins(commit_rbins),
      .o_pw_valid    (pw_valid),
      .i_pw_ready    (pw_ready),
      .o_pw          (pw)
  );

  kr_cfar #(
      .ND_MAX(ND_MAX)
  ) u_cfar (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (proc_start),
      .i_start_ctx   (proc_ctx),
      .i_abort       (proc_abort),
      .o_idle        (cfar_idle),
      .i_pw_valid    (pw_valid),
      .o_pw_ready    (pw_ready),
      .i_pw          (pw),
      .o_det_valid   (det_valid),
      .i_det_ready   (det_ready),
      .o_det         (det),
      .o_det_total   (det_total),
      .o_det_overflow(det_overflow)
  );

  kr_snap u_snap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (proc_start),
      .i_start_ctx   (proc_ctx),
      .i_abort       (proc_abort),
      .o_idle        (snap_idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .i_det_valid   (det_valid),
      .o_det_ready   (det_ready),
      .i_det         (det),
      .i_commit_rbins(commit_rbins),
      .o_rreq_valid  (snap_rreq_valid),
      .i_rreq_ready  (snap_rreq_ready),
      .o_rreq        (snap_rreq),
      .i_rdata_valid (snap_rdata_valid),
      .o_rdata_ready (snap_rdata_ready),
      .i_rdata       (snap_rdata),
      .o_grid_valid  (grid_valid),
      .i_grid_ready  (grid_ready),
      .o_grid        (grid)
  );

  kr_afft u_afft (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_cfg   (ctx_cfg),
      .i_start     (proc_start),
      .i_start_ctx (proc_ctx),
      .i_abort     (proc_abort),
      .o_idle      (afft_idle),
      .i_grid_valid(grid_valid),
      .o_grid_ready(grid_ready),
      .i_grid      (grid),
      .o_pc_valid  (fft_pc_valid),
      .i_pc_ready  (fft_pc_ready),
      .o_pc        (fft_pc),
      .o_ref_valid (ref_valid),
      .i_ref_ready (ref_ready),
      .o_ref       (ref_smp)
  );

  kr_refine u_refine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_cfg     (ctx_cfg),
      .i_start       (proc_start),
      .i_start_ctx   (proc_ctx),
      .i_abort       (proc_abort),
      .o_idle        (refine_idle),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .i_ref_valid   (ref_valid),
      .o_ref_ready   (ref_ready),
      .i_ref         (ref_smp),
      .i_pc_valid    (fft_pc_valid),
      .o_pc_ready    (fft_pc_ready),
      .i_pc          (fft_pc),
      .o_pc_valid    (pc_valid),
      .i_pc_ready    (pc_ready),
      .o_pc          (pc)
  );

  // ==========================================================================
  // Control, registers and AXI manager
  // ==========================================================================

  kr_ctl #(
      .NR_MAX(NR_MAX),
      .ND_MAX(ND_MAX)
  ) u_ctl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .i_apb_pprot          (i_apb_pprot),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pready         (o_apb_pready),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_axi_awvalid        (o_axi_awvalid),
      .i_axi_awready        (i_axi_awready),
      .o_axi_awid           (o_axi_awid),
      .o_axi_awaddr         (o_axi_awaddr),
      .o_axi_awlen          (o_axi_awlen),
      .o_axi_awsize         (o_axi_awsize),
      .o_axi_awburst        (o_axi_awburst),
      .o_axi_awcache        (o_axi_awcache),
      .o_axi_awprot         (o_axi_awprot),
      .o_axi_wvalid         (o_axi_wvalid),
      .i_axi_wready         (i_axi_wready),
      .o_axi_wdata          (o_axi_wdata),
      .o_axi_wstrb          (o_axi_wstrb),
      .o_axi_wlast          (o_axi_wlast),
      .i_axi_bvalid         (i_axi_bvalid),
      .o_axi_bready         (o_axi_bready),
      .i_axi_bid            (i_axi_bid),
      .i_axi_bresp          (i_axi_bresp),
      .o_axi_arvalid        (o_axi_arvalid),
      .i_axi_arready        (i_axi_arready),
      .o_axi_arid           (o_axi_arid),
      .o_axi_araddr         (o_axi_araddr),
      .o_axi_arlen          (o_axi_arlen),
      .o_axi_arsize         (o_axi_arsize),
      .o_axi_arburst        (o_axi_arburst),
      .o_axi_arcache        (o_axi_arcache),
      .o_axi_arprot         (o_axi_arprot),
      .i_axi_rvalid         (i_axi_rvalid),
      .o_axi_rready         (o_axi_rready),
      .i_axi_rid            (i_axi_rid),
      .i_axi_rdata          (i_axi_rdata),
      .i_axi_rresp          (i_axi_rresp),
      .i_axi_rlast          (i_axi_rlast),
      .o_irq_done           (o_irq_done),
      .o_irq_overflow       (o_irq_overflow),
      .o_irq_error          (o_irq_error),
      .o_ctx_cfg            (ctx_cfg),
      .o_ram_wr_valid       (ram_wr_valid),
      .o_ram_wr             (ram_wr),
      .o_arm_valid          (arm_valid),
      .o_arm_ctx            (arm_ctx),
      .i_frame_start        (frame_start),
      .i_frame_start_ctx    (frame_start_ctx),
      .o_acq_abort          (acq_abort),
      .o_acq_abort_ctx      (acq_abort_ctx),
      .i_acq_end_valid      (acq_end_valid),
      .i_acq_end_ctx        (acq_end_ctx),
      .i_acq_end_err        (acq_end_err),
      .i_acq_end_chirp      (acq_end_chirp),
      .i_acq_end_sat_count  (acq_end_sat_count),
      .i_acq_end_blank_count(acq_end_blank_count),
      .i_discard_chirp      (discard_chirp),
      .i_acq_done_valid     (acq_done_valid),
      .i_acq_done_ctx       (acq_done_ctx),
      .i_acq_done_ecc_corr  (acq_done_ecc_corr),
      .i_acq_done_ecc_uncorr(acq_done_ecc_uncorr),
      .o_proc_start         (proc_start),
      .o_proc_ctx           (proc_ctx),
      .o_proc_abort         (proc_abort),
      .i_proc_idle          (proc_idle),
      .i_det_total          (det_total),
      .i_det_overflow       (det_overflow),
      .i_det_eof            (det_valid && det_ready && det.eof),
      .i_pc_valid           (pc_valid),
      .o_pc_ready           (pc_ready),
      .i_pc                 (pc),
      .i_cube_wreq_valid    (cube_wreq_valid),
      .o_cube_wreq_ready    (cube_wreq_ready),
      .i_cube_wreq          (cube_wreq),
      .i_cube_wdata_valid   (cube_wdata_valid),
      .o_cube_wdata_ready   (cube_wdata_ready),
      .i_cube_wdata         (cube_wdata),
      .o_cube_bresp_valid   (cube_bresp_valid),
      .o_cube_bresp         (cube_bresp),
      .i_dfft_rreq_valid    (dfft_rreq_valid),
      .o_dfft_rreq_ready    (dfft_rreq_ready),
      .i_dfft_rreq          (dfft_rreq),
      .o_dfft_rdata_valid   (dfft_rdata_valid),
      .i_dfft_rdata_ready   (dfft_rdata_ready),
      .o_dfft_rdata         (dfft_rdata),
      .i_dfft_wreq_valid    (dfft_wreq_valid),
      .o_dfft_wreq_ready    (dfft_wreq_ready),
      .i_dfft_wreq          (dfft_wreq),
      .i_dfft_wdata_valid   (dfft_wdata_valid),
      .o_dfft_wdata_ready   (dfft_wdata_ready),
      .i_dfft_wdata         (dfft_wdata),
      .o_dfft_bresp_valid   (dfft_bresp_valid),
      .o_dfft_bresp         (dfft_bresp),
      .i_snap_rreq_valid    (snap_rreq_valid),
      .o_snap_rreq_ready    (snap_rreq_ready),
      .i_snap_rreq          (snap_rreq),
      .o_snap_rdata_valid   (snap_rdata_valid),
      .i_snap_rdata_ready   (snap_rdata_ready),
      .o_snap_rdata         (snap_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Flops take their reset at the first edge in reset, so the ports are
  // checked from the second consecutive edge. The edge counter exists only in
  // simulation and is cleared by an initial block, because the block's own
  // registers are random until the first reset edge.
  logic [1:0] reset_edges_r;

  initial reset_edges_r = '0;

  always @(posedge i_clk) begin
    if (i_rst_n) reset_edges_r <= '0;
    else if (reset_edges_r != 2'd2) reset_edges_r <= reset_edges_r + 2'd1;
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_edges_r == 2'd2 |->
                   !o_s0_axis_tready && !o_s1_axis_tready && !o_apb_pready &&
                   !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid);
`endif

endmodule
