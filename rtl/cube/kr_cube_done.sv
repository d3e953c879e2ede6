// ============================================================================
// kr_cube_done.sv : write responses per frame context
// ============================================================================

module kr_cube_done
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_req_fire,
    input  logic [      CTX_W-1:0] i_req_ctx,
    input  logic                   i_req_eof,
    input  logic                   i_bresp_valid,
    input  logic [      CTX_W-1:0] i_bresp_ctx,
    input  logic                   i_ecc_valid,
    input  logic [      CTX_W-1:0] i_ecc_ctx,
    input  logic [ECC_COUNT_W-1:0] i_ecc_corr,
    input  logic [ECC_COUNT_W-1:0] i_ecc_uncorr,
    output logic                   o_done_valid,
    output logic [      CTX_W-1:0] o_done_ctx,
    output logic [ECC_TOTAL_W-1:0] o_done_ecc_corr,
    output logic [ECC_TOTAL_W-1:0] o_done_ecc_uncorr
);

  logic [ NCTX-1:0][PENDING_W-1:0] pending_r;
  logic [ NCTX-1:0]                closed_r;
  logic [ NCTX-1:0]                done;
  logic [CTX_W-1:0]                done_ctx;

  // ==========================================================================
  // Outstanding writes and closed frames
  // ==========================================================================

  always_comb begin
    done_ctx = '0;
    for (int ctx = 0; ctx < NCTX; ctx++) begin
      done[ctx] = closed_r[ctx] && (pending_r[ctx] == '0);
    end
    for (int ctx = NCTX - 1; ctx >= 0; ctx--) begin
      if (done[ctx]) done_ctx = CTX_W'(ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      closed_r     <= '0;
      o_done_valid <= 1'b0;
      o_done_ctx   <= '0;
    end else begin
      for (int ctx = 0; ctx < NCTX; ctx++) begin
        pending_r[ctx] <= pending_r[ctx] +
                          PENDING_W'(i_req_fire && (i_req_ctx == CTX_W'(ctx))) -
                          PENDING_W'(i_bresp_valid && (i_bresp_ctx == CTX_W'(ctx)));
      end
      if (done != '0) closed_r[done_ctx] <= 1'b0;
      if (i_req_fire && i_req_eof) closed_r[i_req_ctx] <= 1'b1;
      o_done_valid <= (done != '0);
      o_done_ctx   <= done_ctx;
    end
  end

  // ==========================================================================
  // ECC counts
  // ==========================================================================

  logic [       NCTX-1:0][ECC_TOTAL_W-1:0] ecc_corr_r;
  logic [       NCTX-1:0][ECC_TOTAL_W-1:0] ecc_uncorr_r;
  logic [ECC_TOTAL_W-1:0]                  corr_sum;
  logic [ECC_TOTAL_W-1:0]                  uncorr_sum;

  // Saturating sums for the context of the incoming events
  function automatic logic [ECC_TOTAL_W-1:0] add_saturate(input logic [ECC_TOTAL_W-1:0] total,
                                                          input logic [ECC_COUNT_W-1:0] events);
    logic [ECC_TOTAL_W:0] sum;
    sum = {1'b0, total} + (ECC_TOTAL_W + 1)'(events);
    return sum[ECC_TOTAL_W] ? '1 : sum[ECC_TOTAL_W-1:0];
  endfunction

  assign corr_sum   = add_saturate(ecc_corr_r[i_ecc_ctx], i_ecc_corr);
  assign uncorr_sum = add_saturate(ecc_uncorr_r[i_ecc_ctx], i_ecc_uncorr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r        <= '0;
      ecc_uncorr_r      <= '0;
      o_done_ecc_corr   <= '0;
      o_done_ecc_uncorr <= '0;
    end else begin
      if (i_ecc_valid) begin
        ecc_corr_r[i_ecc_ctx]   <= corr_sum;
        ecc_uncorr_r[i_ecc_ctx] <= uncorr_sum;
      end
      if (done != '0) begin
        ecc_corr_r[done_ctx]   <= '0;
        ecc_uncorr_r[done_ctx] <= '0;
      end
      o_done_ecc_corr   <= ecc_corr_r[done_ctx];
      o_done_ecc_uncorr <= ecc_uncorr_r[done_ctx];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_ecc_event_in_frame :
  assert property (@(posedge i_clk) !i_rst_n || !i_ecc_valid || !closed_r[i_ecc_ctx] ||
                   (pending_r[i_ecc_ctx] != '0));
  a_response_expected :
  assert property (@(posedge i_clk) !i_rst_n || !i_bresp_valid || (pending_r[i_bresp_ctx] != '0));
  a_no_pending_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_req_fire || (pending_r[i_req_ctx] != '1));
  a_one_frame_done :
  assert property (@(posedge i_clk) !i_rst_n || ((done & (done - 1'b1)) == '0));
  a_close_once :
  assert property (@(posedge i_clk) !i_rst_n || !i_req_fire || !i_req_eof || !closed_r[i_req_ctx]);
`endif

endmodule
