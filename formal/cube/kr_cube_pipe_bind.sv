// ============================================================================
// kr_cube_pipe_bind.sv : cube addressing property bind
// ============================================================================

bind kr_cube_pipe kr_cube_pipe_props u_address_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_accept      (accept),
    .i_eof         (i_word.eof),
    .i_bin_end     (bin_end),
    .i_tx          (tx_r),
    .i_chirp       (chirp_r),
    .i_num_tx      (num_tx_r),
    .i_chirp_last  (chirp_last_r),
    .i_bin_last    (bin_last_r),
    .i_log2_nr     (log2_nr_r),
    .i_log2_nd     (log2_nd_r),
    .i_r8          (r8_r),
    .i_cube_page   (cube_page_r),
    .i_rexp_page   (rexp_page_r),
    .i_row_push    (row_push),
    .i_exp_req_push(exp_req_push),
    .i_req         (o_req_entry)
);
