// ============================================================================
// kr_ctl_sched_bind.sv : frame context property bind
// ============================================================================

bind kr_ctl_sched kr_ctl_sched_props u_context_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_frame_start    (i_frame_start),
    .i_frame_start_ctx(i_frame_start_ctx),
    .i_ctx_started    (o_ctx_started),
    .i_ctx_busy       (o_ctx_busy),
    .i_desc_valid     (i_desc_valid),
    .i_ctx_next       (o_ctx_next),
    .i_ctx_desc       (o_ctx_desc)
);
