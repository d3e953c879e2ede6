// ============================================================================
// kr_ctl_regs_props.sv : shadow and active bank properties
// ============================================================================

module kr_ctl_regs_props
  import kr_pkg::*;
#(
    parameter int BANK_W  = 157,
    parameter int FIELD_W = 24
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_frame_start,
    input logic       [     CTX_W-1:0] i_frame_start_ctx,
    input logic       [      NCTX-1:0] i_ctx_started,
    input logic                        i_write_done,
    input logic                        i_commit_write,
    input logic       [APB_ADDR_W-1:0] i_apb_paddr,
    input logic       [   FIELD_W-1:0] i_apb_pwdata,
    input logic                        i_commit_pending,
    input logic       [    BANK_W-1:0] i_shadow,
    input logic       [    BANK_W-1:0] i_active,
    input frame_cfg_t [      NCTX-1:0] i_ctx_tuning
);

  // Field order of the tuning bank in kr_ctl_regs
  typedef struct packed {
    logic [3:0]  dc_shift;
    logic [15:0] frame_gap;
    logic [23:0] chirp_timeout;
    logic [15:0] intf_thresh;
    logic [7:0]  intf_taper;
    logic [15:0] cfar_scale_d;
    logic [15:0] cfar_scale_r;
    logic [15:0] refine_thresh;
    logic [15:0] order_thresh;
    logic [15:0] music_step;
    logic [4:0]  jac_iter;
    logic [3:0]  jac_sweeps;
  } bank_t;

  bank_t shadow;
  bank_t active;

  assign shadow = i_shadow;
  assign active = i_active;

  // ==========================================================================
  // Reference decode
  // ==========================================================================

  // Shadow bank after an accepted APB write, taken from the register map
  function automatic bank_t shadow_after(bank_t bank, logic [APB_ADDR_W-1:0] addr,
                                         logic [FIELD_W-1:0] data);
    bank_t next;
    next = bank;
    case (addr)
      16'h044: next.dc_shift = data[3:0];
      16'h048: next.frame_gap = data[15:0];
      16'h04C: next.chirp_timeout = data[23:0];
      16'h050: next.intf_thresh = data[15:0];
      16'h054: next.intf_taper = data[7:0];
      16'h058: next.cfar_scale_d = data[15:0];
      16'h05C: next.cfar_scale_r = data[15:0];
      16'h060: next.refine_thresh = data[15:0];
      16'h064: next.order_thresh = data[15:0];
      16'h068: next.music_step = data[15:0];
      16'h06C: begin
        next.jac_iter   = data[4:0];
        next.jac_sweeps = data[11:8];
      end
      default: ;
    endcase
    return next;
  endfunction

  // Context view of a bank, with every descriptor field zero
  function automatic frame_cfg_t context_view(bank_t bank);
    frame_cfg_t cfg;
    cfg               = '0;
    cfg.dc_shift      = bank.dc_shift;
    cfg.frame_gap     = bank.frame_gap;
    cfg.chirp_timeout = bank.chirp_timeout;
    cfg.intf_thresh   = bank.intf_thresh;
    cfg.intf_taper    = bank.intf_taper;
    cfg.cfar_scale_d  = bank.cfar_scale_d;
    cfg.cfar_scale_r  = bank.cfar_scale_r;
    cfg.refine_thresh = bank.refine_thresh;
    cfg.order_thresh  = bank.order_thresh;
    cfg.music_step    = bank.music_step;
    cfg.jac_iter      = bank.jac_iter;
    cfg.jac_sweeps    = bank.jac_sweeps;
    return cfg;
  endfunction

  logic swap;

  assign swap = i_frame_start && i_commit_pending;

