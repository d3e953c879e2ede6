// ============================================================================
// kr_dfft_reader.sv : Doppler read requests, exponent column, lane split
// ============================================================================

module kr_dfft_reader
  import kr_pkg::*;
  import kr_dfft_pkg::*;
#(
    parameter int ND_MAX         = kr_pkg::ND_MAX,
    parameter int RD_OUTSTANDING = 16,
    parameter int LANE_DEPTH     = 256,
    parameter int BEAT_W         = AXI_DATA_W + BEAT_SAMPLES * EXP_W + WIN_W + 1
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // Frame
    input  logic                                                      i_run,
    input  logic        [  LOG2_SIZE_W-1:0]                           i_log2_nr,
    input  logic        [  LOG2_SIZE_W-1:0]                           i_log2_nd,
    input  logic        [     LOG2_R_W-1:0]                           i_log2_r,
    input  logic        [     NUM_TX_W-1:0]                           i_num_tx,
    input  logic        [BLOCK_COUNT_W-1:0]                           i_num_blocks,
    input  logic                                                      i_dwin_bank,
    input  logic        [       PAGE_W-1:0]                           i_cube_page,
    input  logic        [       PAGE_W-1:0]                           i_rexp_page,
    input  logic        [        CTX_W-1:0]                           i_ctx,
    // Doppler window load
    input  logic                                                      i_ram_wr_valid,
    input  cfg_ram_wr_t                                               i_ram_wr,
    // Read client
    input  logic        [OUTSTANDING_W-1:0]                           i_rd_outstanding,
    output logic                                                      o_rreq_valid,
    input  logic                                                      i_rreq_ready,
    output mem_req_t                                                  o_rreq,
    input  logic                                                      i_rdata_valid,
    output logic                                                      o_rdata_ready,
    input  mem_rdata_t                                                i_rdata,
    // Lane beats
    input  logic        [        NLANE-1:0][$clog2(LANE_DEPTH+1)-1:0] i_lane_count,
    output logic        [        NLANE-1:0]                           o_beat_valid,
    output logic        [       BEAT_W-1:0]                           o_beat,
    // Job exponents, one push per lane and job
    input  logic        [        NLANE-1:0]                           i_exp_space,
    output logic                                                      o_exp_valid,
    output logic        [        NLANE-1:0][           JOB_EXP_W-1:0] o_exp
);

  localparam int ND_BITS = $clog2(ND_MAX);
  localparam int COL_DEPTH = (ND_MAX >= 256) ? 512 : 2 * ND_MAX;
  localparam int COL_ADDR_W = $clog2(COL_DEPTH);
  localparam int COL_W = 2 * NRX * EXP_W;
  localparam int EXP_BURST_LOG2 = 3;
  localparam int BURST_INDEX_W = DBIN_W;
  localparam int REXP_ROW_W = REGION_W - LOG2_ND_MAX - 3;

  // ==========================================================================
  // Request generator
  // ==========================================================================

  logic                         req_phase_r;
  logic     [BURST_INDEX_W-1:0] req_burst_r;
  logic     [     NUM_TX_W-1:0] req_tx_r;
  logic     [      BLOCK_W-1:0] req_block_r;
  logic     [  JOB_INDEX_W-1:0] req_job_r;
  logic                         req_done_r;
  logic                         rreq_valid_r;
  mem_req_t                     rreq_r;
  logic     [BURST_INDEX_W-1:0] req_last_burst;
  logic     [     REGION_W-1:0] req_offset;
  logic     [   REXP_ROW_W-1:0] rexp_row;
  logic                         req_load;
  logic     [   AXI_ADDR_W-1:0] req_base;

  assign req_last_burst = req_phase_r ?
      9'((1 << (5'(i_log2_nd) + 5'(i_log2_r) - 5'd3)) - 1) :
      9'((1 << (i_log2_nd - 4'(EXP_BURST_LOG2))) - 1);

  // Range group of the block is block x R / 8. The fields of each offset
  // never overlap, so they are merged without an adder.
  assign rexp_row = (REXP_ROW_W'(req_tx_r) << (i_log2_nr - 4'd3)) | (REXP_ROW_W'(req_block_r) >> (LOG2_R_W'(LOG2_R_MAX) - i_log2_r));

  always_comb begin
    if (req_phase_r) begin
      req_offset = (REGION_W'(req_job_r) << (5'(i_log2_nd) + 5'(i_log2_r) + 5'd6)) | (REGION_W'(req_burst_r) << 9);
      req_base = {i_cube_page, PAGE_OFFSET_W'(0)};
    end else begin
      req_offset = (REGION_W'(rexp_row) << (5'(i_log2_nd) + 5'd6)) | (REGION_W'(req_burst_r) << 9);
      req_base   = {i_rexp_page, PAGE_OFFSET_W'(0)};
    end
  end

  assign req_load = i_run && !req_done_r && (!rreq_valid_r || i_rreq_ready) &&
                    (i_rd_outstanding + OUTSTANDING_W'(rreq_valid_r) < OUTSTANDING_W'(RD_OUTSTANDING));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_phase_r  <= 1'b0;
      req_burst_r  <= '0;
      req_tx_r     <= '0;
      req_block_r  <= '0;
      req_job_r    <= '0;
      req_done_r   <= 1'b0;
      rreq_valid_r <= 1'b0;
    end else begin
      if (rreq_valid_r && i_rreq_ready) rreq_valid_r <= 1'b0;
      if (req_load) begin
        rreq_valid_r <= 1'b1;
        if (req_burst_r != req_last_burst) begin
          req_burst_r <= req_burst_r + 1'b1;
        end else begin
          req_burst_r <= '0;
          req_phase_r <= !req_phase_r;
          if (req_phase_r) begin
            req_job_r <= req_job_r + 1'b1;
            if (req_tx_r == i_num_tx - 1'b1) begin
              req_tx_r    <= '0;
              req_block_r <= req_block_r + 1'b1;
              if (BLOCK_COUNT_W'(req_block_r) == i_num_blocks - 1'b1) req_done_r <= 1'b1;
            end else begin
              req_tx_r <= req_tx_r + 1'b1;
            end
          end
        end
      end
    end
  end

  // The base is 4 KB aligned, so only the page bits take a carry
  always_ff @(posedge i_clk) begin
    if (req_load) begin
      rreq_r.addr <= {
        req_base[AXI_ADDR_W-1:PAGE_OFFSET_W] + PAGE_W'(req_offset[REGION_W-1:PAGE_OFFSET_W]),
        req_offset[PAGE_OFFSET_W-1:0]
      };
      rreq_r.len <= BURST_LEN_W'(BURST_MAX - 1);
      rreq_r.ctx <= i_ctx;
    end
  end

  assign o_rreq_valid = rreq_valid_r;
  assign o_rreq       = rreq_r;

  // ==========================================================================
  // Read stream position
  // ==========================================================================

  logic                  cons_phase_r;
  logic                  cons_half_r;
  logic [LOG2_R_MAX-1:0] cons_rbin_r;
  logic [    DBIN_W-1:0] cons_chirp_r;
  logic [  NUM_TX_W-1:0] cons_tx_r;
  logic [   BLOCK_W-1:0] cons_block_r;
  logic                  cons_half_nxt;
  logic [LOG2_R_MAX-1:0] cons_rbin_nxt;
  logic [    DBIN_W-1:0] cons_chirp_nxt;
  logic                  cons_row_end;
  logic                  cons_phase_end;
  logic                  cons_last_job;
  logic [    DBIN_W-1:0] cons_chirp;
  logic                  cons_half;
  logic [LOG2_R_MAX-1:0] cons_rbin;
  logic                  cons_lane;
  logic                  take;
  logic                  first_tile;
  logic                  lanes_free;

  // Frame constants, registered next to their users. They are current long
  // before the first read data of a frame returns.
  logic                  full_tile_r;
  logic [LOG2_R_MAX-1:0] rbin_last_r;
  logic [    DBIN_W-1:0] chirp_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_tile_r  <= 1'b0;
      rbin_last_r  <= '0;
      chirp_last_r <= '0;
    end else begin
      full_tile_r  <= (i_log2_r == LOG2_R_W'(LOG2_R_MAX));
      rbin_last_r  <= LOG2_R_MAX'((1 << i_log2_r) - 1);
      chirp_last_r <= DBIN_W'((1 << i_log2_nd) - 1);
    end
  end

  assign cons_last_job = (BLOCK_COUNT_W'(cons_block_r) == i_num_blocks - 1'b1) &&
                         (cons_tx_r == i_num_tx - 1'b1);

  // Tile beats run chirp, range bin, RX half, and exponent beats chirp, half
  assign cons_row_end = cons_half_r && (!cons_phase_r || cons_rbin_r == rbin_last_r);
  assign cons_phase_end = cons_row_end && (cons_chirp_r == chirp_last_r);

  always_comb begin
    cons_half_nxt  = !cons_half_r;
    cons_rbin_nxt  = cons_rbin_r;
    cons_chirp_nxt = cons_chirp_r;
    if (cons_half_r) cons_rbin_nxt = cons_row_end ? '0 : cons_rbin_r + 1'b1;
    if (cons_row_end) cons_chirp_nxt = cons_phase_end ? '0 : cons_chirp_r + 1'b1;
  end

  assign cons_chirp = cons_chirp_r;
  assign cons_half = cons_half_r;
  assign cons_rbin = cons_rbin_r;
  assign cons_lane = (cons_rbin >> (i_log2_r - 1'b1)) != '0;
  assign first_tile = cons_phase_r && (cons_chirp_r == '0) && (cons_rbin_r == '0) && !cons_half_r;

  // Two beats can be on their way into a lane FIFO
  assign lanes_free = (32'(i_lane_count[0]) <= LANE_DEPTH - 3) &&
                      (32'(i_lane_count[1]) <= LANE_DEPTH - 3);
  assign o_rdata_ready = i_run && lanes_free && (!first_tile || (&i_exp_space));
  assign take = i_rdata_valid && o_rdata_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_phase_r <= 1'b0;
      cons_half_r  <= 1'b0;
      cons_rbin_r  <= '0;
      cons_chirp_r <= '0;
      cons_tx_r    <= '0;
      cons_block_r <= '0;
    end else if (take) begin
      cons_half_r  <= cons_half_nxt;
      cons_rbin_r  <= cons_rbin_nxt;
      cons_chirp_r <= cons_chirp_nxt;
      if (cons_phase_end) begin
        cons_phase_r <= !cons_phase_r;
        if (cons_phase_r) begin
          if (cons_tx_r == i_num_tx - 1'b1) begin
            cons_tx_r    <= '0;
            cons_block_r <= cons_block_r + 1'b1;
          end else begin
            cons_tx_r <= cons_tx_r + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Exponent column and block maximum
  // ==========================================================================

  logic                  col_wr_en;
  logic [COL_ADDR_W-1:0] col_wr_addr_r;
  logic                  col_rd_en;
  logic [COL_ADDR_W-1:0] col_rd_addr_r;
  logic [     COL_W-1:0] col_rd_data;
  logic [     COL_W-1:0] col_wr_data;
  logic                  exp_use;

  // R = 8 keeps both halves of an entry, R = 4 only the block's own half
  assign exp_use = full_tile_r || (cons_half == cons_block_r[0]);

  always_comb begin
    for (int j = 0; j < JOB_PAIRS; j++) begin
      for (int x = 0; x < NRX; x++) begin
        col_wr_data[(j*NRX+x)*EXP_W+:EXP_W] = i_rdata.data[(j*NRX+x)*8+:EXP_W];
      end
    end
  end

  assign col_wr_en = take && !cons_phase_r && exp_use;
  assign col_rd_en = take && cons_phase_r;

  // Column addresses of the next beat are formed a cycle ahead, so only a
  // flop drives the address pins of the register files
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_wr_addr_r <= '0;
      col_rd_addr_r <= '0;
    end else if (take) begin
      col_wr_addr_r <= full_tile_r ? COL_ADDR_W'({cons_chirp_nxt, cons_half_nxt}) :
                                     COL_ADDR_W'(cons_chirp_nxt);
      col_rd_addr_r <= full_tile_r ? COL_ADDR_W'({cons_chirp_nxt, cons_rbin_nxt[LOG2_R_MAX-1]}) :
                                     COL_ADDR_W'(cons_chirp_nxt);
    end
  end

  kr_ram_1r1w #(
      .DEPTH(COL_DEPTH),
      .WIDTH(COL_W)
  ) u_col_ram (
      .i_clk    (i_clk),
      .i_wr_en  (col_wr_en),
      .i_wr_addr(col_wr_addr_r),
      .i_wr_data(col_wr_data),
      .i_rd_en  (col_rd_en),
      .i_rd_addr(col_rd_addr_r),
      .o_rd_data(col_rd_data)
  );

  // Block maximum per local pair and RX, restarted at chirp 0
  logic [2*JOB_PAIRS-1:0][NRX-1:0][EXP_W-1:0] max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
    end else if (col_wr_en) begin
      for (int j = 0; j < 2; j++) begin
        for (int x = 0; x < NRX; x++) begin
          logic [PAIR_W-1:0] pair;
          logic [ EXP_W-1:0] value;
          pair  = full_tile_r ? {cons_half, 1'(j)} : 2'(j);
          value = col_wr_data[(j*NRX+x)*EXP_W+:EXP_W];
          if (cons_chirp == '0 || value > max_r[pair][x]) max_r[pair][x] <= value;
        end
      end
    end
  end

  // Lane 0 takes local pairs from 0, lane 1 from R/4
  always_comb begin
    for (int l = 0; l < NLANE; l++) begin
      for (int j = 0; j < JOB_PAIRS; j++) begin
        for (int x = 0; x < NRX; x++) begin
          logic [PAIR_W-1:0] pair;
          pair = full_tile_r ? 2'(2 * l + j) : 2'(l);
          o_exp[l][(j*NRX+x)*EXP_W+:EXP_W] = max_r[pair][x];
        end
      end
    end
  end

  assign o_exp_valid = take && first_tile;

  // ==========================================================================
  // Doppler window RAM
  // ==========================================================================

  localparam int WIN_ADDR_W = ND_BITS + 1;

  logic                  win_wr_en;
  logic [WIN_ADDR_W-1:0] win_wr_addr;
  logic [     WIN_W-1:0] win_rd_data;

  assign win_wr_en   = i_ram_wr_valid && (i_ram_wr.ram == RAM_DWIN) &&
                       (i_ram_wr.addr < CFG_RAM_ADDR_W'(ND_MAX));
  assign win_wr_addr = {i_ram_wr.bank, i_ram_wr.addr[ND_BITS-1:0]};

  kr_ram_1r1w #(
      .DEPTH(2 * ND_MAX),
      .WIDTH(WIN_W)
  ) u_win_ram (
      .i_clk    (i_clk),
      .i_wr_en  (win_wr_en),
      .i_wr_addr(win_wr_addr),
      .i_wr_data(i_ram_wr.data[WIN_W-1:0]),
      .i_rd_en  (col_rd_en),
      .i_rd_addr({i_dwin_bank, cons_chirp[ND_BITS-1:0]}),
      .o_rd_data(win_rd_data)
  );

  // ==========================================================================
  // Shift per sample and lane push
  // ==========================================================================

  logic                  tile_r;
  logic [AXI_DATA_W-1:0] data_r;
  logic                  half_r;
  logic [    PAIR_W-1:0] pair_r;
  logic                  lane_r;
  logic                  last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_r <= 1'b0;
    end else begin
      tile_r <= take && cons_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      data_r <= i_rdata.data;
      half_r <= cons_half;
      pair_r <= 2'(cons_rbin >> 1);
      lane_r <= cons_lane;
      last_r <= cons_last_job && cons_half_r && (cons_chirp_r == chirp_last_r) &&
                (cons_rbin_r == rbin_last_r || cons_rbin_r == (rbin_last_r >> 1));
    end
  end

  // The column entry holds local pairs j = pair mod 2 of this chirp
  logic [BEAT_SAMPLES-1:0][EXP_W-1:0] shift;

  always_comb begin
    for (int k = 0; k < BEAT_SAMPLES; k++) begin
      logic [EXP_W-1:0] range_exp;
      logic [ RX_W-1:0] rx;
      rx = {half_r, 3'(k)};
      range_exp = col_rd_data[EXP_W*(NRX*int'(pair_r[0])+int'(rx))+:EXP_W];
      shift[k] = max_r[pair_r][rx] - range_exp;
    end
  end

  assign o_beat_valid = {tile_r && lane_r, tile_r && !lane_r};

  // The low address bits are always zero and errors travel with the data
  logic unused_fields;

  assign unused_fields = ^{req_base[PAGE_OFFSET_W-1:0], i_rdata.last, i_rdata.err};
  assign o_beat        = {data_r, shift, win_rd_data, last_r};

  // Assertions
`ifndef SYNTHESIS
  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq
  ));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_outstanding <= OUTSTANDING_W'(RD_OUTSTANDING));
  a_exp_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exp_valid |-> &i_exp_space);
  a_frame_constants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> full_tile_r == (i_log2_r == LOG2_R_W'(LOG2_R_MAX)) &&
                   rbin_last_r == LOG2_R_MAX'((1 << i_log2_r) - 1) &&
                   chirp_last_r == DBIN_W'((1 << i_log2_nd) - 1));
  a_col_wr_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   col_wr_en |-> col_wr_addr_r == (full_tile_r ? COL_ADDR_W'({cons_chirp, cons_half}) :
                                                                 COL_ADDR_W'(cons_chirp)));
  a_col_rd_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   col_rd_en |-> col_rd_addr_r == (full_tile_r ?
                                                   COL_ADDR_W'({cons_chirp, cons_rbin[LOG2_R_MAX-1]}) :
                                                   COL_ADDR_W'(cons_chirp)));
  a_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&o_beat_valid));
`endif

endmodule
