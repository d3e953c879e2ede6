// ============================================================================
// kr_axi_mgr_bind.sv : AXI manager channel property bind
// ============================================================================

bind kr_axi_mgr kr_axi_mgr_props u_channel_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_track       (1'b1),
    .i_stop        (i_stop),
    .i_axi_idle    (o_axi_idle),
    .i_arvalid     (o_axi_arvalid),
    .i_arready     (i_axi_arready),
    .i_arid        (o_axi_arid),
    .i_rvalid      (i_axi_rvalid),
    .i_rready      (o_axi_rready),
    .i_rid         (i_axi_rid),
    .i_rresp       (i_axi_rresp),
    .i_rlast       (i_axi_rlast),
    .i_bvalid      (i_axi_bvalid),
    .i_bready      (o_axi_bready),
    .i_bresp       (i_axi_bresp),
    .i_rd_err_valid(o_rd_err_valid),
    .i_wr_err_valid(o_wr_err_valid),
    .i_awvalid     (o_axi_awvalid),
    .i_awready     (i_axi_awready),
    .i_awlen       (o_axi_awlen),
    .i_wvalid      (o_axi_wvalid),
    .i_wready      (i_axi_wready),
    .i_wlast       (o_axi_wlast)
);
