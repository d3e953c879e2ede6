// ============================================================================
// kr_ctl.sv : registers, descriptor ring, scheduler and AXI manager
// ============================================================================

module kr_ctl
  import kr_pkg::*, kr_ctl_pkg::*;
#(
    parameter int NR_MAX = kr_pkg::NR_MAX,
    parameter int ND_MAX = kr_pkg::ND_MAX
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // APB4 subordinate
    input  logic                           i_apb_psel,
    input  logic                           i_apb_penable,
    input  logic                           i_apb_pwrite,
    input  logic        [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic        [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic        [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic        [             2:0] i_apb_pprot,
    output logic        [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                           o_apb_pready,
    output logic                           o_apb_pslverr,
    // AXI4 manager
    output logic                           o_axi_awvalid,
    input  logic                           i_axi_awready,
    output logic        [    AXI_ID_W-1:0] o_axi_awid,
    output logic        [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic        [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic        [             2:0] o_axi_awsize,
    output logic        [             1:0] o_axi_awburst,
    output logic        [             3:0] o_axi_awcache,
    output logic        [             2:0] o_axi_awprot,
    output logic                           o_axi_wvalid,
    input  logic                           i_axi_wready,
    output logic        [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic        [  AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                           o_axi_wlast,
    input  logic                           i_axi_bvalid,
    output logic                           o_axi_bready,
    input  logic        [    AXI_ID_W-1:0] i_axi_bid,
    input  logic        [             1:0] i_axi_bresp,
    output logic                           o_axi_arvalid,
    input  logic                           i_axi_arready,
    output logic        [    AXI_ID_W-1:0] o_axi_arid,
    output logic        [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic        [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic        [             2:0] o_axi_arsize,
    output logic        [             1:0] o_axi_arburst,
    output logic        [             3:0] o_axi_arcache,
    output logic        [             2:0] o_axi_arprot,
    input  logic                           i_axi_rvalid,
    output logic                           o_axi_rready,
    input  logic        [    AXI_ID_W-1:0] i_axi_rid,
    input  logic        [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic        [             1:0] i_axi_rresp,
    input  logic                           i_axi_rlast,
    // Interrupts
    output logic                           o_irq_done,
    output logic                           o_irq_overflow,
    output logic                           o_irq_error,
    // Frame contexts and configuration RAM loads
    output frame_cfg_t  [        NCTX-1:0] o_ctx_cfg,
    output logic                           o_ram_wr_valid,
    output cfg_ram_wr_t                    o_ram_wr,
    // Acquisition
    output logic                           o_arm_valid,
    output logic        [       CTX_W-1:0] o_arm_ctx,
    input  logic                           i_frame_start,
    input  logic        [       CTX_W-1:0] i_frame_start_ctx,
    output logic                           o_acq_abort,
    output logic        [       CTX_W-1:0] o_acq_abort_ctx,
    input  logic                           i_acq_end_valid,
    input  logic        [       CTX_W-1:0] i_acq_end_ctx,
    input  input_err_e                     i_acq_end_err,
    input  logic        [     CHIRP_W-1:0] i_acq_end_chirp,
    input  logic        [     COUNT_W-1:0] i_acq_end_sat_count,
    input  logic        [     COUNT_W-1:0] i_acq_end_blank_count,
    input  logic                           i_discard_chirp,
    input  logic                           i_acq_done_valid,
    input  logic        [       CTX_W-1:0] i_acq_done_ctx,
    input  logic        [ ECC_COUNT_W-1:0] i_acq_done_ecc_corr,
    input  logic        [ ECC_COUNT_W-1:0] i_acq_done_ecc_uncorr,
    // Processing
    output logic                           o_proc_start,
    output logic        [       CTX_W-1:0] o_proc_ctx,
    output logic                           o_proc_abort,
    input  logic                           i_proc_idle,
    input  logic        [     COUNT_W-1:0] i_det_total,
    input  logic                           i_det_overflow,
    input  logic                           i_det_eof,
    // Point records
    input  logic                           i_pc_valid,
    output logic                           o_pc_ready,
    input  pc_item_t                       i_pc,
    // Write client 0: cube writer
    input  logic                           i_cube_wreq_valid,
    output logic                           o_cube_wreq_ready,
    input  mem_req_t                       i_cube_wreq,
    input  logic                           i_cube_wdata_valid,
    output logic                           o_cube_wdata_ready,
    input  mem_wdata_t                     i_cube_wdata,
    output logic                           o_cube_bresp_valid,
    output mem_bresp_t                     o_cube_bresp,
    // Read and write client 1: Doppler pass
    input  logic                           i_dfft_rreq_valid,
    output logic                           o_dfft_rreq_ready,
    input  mem_req_t                       i_dfft_rreq,
    output logic                           o_dfft_rdata_valid,
    input  logic                           i_dfft_rdata_ready,
    output mem_rdata_t                     o_dfft_rdata,
    input  logic                           i_dfft_wreq_valid,
    output logic                           o_dfft_wreq_ready,
    input  mem_req_t                       i_dfft_wreq,
    input  logic                           i_dfft_wdata_valid,
    output logic                           o_dfft_wdata_ready,
    input  mem_wdata_t                     i_dfft_wdata,
    output logic                           o_dfft_bresp_valid,
    output mem_bresp_t                     o_dfft_bresp,
    // Read client 2: snapshot gather
    input  logic                           i_snap_rreq_valid,
    output logic                           o_snap_rreq_ready,
    input  mem_req_t                       i_snap_rreq,
    output logic                           o_snap_rdata_valid,
    input  logic                           i_snap_rdata_ready,
    output mem_rdata_t                     o_snap_rdata
);

  localparam int INDEX_W = RING_INDEX_W;
  localparam int CLIENT_W = 2;
  localparam int NUM_RD = 3;
  localparam int NUM_WR = 4;
  localparam int RD_DESC = 0;
  localparam int RD_DFFT = 1;
  localparam int RD_SNAP = 2;
  localparam int WR_CUBE = 0;
  localparam int WR_DFFT = 1;
  localparam int WR_PC = 2;
  localparam int WR_STATUS = 3;

  // PPROT carries nothing the block uses
  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  logic                                       enable;
  logic                                       stop;
  logic       [        PAGE_W-1:0]            ring_page;
  logic       [LOG2_ENTRIES_W-1:0]            log2_entries;
  logic       [       INDEX_W-1:0]            ring_tail;
  logic       [       INDEX_W-1:0]            ring_head;
  logic                                       ring_restart;
  logic                                       ring_halted;
  logic                                       fetch_busy;
  logic                                       axi_idle;
  logic                                       acquiring;
  logic                                       processing;
  logic       [          NCTX-1:0]            ctx_busy;
  logic       [          NCTX-1:0]            ctx_started;
  logic       [          NCTX-1:0]            mem_ctx_busy;
  frame_cfg_t [          NCTX-1:0]            ctx_tuning;
  frame_cfg_t [          NCTX-1:0]            ctx_desc;
  logic       [      NCFG_RAM-1:0][NBANK-1:0] bank_latched;
  logic       [      NCFG_RAM-1:0][NBANK-1:0] bank_latched_next;
  logic                                       retire;
  logic                                       retire_overflow;
  logic                                       retire_error;
  logic                                       fetch_err;
  logic       [      STATUS_W-1:0]            fetch_err_code;
  logic       [    AXI_ADDR_W-1:0]            fetch_err_addr;
  logic       [       INDEX_W-1:0]            fetch_err_index;
  logic                                       status_err;
  logic       [      STATUS_W-1:0]            status_err_code;
  logic       [    AXI_ADDR_W-1:0]            status_err_addr;
  logic       [       INDEX_W-1:0]            status_err_index;
  logic       [    FRAME_ID_W-1:0]            status_err_frame_id;
  logic                                       ctx_free;
  logic       [         CTX_W-1:0]            ctx_next;
  logic                                       desc_valid;
  logic                                       desc_ok;
  logic       [       INDEX_W-1:0]            desc_index;
  frame_cfg_t                                 desc_cfg;
  logic                                       pcw_done;
  logic       [       COUNT_W-1:0]            pcw_records;
  logic       [       COUNT_W-1:0]            pcw_dropped;
  logic       [       COUNT_W-1:0]            pcw_refined;

  logic       [        NUM_RD-1:0]            rreq_valid;
  logic       [        NUM_RD-1:0]            rreq_ready;
  mem_req_t   [        NUM_RD-1:0]            rreq;
  logic       [        NUM_RD-1:0]            rdata_valid;
  logic       [        NUM_RD-1:0]            rdata_ready;
  mem_rdata_t [        NUM_RD-1:0]            rdata;
  logic       [        NUM_WR-1:0]            wreq_valid;
  logic       [        NUM_WR-1:0]            wreq_ready;
  mem_req_t   [        NUM_WR-1:0]            wreq;
  logic       [        NUM_WR-1:0]            wdata_valid;
  logic       [        NUM_WR-1:0]            wdata_ready;
  mem_wdata_t [        NUM_WR-1:0]            wdata;
  logic       [        NUM_WR-1:0]            bresp_valid;
  mem_bresp_t [        NUM_WR-1:0]            bresp;
  logic                                       rd_err_valid;
  logic       [      CLIENT_W-1:0]            rd_err_client;
  logic       [         CTX_W-1:0]            rd_err_ctx;
  logic       [               1:0]            rd_err_resp;
  logic       [    AXI_ADDR_W-1:0]            rd_err_addr;
  logic                                       wr_err_valid;
  logic       [      CLIENT_W-1:0]            wr_err_client;
  logic       [         CTX_W-1:0]            wr_err_ctx;
  logic       [               1:0]            wr_err_resp;
  logic       [    AXI_ADDR_W-1:0]            wr_err_addr;

  // ==========================================================================
  // Context configuration
  // ==========================================================================

  // Descriptor and tuning fields are disjoint, and each side drives the
  // other's fields to zero.
  always_comb begin
    for (int x = 0; x < NCTX; x++) begin
      o_ctx_cfg[x] = ctx_desc[x] | ctx_tuning[x];
    end
  end

  // ==========================================================================
  // Register file
  // ==========================================================================

  kr_ctl_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pready         (o_apb_pready),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_enable             (enable),
      .o_stop               (stop),
      .o_ring_page          (ring_page),
      .o_log2_entries       (log2_entries),
      .o_ring_tail          (ring_tail),
      .o_ring_head          (ring_head),
      .o_ring_restart       (ring_restart),
      .o_ring_halted        (ring_halted),
      .i_ring_halt          (fetch_err),
      .i_fetch_busy         (fetch_busy),
      .i_axi_idle           (axi_idle),
      .i_acquiring          (acquiring),
      .i_processing         (processing),
      .i_ctx_busy           (ctx_busy),
      .i_frame_start        (i_frame_start),
      .i_frame_start_ctx    (i_frame_start_ctx),
      .i_ctx_started        (ctx_started),
      .o_ctx_tuning         (ctx_tuning),
      .i_bank_latched_next  (bank_latched_next),
      .o_ram_wr_valid       (o_ram_wr_valid),
      .o_ram_wr             (o_ram_wr),
      .i_retire             (retire),
      .i_retire_overflow    (retire_overflow),
      .i_retire_error       (retire_error),
      .i_fetch_err          (fetch_err),
      .i_fetch_err_code     (fetch_err_code),
      .i_fetch_err_addr     (fetch_err_addr),
      .i_fetch_err_index    (fetch_err_index),
      .i_status_err         (status_err),
      .i_status_err_code    (status_err_code),
      .i_status_err_addr    (status_err_addr),
      .i_status_err_index   (status_err_index),
      .i_status_err_frame_id(status_err_frame_id),
      .i_discard_chirp      (i_discard_chirp),
      .o_irq_done           (o_irq_done),
      .o_irq_overflow       (o_irq_overflow),
      .o_irq_error          (o_irq_error)
  );

  // ==========================================================================
  // Descriptor ring
  // ==========================================================================

  kr_ctl_ring #(
      .NR_MAX(NR_MAX),
      .ND_MAX(ND_MAX)
  ) u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable),
      .i_ring_page      (ring_page),
      .i_log2_entries   (log2_entries),
      .i_ring_tail      (ring_tail),
      .i_ring_head      (ring_head),
      .i_ring_restart   (ring_restart),
      .i_ring_halted    (ring_halted),
      .o_fetch_busy     (fetch_busy),
      .i_ctx_free       (ctx_free),
      .i_ctx_next       (ctx_next),
      .o_rreq_valid     (rreq_valid[RD_DESC]),
      .i_rreq_ready     (rreq_ready[RD_DESC]),
      .o_rreq           (rreq[RD_DESC]),
      .i_rdata_valid    (rdata_valid[RD_DESC]),
      .o_rdata_ready    (rdata_ready[RD_DESC]),
      .i_rdata          (rdata[RD_DESC]),
      .i_rd_err_valid   (rd_err_valid && (rd_err_client == CLIENT_W'(RD_DESC))),
      .i_rd_err_resp    (rd_err_resp),
      .o_desc_valid     (desc_valid),
      .o_desc_ok        (desc_ok),
      .o_desc_index     (desc_index),
      .o_desc_cfg       (desc_cfg),
      .o_fetch_err      (fetch_err),
      .o_fetch_err_code (fetch_err_code),
      .o_fetch_err_addr (fetch_err_addr),
      .o_fetch_err_index(fetch_err_index)
  );

  // ==========================================================================
  // Frame scheduler
  // ==========================================================================

  kr_ctl_sched u_sched (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_desc_valid         (desc_valid),
      .i_desc_ok            (desc_ok),
      .i_desc_index         (desc_index),
      .i_desc_cfg           (desc_cfg),
      .o_ctx_free           (ctx_free),
      .o_ctx_next           (ctx_next),
      .o_ctx_desc           (ctx_desc),
      .o_ctx_busy           (ctx_busy),
      .o_ctx_started        (ctx_started),
      .o_acquiring          (acquiring),
      .o_processing         (processing),
      .o_bank_latched       (bank_latched),
      .o_bank_latched_next  (bank_latched_next),
      .o_arm_valid          (o_arm_valid),
      .o_arm_ctx            (o_arm_ctx),
      .i_frame_start        (i_frame_start),
      .i_frame_start_ctx    (i_frame_start_ctx),
      .o_acq_abort          (o_acq_abort),
      .o_acq_abort_ctx      (o_acq_abort_ctx),
      .i_acq_end_valid      (i_acq_end_valid),
      .i_acq_end_ctx        (i_acq_end_ctx),
      .i_acq_end_err        (i_acq_end_err),
      .i_acq_end_chirp      (i_acq_end_chirp),
      .i_acq_end_sat_count  (i_acq_end_sat_count),
      .i_acq_end_blank_count(i_acq_end_blank_count),
      .i_acq_done_valid     (i_acq_done_valid),
      .i_acq_done_ctx       (i_acq_done_ctx),
      .i_acq_done_ecc_corr  (i_acq_done_ecc_corr),
      .i_acq_done_ecc_uncorr(i_acq_done_ecc_uncorr),
      .o_proc_start         (o_proc_start),
      .o_proc_ctx           (o_proc_ctx),
      .o_proc_abort         (o_proc_abort),
      .i_proc_idle          (i_proc_idle),
      .i_det_total          (i_det_total),
      .i_det_overflow       (i_det_overflow),
      .i_det_eof            (i_det_eof),
      .i_pcw_done           (pcw_done),
      .i_pcw_records        (pcw_records),
      .i_pcw_dropped        (pcw_dropped),
      .i_pcw_refined        (pcw_refined),
      .i_mem_ctx_busy       (mem_ctx_busy),
      .i_rd_err_valid       (rd_err_valid),
      .i_rd_err_client      (rd_err_client),
      .i_rd_err_ctx         (rd_err_ctx),
      .i_rd_err_resp        (rd_err_resp),
      .i_rd_err_addr        (rd_err_addr),
      .i_wr_err_valid       (wr_err_valid),
      .i_wr_err_client      (wr_err_client),
      .i_wr_err_ctx         (wr_err_ctx),
      .i_wr_err_resp        (wr_err_resp),
      .i_wr_err_addr        (wr_err_addr),
      .o_wreq_valid         (wreq_valid[WR_STATUS]),
      .i_wreq_ready         (wreq_ready[WR_STATUS]),
      .o_wreq               (wreq[WR_STATUS]),
      .o_wdata_valid        (wdata_valid[WR_STATUS]),
      .i_wdata_ready        (wdata_ready[WR_STATUS]),
      .o_wdata              (wdata[WR_STATUS]),
      .i_bresp_valid        (bresp_valid[WR_STATUS]),
      .o_retire             (retire),
      .o_retire_overflow    (retire_overflow),
      .o_retire_error       (retire_error),
      .o_status_err         (status_err),
      .o_status_err_code    (status_err_code),
      .o_status_err_addr    (status_err_addr),
      .o_status_err_index   (status_err_index),
      .o_status_err_frame_id(status_err_frame_id)
  );

  // ==========================================================================
  // Point-cloud writer
  // ==========================================================================

  kr_ctl_pcw u_pcw (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_proc_start  (o_proc_start),
      .i_proc_ctx    (o_proc_ctx),
      .i_pc_page     (ctx_desc[o_proc_ctx].pc_page),
      .i_record_limit(ctx_desc[o_proc_ctx].record_limit),
      .i_abort       (o_proc_abort),
      .i_pc_valid    (i_pc_valid),
      .o_pc_ready    (o_pc_ready),
      .i_pc          (i_pc),
      .o_wreq_valid  (wreq_valid[WR_PC]),
      .i_wreq_ready  (wreq_ready[WR_PC]),
      .o_wreq        (wreq[WR_PC]),
      .o_wdata_valid (wdata_valid[WR_PC]),
      .i_wdata_ready (wdata_ready[WR_PC]),
      .o_wdata       (wdata[WR_PC]),
      .i_bresp_valid (bresp_valid[WR_PC]),
      .o_done        (pcw_done),
      .o_records     (pcw_records),
      .o_dropped     (pcw_dropped),
      .o_refined     (pcw_refined)
  );

  // ==========================================================================
  // Client ports
  // ==========================================================================

  assign rreq_valid[RD_DFFT]  = i_dfft_rreq_valid;
  assign rreq[RD_DFFT]        = i_dfft_rreq;
  assign o_dfft_rreq_ready    = rreq_ready[RD_DFFT];
  assign o_dfft_rdata_valid   = rdata_valid[RD_DFFT];
  assign rdata_ready[RD_DFFT] = i_dfft_rdata_ready;
  assign o_dfft_rdata         = rdata[RD_DFFT];

  assign rreq_valid[RD_SNAP]  = i_snap_rreq_valid;
  assign rreq[RD_SNAP]        = i_snap_rreq;
  assign o_snap_rreq_ready    = rreq_ready[RD_SNAP];
  assign o_snap_rdata_valid   = rdata_valid[RD_SNAP];
  assign rdata_ready[RD_SNAP] = i_snap_rdata_ready;
  assign o_snap_rdata         = rdata[RD_SNAP];

  assign wreq_valid[WR_CUBE]  = i_cube_wreq_valid;
  assign wreq[WR_CUBE]        = i_cube_wreq;
  assign o_cube_wreq_ready    = wreq_ready[WR_CUBE];
  assign wdata_valid[WR_CUBE] = i_cube_wdata_valid;
  assign wdata[WR_CUBE]       = i_cube_wdata;
  assign o_cube_wdata_ready   = wdata_ready[WR_CUBE];
  assign o_cube_bresp_valid   = bresp_valid[WR_CUBE];
  assign o_cube_bresp         = bresp[WR_CUBE];

  assign wreq_valid[WR_DFFT]  = i_dfft_wreq_valid;
  assign wreq[WR_DFFT]        = i_dfft_wreq;
  assign o_dfft_wreq_ready    = wreq_ready[WR_DFFT];
  assign wdata_valid[WR_DFFT] = i_dfft_wdata_valid;
  assign wdata[WR_DFFT]       = i_dfft_wdata;
  assign o_dfft_wdata_ready   = wdata_ready[WR_DFFT];
  assign o_dfft_bresp_valid   = bresp_valid[WR_DFFT];
  assign o_dfft_bresp         = bresp[WR_DFFT];

  // ==========================================================================
  // AXI4 manager
  // ==========================================================================

  kr_axi_mgr u_axi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (stop),
      .i_acquiring    (acquiring),
      .o_axi_idle     (axi_idle),
      .o_ctx_busy     (mem_ctx_busy),
      .i_rreq_valid   (rreq_valid),
      .o_rreq_ready   (rreq_ready),
      .i_rreq         (rreq),
      .o_rdata_valid  (rdata_valid),
      .i_rdata_ready  (rdata_ready),
      .o_rdata        (rdata),
      .i_wreq_valid   (wreq_valid),
      .o_wreq_ready   (wreq_ready),
      .i_wreq         (wreq),
      .i_wdata_valid  (wdata_valid),
      .o_wdata_ready  (wdata_ready),
      .i_wdata        (wdata),
      .o_bresp_valid  (bresp_valid),
      .o_bresp        (bresp),
      .o_rd_err_valid (rd_err_valid),
      .o_rd_err_client(rd_err_client),
      .o_rd_err_ctx   (rd_err_ctx),
      .o_rd_err_resp  (rd_err_resp),
      .o_rd_err_addr  (rd_err_addr),
      .o_wr_err_valid (wr_err_valid),
      .o_wr_err_client(wr_err_client),
      .o_wr_err_ctx   (wr_err_ctx),
      .o_wr_err_resp  (wr_err_resp),
      .o_wr_err_addr  (wr_err_addr),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_proc_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) processing && !o_proc_start |-> $stable(
      o_proc_ctx
  ));
  a_arm_ctx_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_valid |-> ctx_busy[o_arm_ctx]);

  // ==========================================================================
  // Simultaneous events
  // ==========================================================================

  logic                           ram_store;
  logic                           arm_valid_q;
  logic                           arm_first;
  logic                           arm_first_q;
  logic [NCFG_RAM-1:0]            arm_bank;
  logic [NCFG_RAM-1:0]            arm_bank_q;
  logic [NCFG_RAM-1:0][NBANK-1:0] latched_q;
  logic                           arm_banks_latched;
  logic                           store_meets_arm;
  logic                           store_latched;
  logic                           store_latched_before;

  always_ff @(posedge i_clk) begin
    arm_valid_q <= o_arm_valid;
    arm_first_q <= arm_first;
    arm_bank_q  <= arm_bank;
    latched_q   <= bank_latched;
  end

  // The first access cycle of a RAM_DATA write is the only one with PREADY low
  assign ram_store = i_rst_n && i_apb_psel && i_apb_penable && i_apb_pwrite && !o_apb_pready;
  assign arm_first = o_arm_valid && !arm_valid_q;
  assign arm_bank[RAM_RWIN] = ctx_desc[o_arm_ctx].rwin_bank;
  assign arm_bank[RAM_DWIN] = ctx_desc[o_arm_ctx].dwin_bank;
  assign arm_bank[RAM_CAL] = ctx_desc[o_arm_ctx].cal_bank;
  assign arm_bank[RAM_STEER] = ctx_desc[o_arm_ctx].steer_bank;
  assign arm_bank[RAM_UCODE] = ctx_desc[o_arm_ctx].ucode_bank;

  always_comb begin
    arm_banks_latched = 1'b1;
    for (int r = 0; r < NCFG_RAM; r++) begin
      if (!bank_latched[r][arm_bank_q[r]]) arm_banks_latched = 1'b0;
    end
  end

  assign store_latched = (int'(o_ram_wr.ram) < NCFG_RAM) &&
                         bank_latched[o_ram_wr.ram][o_ram_wr.bank];
  assign store_latched_before = (int'(o_ram_wr.ram) < NCFG_RAM) &&
                                latched_q[o_ram_wr.ram][o_ram_wr.bank];
  assign store_meets_arm = ram_store && arm_first && (int'(o_ram_wr.ram) < NCFG_RAM) &&
                           (o_ram_wr.bank == arm_bank[o_ram_wr.ram]);

  // CTRL write clearing ENABLE against the start of a descriptor fetch
  // A fetch ends by taking a context that was free or by halting the ring
  a_fetch_ends_in_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      fetch_busy
  ) && !fetch_busy |-> ((ctx_busy & ~$past(
      ctx_busy
  )) != '0) || ring_halted);

  // Fetch error against a status write error. Each reaches the register file
  // one cycle after the manager reports it, so errors received in one edge
  // are captured in one edge.
  a_fetch_err_at_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_err |-> $past(
      rd_err_valid && (rd_err_client == CLIENT_W'(RD_DESC))
  ));
  a_status_err_at_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_err == $past(
      wr_err_valid && (wr_err_client == CLIENT_W'(WR_STATUS))
  ));
  a_fetch_err_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_err_valid && (rd_err_client == CLIENT_W'(RD_DESC)) |->
                   rd_err_addr == fetch_err_addr);

  // RAM_DATA store against the arm of a frame that latches its bank. The
  // store is decided a cycle ahead, so it is also checked against the latches
  // of its own cycle.
  a_store_unlatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_wr_valid |-> !store_latched);
  a_store_before_arm_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   store_meets_arm |-> !store_latched || store_latched_before);
  a_arm_latches_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_first_q |-> arm_banks_latched);
  c_ctl_ram_store_at_arm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_meets_arm);
`endif

endmodule
