// ============================================================================
// kr_dfft_writer.sv : write bursts, responses and range block commit
// ============================================================================

module kr_dfft_writer
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int OUT_DEPTH = 32,
    parameter int TAG_DEPTH = 32
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // Frame
    input  logic                                                   i_run,
    input  logic       [          LOG2_SIZE_W-1:0]                 i_log2_nd,
    input  logic       [             LOG2_R_W-1:0]                 i_log2_r,
    input  logic       [             NUM_TX_W-1:0]                 i_num_tx,
    input  logic       [        BLOCK_COUNT_W-1:0]                 i_num_blocks,
    input  logic                                                   i_pmap_en,
    input  logic       [               PAGE_W-1:0]                 i_cube_page,
    input  logic       [               PAGE_W-1:0]                 i_dexp_page,
    input  logic       [               PAGE_W-1:0]                 i_pmap_page,
    input  logic       [                CTX_W-1:0]                 i_ctx,
    input  cube_mant_e                                             i_mant,
    // Lane half elements, merged into rows
    input  logic       [                NLANE-1:0]                 i_lane_valid,
    output logic       [                NLANE-1:0]                 o_lane_ready,
    input  logic       [                NLANE-1:0][AXI_DATA_W-1:0] i_lane_beat,
    // Drain beats
    output logic       [$clog2(OUT_DEPTH + 1)-1:0]                 o_pmap_count,
    input  logic                                                   i_pmap_valid,
    input  logic       [           AXI_DATA_W-1:0]                 i_pmap_beat,
    output logic       [$clog2(OUT_DEPTH + 1)-1:0]                 o_dexp_count,
    input  logic                                                   i_dexp_valid,
    input  logic       [           AXI_DATA_W-1:0]                 i_dexp_beat,
    // Write client
    output logic                                                   o_wreq_valid,
    input  logic                                                   i_wreq_ready,
    output mem_req_t                                               o_wreq,
    output logic                                                   o_wdata_valid,
    input  logic                                                   i_wdata_ready,
    output mem_wdata_t                                             o_wdata,
    input  logic                                                   i_bresp_valid,
    // Progress
    output logic       [        BLOCK_COUNT_W-1:0]                 o_commit_blocks,
    output logic                                                   o_quiet
);

  localparam int NSRC = 3;
  localparam int SRC_TILE = 0;
  localparam int SRC_DEXP = 1;
  localparam int SRC_PMAP = 2;
  localparam int TAG_W = 2;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int SRC_W = $clog2(NSRC);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int MERGE_W = LOG2_R_MAX + 1;
  localparam int TILE_BURST_W = LOG2_ND_R - 3;
  localparam int DEXP_BURST_W = LOG2_ND_R - 4;
  localparam int PMAP_BURST_W = LOG2_ND_R - 7;

  // ==========================================================================
  // Tile rows from the two lanes
  // ==========================================================================

  // A row of one Doppler bin is R half elements of lane 0, then R of lane 1
  logic [MERGE_W-1:0] merge_r;
  logic               merge_lane;
  logic               tile_in_valid;
  logic               tile_in_ready;
  logic               tile_take;

  assign merge_lane    = (merge_r >> i_log2_r) != '0;
  assign tile_in_valid = i_lane_valid[merge_lane];
  assign o_lane_ready  = {tile_in_ready && merge_lane, tile_in_ready && !merge_lane};
  assign tile_take     = tile_in_valid && tile_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_r <= '0;
    end else if (tile_in_valid && tile_in_ready) begin
      merge_r <= (merge_r == MERGE_W'((2 << i_log2_r) - 1)) ? '0 : merge_r + 1'b1;
    end
  end

  // ==========================================================================
  // Packing to M bits
  // ==========================================================================

  // Frame constants, registered next to their users
  cube_mant_e                    mant_r;
  logic       [HALF_WORDS_W-1:0] half_words_r;
  logic       [ TILE_BURST_W-1:0] tile_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mant_r       <= MANT_16;
      half_words_r <= HALF_WORDS_W'(WORDS_PER_BEAT);
      tile_last_r  <= '0;
    end else begin
      mant_r       <= i_mant;
      half_words_r <= half_words(i_mant);
      tile_last_r  <= TILE_BURST_W'(job_bursts_last(i_log2_nd, i_log2_r, i_mant));
    end
  end

  // Each sample keeps the low M bits of I and of Q, RX 0 from bit 0
  logic                  narrow_valid_r;
  logic [AXI_DATA_W-1:0] narrow_r;
  logic [AXI_DATA_W-1:0] narrow;
  logic [AXI_DATA_W-1:0] lane_half;

  assign lane_half = i_lane_beat[merge_lane];

  always_comb begin
    narrow = '0;
    for (int k = 0; k < BEAT_SAMPLES; k++) begin
      case (mant_r)
        MANT_12: begin
          narrow[24*k+:12]    = lane_half[32*k+:12];
          narrow[24*k+12+:12] = lane_half[32*k+16+:12];
        end
        MANT_8: begin
          narrow[16*k+:8]   = lane_half[32*k+:8];
          narrow[16*k+8+:8] = lane_half[32*k+16+:8];
        end
        default: narrow[32*k+:32] = lane_half[32*k+:32];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      narrow_valid_r <= 1'b0;
    end else begin
      narrow_valid_r <= tile_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tile_take) narrow_r <= narrow;
  end

  // Half elements are laid end to end in words of 64 bits. A half row of a
  // lane is whole beats, so no beat holds data of both lanes.
  logic [  GEAR_PTR_W-1:0] pack_ptr_r;
  logic [  AXI_DATA_W-1:0] pack_cur_r;
  logic                    pack_valid_r;
  logic [  AXI_DATA_W-1:0] pack_beat_r;
  logic [HALF_WORDS_W-1:0] pack_sum;
  logic                    pack_full;
  logic [2*AXI_DATA_W-1:0] pack_window;

  assign pack_sum    = HALF_WORDS_W'(pack_ptr_r) + half_words_r;
  assign pack_full   = pack_sum >= HALF_WORDS_W'(WORDS_PER_BEAT);
  assign pack_window = {AXI_DATA_W'(0), pack_cur_r} |
                       ((2 * AXI_DATA_W)'(narrow_r) << (GEAR_WORD_W * pack_ptr_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_ptr_r   <= '0;
      pack_cur_r   <= '0;
      pack_valid_r <= 1'b0;
    end else begin
      pack_valid_r <= narrow_valid_r && pack_full;
      if (narrow_valid_r) begin
        pack_ptr_r <= pack_sum[GEAR_PTR_W-1:0];
        pack_cur_r <= pack_full ? pack_window[2*AXI_DATA_W-1:AXI_DATA_W] :
                                  pack_window[AXI_DATA_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (narrow_valid_r && pack_full) pack_beat_r <= pack_window[AXI_DATA_W-1:0];
  end

  // ==========================================================================
  // Source FIFOs
  // ==========================================================================

  logic [NSRC-1:0]                  src_in_valid;
  logic [NSRC-1:0][ AXI_DATA_W-1:0] src_in_data;
  logic [NSRC-1:0]                  src_in_ready;
  logic [NSRC-1:0]                  src_valid;
  logic [NSRC-1:0]                  src_pop;
  logic [NSRC-1:0][ AXI_DATA_W-1:0] src_data;
  logic [NSRC-1:0][OUT_COUNT_W-1:0] src_count;

  assign src_in_valid  = {i_pmap_valid, i_dexp_valid, pack_valid_r};
  assign src_in_data   = {i_pmap_beat, i_dexp_beat, pack_beat_r};
  // Two beats can be on their way from the lanes into the tile FIFO
  assign tile_in_ready = src_count[SRC_TILE] <= OUT_COUNT_W'(OUT_DEPTH - 3);
  assign o_pmap_count  = src_count[SRC_PMAP];
  assign o_dexp_count  = src_count[SRC_DEXP];

  for (genvar src = 0; src < NSRC; src++) begin : g_src
    kr_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(src_in_valid[src]),
        .o_ready(src_in_ready[src]),
        .i_data (src_in_data[src]),
        .o_valid(src_valid[src]),
        .i_ready(src_pop[src]),
        .o_data (src_data[src]),
        .o_count(src_count[src])
    );
  end

  // ==========================================================================
  // Burst addresses per source
  // ==========================================================================

  logic [CUBE_BURST_W-1:0] tile_total_r;
  logic [TILE_BURST_W-1:0] tile_burst_r;
  logic [NUM_TX_W-1:0] tile_tx_r;
  logic [BLOCK_COUNT_W-1:0] tile_blocks_r;
  logic [DEXP_BURST_W-1:0] dexp_burst_r;
  logic [BLOCK_COUNT_W-1:0] dexp_blocks_r;
  logic [PMAP_BURST_W-1:0] pmap_burst_r;
  logic [BLOCK_COUNT_W-1:0] pmap_blocks_r;

  logic [TILE_BURST_W-1:0] tile_last;
  logic [DEXP_BURST_W-1:0] dexp_last;
  logic [PMAP_BURST_W-1:0] pmap_last;

  assign tile_last = tile_last_r;
  assign dexp_last = DEXP_BURST_W'((1 << (4'(i_log2_nd) + 4'(i_log2_r) - 4'd4)) - 1);
  assign pmap_last = PMAP_BURST_W'((1 << (4'(i_log2_nd) + 4'(i_log2_r) - 4'd7)) - 1);

  logic [NSRC-1:0][REGION_W-1:0] src_offset;
  logic [NSRC-1:0][PAGE_W-1:0] src_page;
  logic [NSRC-1:0][BLOCK_COUNT_W-1:0] src_block;

  // Tile bursts of the frame are one ascending run of 512-byte steps, and
  // for the other sources the burst index stays below the block stride, so
  // no adder is needed
  assign src_offset[SRC_TILE] = REGION_W'(tile_total_r) << 9;
  assign src_offset[SRC_DEXP] = (REGION_W'(dexp_blocks_r) << (5'(i_log2_nd) + 5'(i_log2_r) + 5'd5)) |
                                (REGION_W'(dexp_burst_r) << 9);
  assign src_offset[SRC_PMAP] = (REGION_W'(pmap_blocks_r) << (5'(i_log2_nd) + 5'(i_log2_r) + 5'd2)) |
                                (REGION_W'(pmap_burst_r) << 9);
  assign src_page = {i_pmap_page, i_dexp_page, i_cube_page};
  assign src_block = {pmap_blocks_r, dexp_blocks_r, tile_blocks_r};

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  // A burst is requested only when all 16 beats are held, so its data never
  // waits on the data path and an abort can always finish it
  logic     [       NSRC-1:0] src_full;
  logic     [       NSRC-1:0] pick;
  logic                       sending_r;
  logic     [      SRC_W-1:0] send_src_r;
  logic     [BURST_LEN_W-1:0] send_beat_r;
  logic                       wreq_valid_r;
  mem_req_t                   wreq_r;
  logic     [      TAG_W-1:0] wreq_tag_r;
  logic                       tag_ready;
  logic                       issue;
  logic                       wreq_take;

  assign src_full = {
    src_count[SRC_PMAP] >= OUT_COUNT_W'(BURST_MAX),
    src_count[SRC_DEXP] >= OUT_COUNT_W'(BURST_MAX),
    src_count[SRC_TILE] >= OUT_COUNT_W'(BURST_MAX)
  };

  always_comb begin
    pick = '0;
    if (src_full[SRC_PMAP]) pick[SRC_PMAP] = 1'b1;
    else if (src_full[SRC_DEXP]) pick[SRC_DEXP] = 1'b1;
    else if (src_full[SRC_TILE]) pick[SRC_TILE] = 1'b1;
  end

  assign issue     = i_run && !sending_r && !wreq_valid_r && tag_ready && (|pick);
  assign wreq_take = wreq_valid_r && i_wreq_ready;

  logic [SRC_W-1:0] pick_index;

  assign pick_index = pick[SRC_PMAP] ? SRC_W'(SRC_PMAP) : (pick[SRC_DEXP] ? SRC_W'(SRC_DEXP) : SRC_W'(SRC_TILE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wreq_valid_r  <= 1'b0;
      sending_r     <= 1'b0;
      send_src_r    <= '0;
      send_beat_r   <= '0;
      tile_total_r  <= '0;
      tile_burst_r  <= '0;
      tile_tx_r     <= '0;
      tile_blocks_r <= '0;
      dexp_burst_r  <= '0;
      dexp_blocks_r <= '0;
      pmap_burst_r  <= '0;
      pmap_blocks_r <= '0;
    end else begin
      if (issue) begin
        wreq_valid_r <= 1'b1;
        send_src_r   <= pick_index;
        case (pick_index)
          SRC_W'(SRC_PMAP): begin
            pmap_burst_r <= pmap_burst_r + 1'b1;
            if (pmap_burst_r == pmap_last) begin
              pmap_burst_r  <= '0;
              pmap_blocks_r <= pmap_blocks_r + 1'b1;
            end
          end
          SRC_W'(SRC_DEXP): begin
            dexp_burst_r <= dexp_burst_r + 1'b1;
            if (dexp_burst_r == dexp_last) begin
              dexp_burst_r  <= '0;
              dexp_blocks_r <= dexp_blocks_r + 1'b1;
            end
          end
          default: begin
            tile_burst_r <= tile_burst_r + 1'b1;
            tile_total_r <= tile_total_r + 1'b1;
            if (tile_burst_r == tile_last) begin
              tile_burst_r <= '0;
              if (tile_tx_r == i_num_tx - 1'b1) begin
                tile_tx_r     <= '0;
                tile_blocks_r <= tile_blocks_r + 1'b1;
              end else begin
                tile_tx_r <= tile_tx_r + 1'b1;
              end
            end
          end
        endcase
      end
      if (wreq_take) begin
        wreq_valid_r <= 1'b0;
        sending_r    <= 1'b1;
        send_beat_r  <= '0;
      end
      if (sending_r && i_wdata_ready) begin
        send_beat_r <= send_beat_r + 1'b1;
        if (send_beat_r == BURST_LEN_W'(BURST_MAX - 1)) sending_r <= 1'b0;
      end
    end
  end

  // The page base is 4 KB aligned, so only page bits take a carry
  always_ff @(posedge i_clk) begin
    if (issue) begin
      wreq_r.addr <= {
        src_page[pick_index] + PAGE_W'(src_offset[pick_index][REGION_W-1:PAGE_OFFSET_W]),
        src_offset[pick_index][PAGE_OFFSET_W-1:0]
      };
      wreq_r.len <= BURST_LEN_W'(BURST_MAX - 1);
      wreq_r.ctx <= i_ctx;
      wreq_tag_r <= TAG_W'(src_block[pick_index]);
    end
  end

  assign o_wreq_valid = wreq_valid_r;
  assign o_wreq       = wreq_r;

  always_comb begin
    src_pop = '0;
    src_pop[send_src_r] = sending_r && i_wdata_ready;
  end

  assign o_wdata_valid = sending_r;
  assign o_wdata.data  = src_data[send_src_r];
  assign o_wdata.strb  = '1;
  assign o_wdata.last  = (send_beat_r == BURST_LEN_W'(BURST_MAX - 1));

  // ==========================================================================
  // Responses and commit
  // ==========================================================================

  // Responses return in request order, so a FIFO of block tags names the
  // block of each response. With 32 tags in flight and at least 32 bursts per
  // range block, no two blocks four apart can be outstanding together.
  logic                                      tag_valid;
  logic [        TAG_W-1:0]                  tag_head;
  logic [  TAG_COUNT_W-1:0]                  tag_count;
  logic                                      tag_in_ready;
  logic [   (1<<TAG_W)-1:0][TAG_COUNT_W-1:0] pending_r;
  logic [BLOCK_COUNT_W-1:0]                  commit_r;
  logic [        TAG_W-1:0]                  commit_tag;
  logic                                      commit_step;

  assign tag_ready = tag_count < TAG_COUNT_W'(TAG_DEPTH - 1);

  kr_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wreq_take),
      .o_ready(tag_in_ready),
      .i_data (wreq_tag_r),
      .o_valid(tag_valid),
      .i_ready(i_bresp_valid),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  assign commit_tag = TAG_W'(commit_r);
  assign commit_step = (commit_r < i_num_blocks) && (commit_r < tile_blocks_r) &&
                       (commit_r < dexp_blocks_r) && (!i_pmap_en || commit_r < pmap_blocks_r) &&
                       (pending_r[commit_tag] == '0) && !wreq_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      commit_r  <= '0;
    end else begin
      for (int t = 0; t < (1 << TAG_W); t++) begin
        pending_r[t] <= pending_r[t] + TAG_COUNT_W'(wreq_take && wreq_tag_r == TAG_W'(t)) -
                        TAG_COUNT_W'(i_bresp_valid && tag_head == TAG_W'(t));
      end
      if (commit_step) commit_r <= commit_r + 1'b1;
    end
  end

  assign o_commit_blocks = commit_r;
  assign o_quiet         = !sending_r && !wreq_valid_r && (tag_count == '0);

  // Assertions
`ifndef SYNTHESIS
  // First half element of a lane's half row, and counts within a job
  logic narrow_first_r;
  int   job_halves_r;
  int   job_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      narrow_first_r <= 1'b0;
      job_halves_r   <= 0;
      job_beats_r    <= 0;
    end else begin
      narrow_first_r <= tile_take && (merge_r & MERGE_W'((1 << i_log2_r) - 1)) == '0;
      if (tile_take) begin
        job_halves_r <= job_halves_r + 1;
        if (job_halves_r == (2 << (int'(i_log2_nd) + int'(i_log2_r))) - 1) job_halves_r <= 0;
      end
      if (pack_valid_r) begin
        job_beats_r <= job_beats_r + 1;
        if (job_beats_r == BURST_MAX * (int'(tile_last_r) + 1) - 1) job_beats_r <= 0;
      end
    end
  end

  a_wreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wreq_valid && !i_wreq_ready |=> o_wreq_valid && $stable(
      o_wreq
  ));
  a_wdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdata_valid |-> src_valid[send_src_r]);
  a_bresp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bresp_valid |-> tag_valid);
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wreq_take |-> tag_in_ready);
  a_pmap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pmap_valid |-> src_in_ready[SRC_PMAP]);
  a_dexp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dexp_valid |-> src_in_ready[SRC_DEXP]);
  a_tile_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pack_valid_r |-> src_in_ready[SRC_TILE]);
  a_wreq_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wreq_valid |-> o_wreq.addr[8:0] == '0 && o_wreq.len == BURST_LEN_W'(BURST_MAX - 1));
  a_half_row_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   narrow_valid_r && narrow_first_r |-> pack_ptr_r == '0);
  a_job_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tile_take && job_halves_r == (2 << (int'(i_log2_nd) + int'(i_log2_r))) - 1 |->
                   ##2 pack_valid_r && job_beats_r == BURST_MAX * (int'(tile_last_r) + 1) - 1);
`endif

endmodule
