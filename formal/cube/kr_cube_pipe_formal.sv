// ============================================================================
// kr_cube_pipe_formal.sv : cube address pipeline proof harness
// ============================================================================

module kr_cube_pipe_formal
  import kr_pkg::*;
  import kr_cube_pkg::*;
#(
    parameter logic [3:0] PROOF_LOG2_NR = 4'd7,
    parameter logic [3:0] PROOF_LOG2_NR_MAX = PROOF_LOG2_NR,
    parameter logic [3:0] PROOF_LOG2_ND = 4'd5,
    parameter logic [3:0] PROOF_LOG2_ND_MAX = PROOF_LOG2_ND,
    parameter logic [3:0] PROOF_TX_MIN = 4'd1,
    parameter logic [3:0] PROOF_TX_MAX = 4'd2,
    parameter logic [27:0] PROOF_CUBE_PAGE = 28'h0001000,
    parameter logic [27:0] PROOF_REXP_PAGE = 28'h0002000,
    parameter logic [ 1:0] PROOF_MANT_MIN = 2'd0,
    parameter logic [ 1:0] PROOF_MANT_MAX = 2'd2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input frame_cfg_t [NCTX-1:0] i_ctx_cfg,
    input logic                  i_word_valid,
    input rbin_word_t            i_word,
    input logic                  i_stage_ready,
    input logic                  i_req_ready,
    input logic                  i_req_room
);

`ifdef KR_FORMAL_CELLS
  localparam bit FIXED_PAGES = 1'b1;
  localparam bit ONLY_MANT_16 = 1'b1;
`else
  localparam bit FIXED_PAGES = 1'b0;
  localparam bit ONLY_MANT_16 = 1'b0;
