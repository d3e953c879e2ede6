// ============================================================================
// kr_ctl_regs_formal.sv : tuning bank proof harness
// ============================================================================

module kr_ctl_regs_formal
  import kr_pkg::*;
#(
    localparam int INDEX_W = 13
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    // APB4
    input logic                         i_apb_psel,
    input logic                         i_apb_penable,
    input logic                         i_apb_pwrite,
    input logic [  APB_ADDR_W-1:0]      i_apb_paddr,
    input logic [  APB_DATA_W-1:0]      i_apb_pwdata,
    input logic [APB_DATA_W/8-1:0]      i_apb_pstrb,
    // Scheduler and front end
    input logic                         i_frame_start,
    input logic [       CTX_W-1:0]      i_frame_start_ctx,
    input logic [        NCTX-1:0]      i_ctx_started,
    input logic [        NCTX-1:0]      i_ctx_busy,
    input logic                         i_fetch_busy,
    input logic [    NCFG_RAM-1:0][1:0] i_bank_latched_next,
    input logic                         i_acquiring,
    input logic                         i_processing,
    input logic                         i_retire,
    input logic                         i_retire_overflow,
    input logic                         i_retire_error,
    // Status and errors
    input logic                         i_axi_idle,
    input logic                         i_fetch_err,
    input logic [             7:0]      i_fetch_err_code,
    input logic [  AXI_ADDR_W-1:0]      i_fetch_err_addr,
    input logic [     INDEX_W-1:0]      i_fetch_err_index,
    input logic                         i_status_err,
    input logic [             7:0]      i_status_err_code,
    input logic [  AXI_ADDR_W-1:0]      i_status_err_addr,
    input logic [     INDEX_W-1:0]      i_status_err_index,
    input logic [            15:0]      i_status_err_frame_id,
    input logic                         i_discard_chirp
);

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                         apb_pready;
  logic        [APB_DATA_W-1:0] apb_prdata;
  logic                         apb_pslverr;
  logic                         enable;
  logic                         stop;
  logic        [    PAGE_W-1:0] ring_page;
  logic        [           3:0] log2_entries;
  logic        [   INDEX_W-1:0] ring_tail;
  logic        [   INDEX_W-1:0] ring_head;
  logic                         ring_restart;
  logic                         ring_halted;
  frame_cfg_t  [      NCTX-1:0] ctx_tuning;
  logic                         ram_wr_valid;
  cfg_ram_wr_t                  ram_wr;
  logic                         irq_done;
  logic                         irq_overflow;
  logic                         irq_error;

  kr_ctl_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .o_apb_prdata         (apb_prdata),
      .o_apb_pready         (apb_pready),
      .o_apb_pslverr        (apb_pslverr),
      .o_enable             (enable),
      .o_stop               (stop),
      .o_ring_page          (ring_page),
      .o_log2_entries       (log2_entries),
      .o_ring_tail          (ring_tail),
      .o_ring_head          (ring_head),
      .o_ring_restart       (ring_restart),
      .o_ring_halted        (ring_halted),
      .i_ring_halt          (i_fetch_err),
      .i_fetch_busy         (i_fetch_busy),
      .i_axi_idle           (i_axi_idle),
      .i_acquiring          (i_acquiring),
      .i_processing         (i_processing),
      .i_ctx_busy           (i_ctx_busy),
      .i_frame_start        (i_frame_start),
      .i_frame_start_ctx    (i_frame_start_ctx),
      .i_ctx_started        (i_ctx_started),
      .o_ctx_tuning         (ctx_tuning),
      .i_bank_latched_next  (i_bank_latched_next),
      .o_ram_wr_valid       (ram_wr_valid),
      .o_ram_wr             (ram_wr),
      .i_retire             (i_retire),
      .i_retire_overflow    (i_retire_overflow),
      .i_retire_error       (i_retire_error),
      .i_fetch_err          (i_fetch_err),
      .i_fetch_err_code     (i_fetch_err_code),
      .i_fetch_err_addr     (i_fetch_err_addr),
      .i_fetch_err_index    (i_fetch_err_index),
      .i_status_err         (i_status_err),
      .i_status_err_code    (i_status_err_code),
      .i_status_err_addr    (i_status_err_addr),
      .i_status_err_index   (i_status_err_index),
      .i_status_err_frame_id(i_status_err_frame_id),
      .i_discard_chirp      (i_discard_chirp),
      .o_irq_done           (irq_done),
      .o_irq_overflow       (irq_overflow),
      .o_irq_error          (irq_error)
  );

  // Outputs outside the proved properties
  logic unused_outputs;

  assign unused_outputs = ^{
      apb_prdata,
      apb_pslverr,
      enable,
      stop,
      ring_page,
      log2_entries,
      ring_tail,
      ring_head,
      ring_restart,
      ring_halted,
      ctx_tuning,
      ram_wr_valid,
      ram_wr,
      irq_done,
      irq_overflow,
      irq_error
  };

  // ==========================================================================
  // Environment
  // ==========================================================================

  localparam int TRANSFER_W = 1 + APB_ADDR_W + APB_DATA_W + APB_DATA_W / 8;

  logic                  first_r = 1'b1;
  logic                  setup_q;
  logic                  wait_q;
  logic [TRANSFER_W-1:0] transfer_q;
  logic                  frame_start_q;
  logic [     CTX_W-1:0] frame_start_ctx_q;
  logic [      NCTX-1:0] started_q;

  always_ff @(posedge i_clk) begin
    first_r           <= 1'b0;
    setup_q           <= i_rst_n && i_apb_psel && !i_apb_penable;
    wait_q            <= i_rst_n && i_apb_psel && i_apb_penable && !apb_pready;
    transfer_q        <= {i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb};
    frame_start_q     <= i_frame_start;
    frame_start_ctx_q <= i_frame_start_ctx;
    started_q         <= i_ctx_started;
  end

  // Reset in the first cycle, free afterwards
  e_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // APB4 phases
  e_enable_has_select :
  assume property (@(posedge i_clk) !i_apb_penable || i_apb_psel);
  e_setup_then_access :
  assume property (@(posedge i_clk) !setup_q || !i_rst_n || (i_apb_psel && i_apb_penable));
  e_access_held :
  assume property (@(posedge i_clk) !wait_q || !i_rst_n || (i_apb_psel && i_apb_penable));
  e_access_after_setup :
  assume property (@(posedge i_clk) setup_q || wait_q || !i_apb_penable);
  e_transfer_stable :
  assume property (@(posedge i_clk) !(setup_q || wait_q) || !i_apb_penable ||
                   ({i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb} == transfer_q));

  // Scheduler guarantees, proved in kr_ctl_sched_formal
  e_start_not_started :
  assume property (@(posedge i_clk) !i_frame_start || !i_ctx_started[i_frame_start_ctx]);
  for (genvar x = 0; x < NCTX; x++) begin : g_context
    e_started_at_start :
    assume property (@(posedge i_clk) first_r || started_q[x] || !i_ctx_started[x] ||
                     (frame_start_q && (int'(frame_start_ctx_q) == x)));
  end

endmodule
