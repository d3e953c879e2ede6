// ============================================================================
// kr_ctl_regs_bind.sv : tuning bank property bind
// ============================================================================

bind kr_ctl_regs kr_ctl_regs_props u_bank_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_frame_start    (i_frame_start),
    .i_frame_start_ctx(i_frame_start_ctx),
    .i_ctx_started    (i_ctx_started),
    .i_write_done     (write_done),
    .i_commit_write   (commit_write),
    .i_apb_paddr      (i_apb_paddr),
    .i_apb_pwdata     (i_apb_pwdata[23:0]),
    .i_commit_pending (commit_pending_r),
    .i_shadow         (shadow_r),
    .i_active         (active_r),
    .i_ctx_tuning     (o_ctx_tuning)
);