`endif
  localparam int SPAN_W = AXI_ADDR_W + 1;
  localparam int CUBE_SHIFT = int'(PROOF_LOG2_NR_MAX) + int'(PROOF_LOG2_ND_MAX) + 6;
  localparam int REXP_SHIFT = int'(PROOF_LOG2_NR_MAX) + int'(PROOF_LOG2_ND_MAX) + 3;
  localparam logic [SPAN_W-1:0] SPACE_END = SPAN_W'(1) << AXI_ADDR_W;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                       word_ready;
  logic                       stage_push;
  stage_entry_t               stage_entry;
  logic         [AHEAD_W-1:0] stage_ahead;
  logic                       req_push;
  req_entry_t                 req_entry;

  kr_cube_pipe u_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_cfg    (i_ctx_cfg),
      .i_word_valid (i_word_valid),
      .o_word_ready (word_ready),
      .i_word       (i_word),
      .o_stage_push (stage_push),
      .o_stage_entry(stage_entry),
      .o_stage_ahead(stage_ahead),
      .i_stage_ready(i_stage_ready),
      .o_req_push   (req_push),
      .o_req_entry  (req_entry),
      .i_req_ready  (i_req_ready),
      .i_req_room   (i_req_room)
  );

  // Outputs outside the proved properties
  logic unused_outputs;

  assign unused_outputs = ^{word_ready, stage_push, stage_entry, stage_ahead, req_push, req_entry};

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Reset in the first cycle, free afterwards
  e_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Small frame sizes. The other fields are free in every cycle, because
  // the pipeline reads a context's configuration only in its load cycle.
  for (genvar c = 0; c < NCTX; c++) begin : g_context
    e_cfg_size :
    assume property (@(posedge i_clk) (i_ctx_cfg[c].log2_nr >= PROOF_LOG2_NR) &&
                     (i_ctx_cfg[c].log2_nr <= PROOF_LOG2_NR_MAX) &&
                     (i_ctx_cfg[c].log2_nd >= PROOF_LOG2_ND) &&
                     (i_ctx_cfg[c].log2_nd <= PROOF_LOG2_ND_MAX) &&
                     (i_ctx_cfg[c].num_tx >= PROOF_TX_MIN) &&
                     (i_ctx_cfg[c].num_tx <= PROOF_TX_MAX));

    // Mantissa mode of each context, never the code 3 that the descriptor
    // checks reject, and only M = 16 in the cells tasks
    e_cfg_mant :
    assume property (@(posedge i_clk) (i_ctx_cfg[c].cube_mant >= PROOF_MANT_MIN) &&
                     (i_ctx_cfg[c].cube_mant <= PROOF_MANT_MAX) &&
                     (!ONLY_MANT_16 || (i_ctx_cfg[c].cube_mant == MANT_16)));

    // Fixed pages, added alike to the cell and to every request address
    e_fixed_pages :
    assume property (@(posedge i_clk) !FIXED_PAGES ||
                     ((i_ctx_cfg[c].cube_page == PROOF_CUBE_PAGE) &&
                      (i_ctx_cfg[c].rexp_page == PROOF_REXP_PAGE)));

    // Regions inside the 40-bit address space, which the pipeline wraps at its top
    e_cube_in_space :
    assume property (@(posedge i_clk) ({1'b0, i_ctx_cfg[c].cube_page, 12'h000} +
                                       (SPAN_W'(PROOF_TX_MAX) << CUBE_SHIFT)) <= SPACE_END);
    e_rexp_in_space :
    assume property (@(posedge i_clk) ({1'b0, i_ctx_cfg[c].rexp_page, 12'h000} +
                                       (SPAN_W'(PROOF_TX_MAX) << REXP_SHIFT)) <= SPACE_END);
  end

  // ==========================================================================
  // Size lemmas
  // ==========================================================================

  // Once a context is loaded, and until its frame has left the pipeline, the
  // latched configuration is one that the environment allows.
  logic                   config_active;
  logic                   config_held;
  logic [ROW_ENTRY_W-1:0] row_entries;
  logic [            1:0] scale_shift;

  // Row length in 64-byte entries, R x M / 16, as a shift and an optional add
  always_comb begin
    case (u_pipe.mant_r)
      MANT_8: begin
        row_entries = u_pipe.r8_r ? ROW_ENTRY_W'(4) : ROW_ENTRY_W'(2);
        scale_shift = u_pipe.r8_r ? 2'd2 : 2'd1;
      end
      MANT_12: begin
        row_entries = u_pipe.r8_r ? ROW_ENTRY_W'(6) : ROW_ENTRY_W'(3);
        scale_shift = u_pipe.r8_r ? 2'd2 : 2'd1;
      end
      default: begin
        row_entries = u_pipe.r8_r ? ROW_ENTRY_W'(8) : ROW_ENTRY_W'(4);
        scale_shift = u_pipe.r8_r ? 2'd3 : 2'd2;
      end
    endcase
  end

  assign config_active = u_pipe.cfg_loaded_r || u_pipe.frame_open_r || u_pipe.a_valid_r ||
      u_pipe.b_valid_r || u_pipe.s_valid_r || u_pipe.c_valid_r || u_pipe.d_valid_r ||
      u_pipe.piece_valid_r || u_pipe.exp_pending_r || u_pipe.exp_req_pending_r;
  assign config_held = (u_pipe.log2_nr_r >= PROOF_LOG2_NR) &&
      (u_pipe.log2_nr_r <= PROOF_LOG2_NR_MAX) && (u_pipe.log2_nd_r >= PROOF_LOG2_ND) &&
      (u_pipe.log2_nd_r <= PROOF_LOG2_ND_MAX) && (u_pipe.num_tx_r >= PROOF_TX_MIN) &&
      (u_pipe.num_tx_r <= PROOF_TX_MAX) &&
      (u_pipe.r8_r == (u_pipe.log2_nd_r != 4'(LOG2_ND_MAX))) &&
      (u_pipe.bin_last_r == BIN_W'((1 << u_pipe.log2_nr_r) - 1)) &&
      (u_pipe.chirp_last_r == CHIRP_W'((1 << u_pipe.log2_nd_r) - 1)) &&
      (u_pipe.mant_r >= PROOF_MANT_MIN) && (u_pipe.mant_r <= PROOF_MANT_MAX) &&
      (!ONLY_MANT_16 || (u_pipe.mant_r == MANT_16)) && (u_pipe.row_entries_r == row_entries) &&
      (u_pipe.scale_shift_r == scale_shift) && (u_pipe.scale_add_r == (u_pipe.mant_r == MANT_12)) &&
      (!FIXED_PAGES ||
       ((u_pipe.cube_page_r == PROOF_CUBE_PAGE) && (u_pipe.rexp_page_r == PROOF_REXP_PAGE))) &&
      (({1'b0, u_pipe.cube_page_r, 12'h000} + (SPAN_W'(PROOF_TX_MAX) << CUBE_SHIFT)) <=
       SPACE_END) &&
      (({1'b0, u_pipe.rexp_page_r, 12'h000} + (SPAN_W'(PROOF_TX_MAX) << REXP_SHIFT)) <=
       SPACE_END);

  f_config_held :
  assert property (@(posedge i_clk) !i_rst_n || !config_active || config_held);

endmodule