`ifdef FORMAL

  // ==========================================================================
  // Proved form
  // ==========================================================================

  logic                        past_valid_r = 1'b0;
  logic                        rst_n_q;
  logic                        swap_q;
  logic                        frame_start_q;
  logic       [     CTX_W-1:0] frame_start_ctx_q;
  logic       [      NCTX-1:0] started_q;
  logic                        write_done_q;
  logic                        commit_write_q;
  logic       [APB_ADDR_W-1:0] paddr_q;
  logic       [   FIELD_W-1:0] pwdata_q;
  logic                        commit_pending_q;
  bank_t                       shadow_q;
  bank_t                       active_q;
  frame_cfg_t [      NCTX-1:0] ctx_tuning_q;
  logic                        checked;

  always_ff @(posedge i_clk) begin
    past_valid_r      <= 1'b1;
    rst_n_q           <= i_rst_n;
    swap_q            <= swap;
    frame_start_q     <= i_frame_start;
    frame_start_ctx_q <= i_frame_start_ctx;
    started_q         <= i_ctx_started;
    write_done_q      <= i_write_done;
    commit_write_q    <= i_commit_write;
    paddr_q           <= i_apb_paddr;
    pwdata_q          <= i_apb_pwdata;
    commit_pending_q  <= i_commit_pending;
    shadow_q          <= shadow;
    active_q          <= active;
    ctx_tuning_q      <= i_ctx_tuning;
  end

  // The previous cycle was out of reset, so its edge was a normal update
  assign checked = past_valid_r && rst_n_q;

  // Bank swap
  f_swap_copies_shadow :
  assert property (@(posedge i_clk) !(checked && swap_q) || (active == shadow_q));
  f_active_only_at_swap :
  assert property (@(posedge i_clk) !(checked && !swap_q) || (active == active_q));

  // Shadow writes, including one in the frame-start cycle
  f_shadow_write :
  assert property (@(posedge i_clk) !(checked && write_done_q) || (shadow == shadow_after(
      shadow_q, paddr_q, pwdata_q
  )));
  f_shadow_hold :
  assert property (@(posedge i_clk) !(checked && !write_done_q) || (shadow == shadow_q));

  // Commit pending
  f_commit_sets_pending :
  assert property (@(posedge i_clk) !(checked && commit_write_q) || i_commit_pending);
  f_start_clears_pending :
  assert property (@(posedge i_clk) !(checked && frame_start_q && !commit_write_q) ||
                   !i_commit_pending);
  f_pending_hold :
  assert property (@(posedge i_clk) !(checked && !frame_start_q && !commit_write_q) ||
                   (i_commit_pending == commit_pending_q));

  // Captured context values
  f_start_captures_active :
  assert property (@(posedge i_clk) !(checked && frame_start_q) ||
                   (i_ctx_tuning[frame_start_ctx_q] == context_view(
      active
  )));

  for (genvar x = 0; x < NCTX; x++) begin : g_context
    f_context_stable :
    assert property (@(posedge i_clk) !(checked && started_q[x] && i_ctx_started[x]) ||
                     (i_ctx_tuning[x] == ctx_tuning_q[x]));
    f_idle_follows_active :
    assert property (@(posedge i_clk) i_ctx_started[x] || (i_ctx_tuning[x] == context_view(
        active
    )));
  end

`elsif SYNTHESIS
`else

  // ==========================================================================
  // Simulation form
  // ==========================================================================

  a_swap_copies_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |=> active == $past(shadow));
  a_active_only_at_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swap |=> $stable(active));
  a_shadow_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_done |=> shadow == shadow_after(
      $past(shadow), $past(i_apb_paddr), $past(i_apb_pwdata)
  ));
  a_shadow_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write_done |=> $stable(shadow));
  a_jac_iter_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (shadow.jac_iter >= 5'd4) && (shadow.jac_iter <= 5'd27));
  a_commit_sets_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_write |=> i_commit_pending);
  a_start_clears_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start && !i_commit_write |=> !i_commit_pending);
  a_pending_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_frame_start && !i_commit_write |=> $stable(
      i_commit_pending
  ));
  a_start_captures_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |=> i_ctx_tuning[$past(
      i_frame_start_ctx
  )] == context_view(
      active
  ));

  for (genvar x = 0; x < NCTX; x++) begin : g_context
    a_context_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ctx_started[x] ##1 i_ctx_started[x] |-> $stable(
        i_ctx_tuning[x]
    ));
    a_idle_follows_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_ctx_started[x] |-> i_ctx_tuning[x] == context_view(
        active
    ));
  end

  // Cover the two cases that meet in the frame-start cycle
  c_write_at_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) swap && i_write_done);
  c_commit_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start && i_commit_write);

`endif

endmodule
