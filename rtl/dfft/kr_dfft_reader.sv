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
    input  cube_mant_e                                                i_mant,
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
  logic     [ CUBE_BURST_W-1:0] req_tile_r;
  logic     [BURST_INDEX_W-1:0] tile_last_r;
  logic                         req_done_r;
  logic                         rreq_valid_r;
  mem_req_t                     rreq_r;
  logic     [BURST_INDEX_W-1:0] req_last_burst;
  logic     [     REGION_W-1:0] req_offset;
  logic     [   REXP_ROW_W-1:0] rexp_row;
  logic                         req_load;
  logic     [   AXI_ADDR_W-1:0] req_base;

  assign req_last_burst = req_phase_r ? tile_last_r :
      9'((1 << (i_log2_nd - 4'(EXP_BURST_LOG2))) - 1);

  // Range group of the block is block x R / 8. The fields of each offset
  // never overlap, so they are merged without an adder.
  assign rexp_row = (REXP_ROW_W'(req_tx_r) << (i_log2_nr - 4'd3)) | (REXP_ROW_W'(req_block_r) >> (LOG2_R_W'(LOG2_R_MAX) - i_log2_r));

  always_comb begin
    if (req_phase_r) begin
      // Job regions follow each other in job order, so tile bursts of the
      // frame are one ascending run of 512-byte steps at every M
      req_offset = REGION_W'(req_tile_r) << 9;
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
      req_tile_r   <= '0;
      req_done_r   <= 1'b0;
      rreq_valid_r <= 1'b0;
    end else begin
      if (rreq_valid_r && i_rreq_ready) rreq_valid_r <= 1'b0;
      if (req_load) begin
        rreq_valid_r <= 1'b1;
        if (req_phase_r) req_tile_r <= req_tile_r + 1'b1;
        if (req_burst_r != req_last_burst) begin
          req_burst_r <= req_burst_r + 1'b1;
        end else begin
          req_burst_r <= '0;
          req_phase_r <= !req_phase_r;
          if (req_phase_r) begin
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

  // Exponent beats advance the position as they are taken, and tile data as
  // half elements leave the gearbox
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
  logic                  take_exp;
  logic                  take_tile;
  logic                  emit;
  logic                  step;
  logic                  first_tile;
  logic                  lanes_free;

  // Frame constants, registered next to their users. They are current long
  // before the first read data of a frame returns.
  logic                    full_tile_r;
  logic [  LOG2_R_MAX-1:0] rbin_last_r;
  logic [      DBIN_W-1:0] chirp_last_r;
  logic [HALF_WORDS_W-1:0] half_words_r;
  logic [     EXP_W-1:0]   spare_r;
  cube_mant_e              mant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_tile_r  <= 1'b0;
      rbin_last_r  <= '0;
      chirp_last_r <= '0;
      tile_last_r  <= '0;
      half_words_r <= HALF_WORDS_W'(WORDS_PER_BEAT);
      spare_r      <= '0;
      mant_r       <= MANT_16;
    end else begin
      full_tile_r  <= (i_log2_r == LOG2_R_W'(LOG2_R_MAX));
      rbin_last_r  <= LOG2_R_MAX'((1 << i_log2_r) - 1);
      chirp_last_r <= DBIN_W'((1 << i_log2_nd) - 1);
      tile_last_r  <= BURST_INDEX_W'(job_bursts_last(i_log2_nd, i_log2_r, i_mant));
      half_words_r <= half_words(i_mant);
      spare_r      <= EXP_W'(PACK_W - mant_bits(i_mant));
      mant_r       <= i_mant;
    end
  end

  assign cons_last_job = (BLOCK_COUNT_W'(cons_block_r) == i_num_blocks - 1'b1) &&
                         (cons_tx_r == i_num_tx - 1'b1);

  // Tile data runs chirp, range bin, RX half, and exponent beats chirp, half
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

  // ==========================================================================
  // Beat intake
  // ==========================================================================

  // Once the last tile burst of a job is in, intake waits until the gearbox
  // has emptied, because the next job's exponent beats rewrite the column
  // and the block maximum
  logic [BURST_INDEX_W-1:0] in_burst_r;
  logic                     in_hold_r;
  logic                     gear_next_valid_r;

  assign o_rdata_ready = i_run && (!cons_phase_r || (!in_hold_r && !gear_next_valid_r));
  assign take          = i_rdata_valid && o_rdata_ready;
  assign take_exp      = take && !cons_phase_r;
  assign take_tile     = take && cons_phase_r;
  assign step          = take_exp || emit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r <= '0;
      in_hold_r  <= 1'b0;
    end else begin
      if (take_tile && i_rdata.last) begin
        in_burst_r <= in_burst_r + 1'b1;
        if (in_burst_r == tile_last_r) begin
          in_burst_r <= '0;
          in_hold_r  <= 1'b1;
        end
      end
      if (emit && cons_phase_end) in_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_phase_r <= 1'b0;
      cons_half_r  <= 1'b0;
      cons_rbin_r  <= '0;
      cons_chirp_r <= '0;
      cons_tx_r    <= '0;
      cons_block_r <= '0;
    end else if (step) begin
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
  // Gearbox, beats to half elements
  // ==========================================================================

  // Two beats are held as eight words of 64 bits. A half element is the
  // M / 4 words from the read pointer, so the pick is a 4:1 word mux.
  logic [      AXI_DATA_W-1:0] gear_cur_r;
  logic [      AXI_DATA_W-1:0] gear_next_r;
  logic                        gear_cur_valid_r;
  logic [      GEAR_PTR_W-1:0] gear_ptr_r;
  logic [    HALF_WORDS_W-1:0] gear_sum;
  logic                        gear_spent;
  logic                        gear_straddle;
  logic                        gear_avail;
  logic [    2*AXI_DATA_W-1:0] gear_window;
  logic [      AXI_DATA_W-1:0] gear_pick;

  assign gear_sum      = HALF_WORDS_W'(gear_ptr_r) + half_words_r;
  assign gear_spent    = gear_sum >= HALF_WORDS_W'(WORDS_PER_BEAT);
  assign gear_straddle = gear_sum > HALF_WORDS_W'(WORDS_PER_BEAT);
  assign gear_avail    = gear_cur_valid_r && (!gear_straddle || gear_next_valid_r);
  assign gear_window   = {gear_next_r, gear_cur_r};
  assign gear_pick     = AXI_DATA_W'(gear_window >> (GEAR_WORD_W * gear_ptr_r));

  // Four half elements can be on their way into a lane FIFO
  assign lanes_free = (32'(i_lane_count[0]) <= LANE_DEPTH - 5) &&
                      (32'(i_lane_count[1]) <= LANE_DEPTH - 5);
  assign emit = i_run && cons_phase_r && gear_avail && lanes_free &&
                (!first_tile || (&i_exp_space));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_cur_valid_r  <= 1'b0;
      gear_next_valid_r <= 1'b0;
      gear_ptr_r        <= '0;
    end else begin
      if (emit) gear_ptr_r <= gear_sum[GEAR_PTR_W-1:0];
      if (emit && gear_spent) begin
        if (!take_tile) begin
          gear_cur_valid_r  <= gear_next_valid_r;
          gear_next_valid_r <= 1'b0;
        end
      end else if (take_tile) begin
        if (gear_cur_valid_r) gear_next_valid_r <= 1'b1;
        else gear_cur_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit && gear_spent) begin
      if (take_tile && gear_next_valid_r) begin
        gear_cur_r  <= gear_next_r;
        gear_next_r <= i_rdata.data;
      end else if (take_tile) begin
        gear_cur_r <= i_rdata.data;
      end else begin
        gear_cur_r <= gear_next_r;
      end
    end else if (take_tile) begin
      if (gear_cur_valid_r) gear_next_r <= i_rdata.data;
      else gear_cur_r <= i_rdata.data;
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
  assign col_rd_en = emit;

  // Column addresses of the next beat are formed a cycle ahead, so only a
  // flop drives the address pins of the register files
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_wr_addr_r <= '0;
      col_rd_addr_r <= '0;
    end else if (step) begin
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

  // Block maximum of the expanded exponents per local pair and RX,
  // restarted at chirp 0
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
          value = (value > spare_r) ? value - spare_r : '0;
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

  assign o_exp_valid = emit && first_tile;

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
  // Expansion and lane push
  // ==========================================================================

  function automatic logic signed [SAMPLE_W-1:0] sign_extend(input logic [PACK_W-1:0] value,
                                                             input cube_mant_e mode);
    case (mode)
      MANT_12: return SAMPLE_W'($signed(value[11:0]));
      MANT_8:  return SAMPLE_W'($signed(value[7:0]));
      default: return $signed(value);
    endcase
  endfunction

  // Picked half element and its place in the job
  logic                  g1_valid_r;
  logic [AXI_DATA_W-1:0] g1_data_r;
  logic                  g1_half_r;
  logic [    PAIR_W-1:0] g1_pair_r;
  logic                  g1_lane_r;
  logic                  g1_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r <= 1'b0;
    end else begin
      g1_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      g1_data_r <= gear_pick;
      g1_half_r <= cons_half;
      g1_pair_r <= PAIR_W'(cons_rbin >> 1);
      g1_lane_r <= cons_lane;
      g1_last_r <= cons_last_job && cons_half_r && (cons_chirp_r == chirp_last_r) &&
                   (cons_rbin_r == rbin_last_r || cons_rbin_r == (rbin_last_r >> 1));
    end
  end

  // Samples unpacked from M bits, with their stored range exponent and the
  // job maximum. The column entry holds local pairs j = pair mod 2.
  logic                                         s1_valid_r;
  logic [BEAT_SAMPLES-1:0][1:0][  SAMPLE_W-1:0] s1_iq_r;
  logic [BEAT_SAMPLES-1:0][       EXP_W-1:0]    s1_exp_r;
  logic [BEAT_SAMPLES-1:0][       EXP_W-1:0]    s1_max_r;
  logic [       WIN_W-1:0]                      s1_win_r;
  logic                                         s1_lane_r;
  logic                                         s1_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= g1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (g1_valid_r) begin
      for (int k = 0; k < BEAT_SAMPLES; k++) begin
        logic [RX_W-1:0] rx;
        logic [PACK_W-1:0] re_bits;
        logic [PACK_W-1:0] im_bits;
        rx = {g1_half_r, 3'(k)};
        case (mant_r)
          MANT_12: begin
            re_bits = PACK_W'(g1_data_r[24*k+:12]);
            im_bits = PACK_W'(g1_data_r[24*k+12+:12]);
          end
          MANT_8: begin
            re_bits = PACK_W'(g1_data_r[16*k+:8]);
            im_bits = PACK_W'(g1_data_r[16*k+8+:8]);
          end
          default: begin
            re_bits = g1_data_r[32*k+:PACK_W];
            im_bits = g1_data_r[32*k+PACK_W+:PACK_W];
          end
        endcase
        s1_iq_r[k][0] <= sign_extend(re_bits, mant_r);
        s1_iq_r[k][1] <= sign_extend(im_bits, mant_r);
        s1_exp_r[k]   <= col_rd_data[EXP_W*(NRX*int'(g1_pair_r[0])+int'(rx))+:EXP_W];
        s1_max_r[k]   <= max_r[g1_pair_r][rx];
      end
      s1_win_r  <= win_rd_data;
      s1_lane_r <= g1_lane_r;
      s1_last_r <= g1_last_r;
    end
  end

  // A stored (m, e) becomes m x 2^s against e - s, with s = min(e, 16 - M),
  // and the lane shift is taken against the expanded exponent
  logic                                          s2_valid_r;
  logic [  AXI_DATA_W-1:0]                       s2_data_r;
  logic [BEAT_SAMPLES-1:0][EXP_W-1:0]            s2_shift_r;
  logic [       WIN_W-1:0]                       s2_win_r;
  logic                                          s2_lane_r;
  logic                                          s2_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int k = 0; k < BEAT_SAMPLES; k++) begin
        logic [EXP_W-1:0] expand;
        expand = (s1_exp_r[k] < spare_r) ? s1_exp_r[k] : spare_r;
        s2_data_r[32*k+:SAMPLE_W]          <= s1_iq_r[k][0] << expand;
        s2_data_r[32*k+SAMPLE_W+:SAMPLE_W] <= s1_iq_r[k][1] << expand;
        s2_shift_r[k]                      <= s1_max_r[k] - s1_exp_r[k] + expand;
      end
      s2_win_r  <= s1_win_r;
      s2_lane_r <= s1_lane_r;
      s2_last_r <= s1_last_r;
    end
  end

  assign o_beat_valid = {s2_valid_r && s2_lane_r, s2_valid_r && !s2_lane_r};

  // The low address bits are always zero and errors travel with the data
  logic unused_fields;

  assign unused_fields = ^{req_base[PAGE_OFFSET_W-1:0], i_rdata.err};
  assign o_beat        = {s2_data_r, s2_shift_r, s2_win_r, s2_last_r};

  // Assertions
`ifndef SYNTHESIS
  // Tile beats taken and half elements sent in the current job
  int job_beats_r;
  int job_halves_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_beats_r  <= 0;
      job_halves_r <= 0;
    end else begin
      if (take_tile) job_beats_r <= job_beats_r + 1;
      if (emit) job_halves_r <= job_halves_r + 1;
      if (emit && cons_phase_end) begin
        job_beats_r  <= 0;
        job_halves_r <= 0;
      end
    end
  end

  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq
  ));
  a_rreq_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid |-> o_rreq.addr[8:0] == '0 && o_rreq.len == BURST_LEN_W'(BURST_MAX - 1));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_outstanding <= OUTSTANDING_W'(RD_OUTSTANDING));
  a_exp_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exp_valid |-> &i_exp_space);
  a_frame_constants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> full_tile_r == (i_log2_r == LOG2_R_W'(LOG2_R_MAX)) &&
                   rbin_last_r == LOG2_R_MAX'((1 << i_log2_r) - 1) &&
                   chirp_last_r == DBIN_W'((1 << i_log2_nd) - 1) &&
                   tile_last_r == BURST_INDEX_W'(job_bursts_last(i_log2_nd, i_log2_r, i_mant)) &&
                   half_words_r == half_words(i_mant) && mant_r == i_mant);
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
  a_gear_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_tile |-> !gear_next_valid_r);
  a_gear_empty_at_job_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   emit && cons_phase_end |-> in_hold_r && !gear_next_valid_r &&
                   gear_sum == HALF_WORDS_W'(WORDS_PER_BEAT));
  a_job_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   emit && cons_phase_end |-> job_beats_r == BURST_MAX * (int'(tile_last_r) + 1));
  a_job_elements :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   emit && cons_phase_end |->
                   job_halves_r + 1 == 2 << (int'(i_log2_nd) + int'(i_log2_r)));
  a_no_exp_beat_in_gearbox :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !cons_phase_r |-> !gear_cur_valid_r && !gear_next_valid_r);
`endif

endmodule
