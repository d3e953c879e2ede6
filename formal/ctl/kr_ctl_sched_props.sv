// ============================================================================
// kr_ctl_sched_props.sv : frame context ownership properties
// ============================================================================

module kr_ctl_sched_props
  import kr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_frame_start,
    input logic       [CTX_W-1:0] i_frame_start_ctx,
    input logic       [ NCTX-1:0] i_ctx_started,
    input logic       [ NCTX-1:0] i_ctx_busy,
    input logic                   i_desc_valid,
    input logic       [CTX_W-1:0] i_ctx_next,
    input frame_cfg_t [ NCTX-1:0] i_ctx_desc
);

`ifdef FORMAL

  // ==========================================================================
  // Proved form
  // ==========================================================================

  logic             past_valid_r = 1'b0;
  logic             rst_n_q;
  logic             frame_start_q;
  logic [CTX_W-1:0] frame_start_ctx_q;
  logic [ NCTX-1:0] started_q;
  logic             checked;

  always_ff @(posedge i_clk) begin
    past_valid_r      <= 1'b1;
    rst_n_q           <= i_rst_n;
    frame_start_q     <= i_frame_start;
    frame_start_ctx_q <= i_frame_start_ctx;
    started_q         <= i_ctx_started;
  end

  assign checked = past_valid_r && rst_n_q;

  // The descriptor copies are proved apart because they hold most of the state
`ifdef KR_FORMAL_DESCRIPTOR
  logic       [NCTX-1:0] busy_q;
  frame_cfg_t [NCTX-1:0] ctx_desc_q;

  always_ff @(posedge i_clk) begin
    busy_q     <= i_ctx_busy;
    ctx_desc_q <= i_ctx_desc;
  end

  logic unused_control;

  assign unused_control = ^{i_desc_valid, i_ctx_next, frame_start_q, frame_start_ctx_q, started_q};

  for (genvar x = 0; x < NCTX; x++) begin : g_descriptor
    f_descriptor_stable :
    assert property (@(posedge i_clk) !(checked && busy_q[x] && i_ctx_busy[x]) ||
                     (i_ctx_desc[x] == ctx_desc_q[x]));
  end
`else
  logic unused_descriptor;

  assign unused_descriptor = ^i_ctx_desc;

  f_start_not_started :
  assert property (@(posedge i_clk) !(checked && i_rst_n && i_frame_start) ||
                   !i_ctx_started[i_frame_start_ctx]);
  f_desc_into_free :
  assert property (@(posedge i_clk) !(checked && i_rst_n && i_desc_valid) ||
                   !i_ctx_busy[i_ctx_next]);

  for (genvar x = 0; x < NCTX; x++) begin : g_context
    f_started_at_start :
    assert property (@(posedge i_clk) !(checked && !started_q[x] && i_ctx_started[x]) ||
                     (frame_start_q && (int'(frame_start_ctx_q) == x)));
    f_started_is_busy :
    assert property (@(posedge i_clk) !(checked && i_ctx_started[x]) || i_ctx_busy[x]);
  end
`endif

`elsif SYNTHESIS
`else

  // ==========================================================================
  // Simulation form
  // ==========================================================================

  a_start_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start |-> !i_ctx_started[i_frame_start_ctx]);
  a_desc_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_desc_valid |-> !i_ctx_busy[i_ctx_next]);

  for (genvar x = 0; x < NCTX; x++) begin : g_context
    a_started_at_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_ctx_started[x] ##1 i_ctx_started[x] |->
                     $past(
        i_frame_start
    ) && (int'($past(
        i_frame_start_ctx
    )) == x));
    a_started_is_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_started[x] |-> i_ctx_busy[x]);
    a_descriptor_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ctx_busy[x] ##1 i_ctx_busy[x] |-> $stable(
        i_ctx_desc[x]
    ));
  end

`endif

endmodule
