// ============================================================================
// kr_axi_rob_bind.sv : read reorder property bind
// ============================================================================

bind kr_axi_rob kr_axi_rob_props #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .ID_W       (ID_W),
    .LEN_W      (LEN_W),
    .DATA_W     (DATA_W),
    .OUT_DEPTH  (OUT_DEPTH),
    .READY_STALL(16),
    .TRACK_ANY  (1'b1)
) u_order_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_track       (1'b1),
    .i_free_valid  (o_free_valid),
    .i_free_id     (o_free_id),
    .i_alloc       (i_alloc),
    .i_alloc_client(i_alloc_client),
    .i_alloc_len   (i_alloc_len),
    .i_beat_valid  (i_beat_valid),
    .i_beat_id     (i_beat_id),
    .i_beat_data   (i_beat_data),
    .i_beat_err    (i_beat_err),
    .i_rdata_valid (o_rdata_valid),
    .i_rdata_ready (i_rdata_ready),
    .i_rdata_data  (o_rdata_data),
    .i_rdata_last  (o_rdata_last),
    .i_rdata_err   (o_rdata_err)
);
