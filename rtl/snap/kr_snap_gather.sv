// ============================================================================
// kr_snap_gather.sv : snapshot read requests and channel feed
// ============================================================================

module kr_snap_gather
  import kr_pkg::*;
  import kr_snap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_active,
    input  logic                          i_abort,
    output logic                          o_draining,
    output logic                          o_outstanding,
    // Frame configuration
    input  logic        [LOG2_SIZE_W-1:0] i_log2_nd,
    input  logic        [       TX_W-1:0] i_num_tx,
    input  logic                          i_dop_avg_en,
    input  logic        [     PAGE_W-1:0] i_cube_page,
    input  logic        [     PAGE_W-1:0] i_dexp_page,
    input  cube_mant_e  [       NCTX-1:0] i_ctx_mant,
    // Detections
    input  logic                          i_det_valid,
    output logic                          o_det_ready,
    input  det_t                          i_det,
    input  logic        [   COMMIT_W-1:0] i_commit_rbins,
    // Read client
    output logic                          o_rreq_valid,
    input  logic                          i_rreq_ready,
    output mem_req_t                      o_rreq,
    input  logic                          i_rdata_valid,
    output logic                          o_rdata_ready,
    input  mem_rdata_t                    i_rdata,
    // Grid banks
    input  logic        [      BANKS-1:0] i_bank_free,
    output logic                          o_start,
    output logic                          o_start_bank,
    output det_t                          o_start_det,
    output logic        [      EXP_W-1:0] o_start_xmax,
    // Channel tokens
    output logic                          o_tok_valid,
    output logic                          o_tok_last,
    output logic                          o_tok_skip,
    output logic                          o_tok_bank,
    output logic        [  DOP_ROW_W-1:0] o_tok_row,
    output logic signed [  DOPPLER_W-1:0] o_tok_doppler,
    output logic        [       TX_W-1:0] o_tok_tx,
    output logic        [       RX_W-1:0] o_tok_rx,
    output logic signed [   SAMPLE_W-1:0] o_tok_re,
    output logic signed [   SAMPLE_W-1:0] o_tok_im,
    output logic        [    SHIFT_W-1:0] o_tok_shift
);

  localparam int OUTSTANDING_W = 7;
  localparam int EXP_BEAT_W = 32 * EXP_W;
  localparam int EXP_ADDR_W = 5;
  localparam int ELEMENT_CH = 16;
  localparam int ELEMENT_W = ELEMENT_CH * 2 * SAMPLE_W;
  localparam int OFFSET_W = 30;
  localparam int TILE_W = OFFSET_W - 3;
  localparam int GAP_W = EXP_W + 1;
  localparam int SPREAD_W = 4;
  localparam int MANT12_W = 12;
  localparam int MANT8_W = 8;
  localparam int SPLIT_BITS = AXI_DATA_W / 2;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_CALC,
    REQ_SUM,
    REQ_SCALE,
    REQ_PAGE,
    REQ_ISSUE
  } req_state_e;

  typedef enum logic [1:0] {
    DATA_IDLE,
    DATA_EXP,
    DATA_START,
    DATA_CUBE
  } data_state_e;

  // ==========================================================================
  // Shapes
  // ==========================================================================

  logic [1:0] log2_r_rows;
  logic [1:0] log2_c_chirps;
  logic [1:0] bin_count;
  logic [3:0] exp_beats;

  assign log2_r_rows   = (i_log2_nd > 4'd8) ? 2'(11 - i_log2_nd) : 2'd3;
  assign log2_c_chirps = 2'd3 - log2_r_rows;
  assign bin_count     = i_dop_avg_en ? 2'd3 : 2'd1;
  assign exp_beats     = (i_num_tx + 4'd1) >> 1;

  // Doppler bin of gather bin index, modulo Nd
  function automatic dbin_t bin_of(input dbin_t center, input logic [1:0] index, input logic avg,
                                   input log2_size_t log2_nd);
    doppler_t sum;
    sum = DOPPLER_W'(center) + DOPPLER_W'(index) - DOPPLER_W'(avg);
    return DBIN_W'(sum & ((DOPPLER_W'(1) << log2_nd) - DOPPLER_W'(1)));
  endfunction

  function automatic doppler_t signed_bin(input dbin_t bin, input log2_size_t log2_nd);
    doppler_t size;
    doppler_t wide;
    size = DOPPLER_W'(1) << log2_nd;
    wide = DOPPLER_W'(bin);
    return (wide >= (size >> 1)) ? $signed(wide - size) : $signed(wide);
  endfunction

  // Accumulator row of gather bin index
  function automatic logic [DOP_ROW_W-1:0] dop_row_of(input logic [1:0] index, input logic avg);
    if (!avg || (index == 2'd1)) return DOP_ROW_W'(DOP_ROW_CENTRE);
    return (index == 2'd0) ? DOP_ROW_W'(DOP_ROW_LOW) : DOP_ROW_W'(DOP_ROW_HIGH);
  endfunction

  // ==========================================================================
  // Detection input slice
  // ==========================================================================

  // Detections enter through a register slice, and the commit check is made on
  // its output. This keeps i_det and i_commit_rbins off o_det_ready, which
  // would otherwise be a path from port to port.
  logic held_valid;
  det_t held_det;
  logic held_room;
  logic det_take;

  kr_skid #(
      .WIDTH($bits(det_t))
  ) u_det_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_abort),
      .i_valid(i_det_valid && i_active),
      .o_ready(held_room),
      .i_data (i_det),
      .o_valid(held_valid),
      .i_ready(det_take),
      .o_data (held_det)
  );

  assign o_det_ready = i_active && held_room;

  // ==========================================================================
  // Detection queue, two entries
  // ==========================================================================

  det_t       queue_r       [2];
  logic       queue_wr_r;
  logic       queue_rd_r;
  logic [1:0] queue_count_r;
  logic       queue_push;
  logic       queue_pop;
  det_t       head;

  assign head = queue_r[queue_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      queue_wr_r    <= 1'b0;
      queue_rd_r    <= 1'b0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) queue_wr_r <= !queue_wr_r;
      if (queue_pop) queue_rd_r <= !queue_rd_r;
      queue_count_r <= queue_count_r + 2'(queue_push) - 2'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) queue_r[queue_wr_r] <= held_det;
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  req_state_e                     req_state_r;
  logic                           req_cube_r;
  logic       [              1:0] req_index_r;
  logic       [         TX_W-1:0] req_tx_r;
  logic       [       RBIN_W-1:0] req_rbin_r;
  logic       [       DBIN_W-1:0] req_dbin_r;
  logic       [       DBIN_W-1:0] req_bin_r;
  logic       [             14:0] req_block_r;
  logic       [     OFFSET_W-1:0] req_element_r;
  logic       [     OFFSET_W-1:0] req_offset_r;
  logic       [        CTX_W-1:0] req_ctx_r;
  cube_mant_e                     req_mant_r;
  logic                           req_cut_r;
  logic                           req_second_r;
  logic       [       PAGE_W-1:0] req_next_page_r;
  logic       [             14:0] tile_row;
  logic       [       TILE_W-1:0] tile;
  logic       [              2:0] tile_slot;
  logic       [     OFFSET_W-1:0] exp_offset;
  logic       [       PAGE_W-1:0] req_base_page;
  logic                           req_cut;
  logic                           req_more;
  logic                           draining_r;
  logic                           req_fire;
  logic                           req_last;
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  logic                           rdata_fire;
  logic                           unused_err;
  logic                           unused_offset;

  assign det_take = i_active && !draining_r && (req_state_r == REQ_IDLE) && held_valid &&
      (queue_count_r != 2'd2) && (held_det.eof || (i_commit_rbins > COMMIT_W'(held_det.rbin)));
  assign queue_push = det_take;
  assign req_fire = o_rreq_valid && i_rreq_ready;
  assign req_more = req_cut_r && !req_second_r;
  assign req_last = req_cube_r && (req_index_r == bin_count - 2'd1) &&
      (req_tx_r == i_num_tx - TX_W'(1)) && !req_more;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_state_r <= REQ_IDLE;
    end else begin
      case (req_state_r)
        REQ_IDLE:  if (det_take && !held_det.eof) req_state_r <= REQ_CALC;
        REQ_CALC:  req_state_r <= i_abort ? REQ_IDLE : REQ_SUM;
        REQ_SUM:   req_state_r <= i_abort ? REQ_IDLE : REQ_SCALE;
        REQ_SCALE: req_state_r <= i_abort ? REQ_IDLE : REQ_PAGE;
        REQ_PAGE:  req_state_r <= i_abort ? REQ_IDLE : REQ_ISSUE;
        REQ_ISSUE: begin
          if (req_fire && (draining_r || i_abort || !req_more)) begin
            req_state_r <= (req_last || draining_r || i_abort) ? REQ_IDLE : REQ_CALC;
          end
        end
        default:   req_state_r <= REQ_IDLE;
      endcase
    end
  end

  // Element index within the cube and offset within the Doppler exponent table
  always_comb begin
    tile_row = req_block_r + 15'(req_tx_r);
    tile = (TILE_W'(tile_row) << (i_log2_nd - 4'(log2_c_chirps))) |
        TILE_W'(req_bin_r >> log2_c_chirps);
    tile_slot = 3'(((req_bin_r & ((9'd1 << log2_c_chirps) - 9'd1)) << log2_r_rows) |
                   9'(req_rbin_r & ((11'd1 << log2_r_rows) - 11'd1)));
    exp_offset = ((OFFSET_W'(req_rbin_r) << (i_log2_nd - 4'd3)) | OFFSET_W'(req_bin_r >> 3)) << 8;
  end

  // An element of 48 bytes whose first beat ends a 4 KB page is read as two
  // single-beat bursts, so no burst crosses the page.
  assign req_base_page = req_cube_r ? i_cube_page : i_dexp_page;
  assign req_cut = req_cube_r && (req_mant_r == MANT_12) && (&req_offset_r[11:5]);

  always_ff @(posedge i_clk) begin
    case (req_state_r)
      REQ_IDLE: begin
        req_cube_r  <= 1'b0;
        req_index_r <= '0;
        req_tx_r    <= '0;
        req_rbin_r  <= held_det.rbin;
        req_dbin_r  <= held_det.dbin;
        req_ctx_r   <= held_det.ctx;
        req_mant_r  <= i_ctx_mant[held_det.ctx];
      end
      REQ_CALC: begin
        req_bin_r   <= bin_of(req_dbin_r, req_index_r, i_dop_avg_en, i_log2_nd);
        req_block_r <= 15'(req_rbin_r >> log2_r_rows) * 15'(i_num_tx);
      end
      REQ_SUM: begin
        req_element_r <= {tile, tile_slot};
        req_offset_r  <= exp_offset;
      end
      REQ_SCALE: begin
        if (req_cube_r) begin
          case (req_mant_r)
            MANT_12: req_offset_r <= (req_element_r + (req_element_r << 1)) << 4;
            MANT_8:  req_offset_r <= req_element_r << 5;
            default: req_offset_r <= req_element_r << 6;
          endcase
        end
      end
      REQ_PAGE: begin
        o_rreq.addr     <= {req_base_page + PAGE_W'(req_offset_r[29:12]), req_offset_r[11:5], 5'd0};
        req_next_page_r <= req_base_page + PAGE_W'(req_offset_r[29:12]) + PAGE_W'(1);
        req_cut_r       <= req_cut;
        req_second_r    <= 1'b0;
        if (!req_cube_r) begin
          o_rreq.len <= BURST_LEN_W'(exp_beats - 4'd1);
        end else if (req_cut || (req_mant_r == MANT_8)) begin
          o_rreq.len <= BURST_LEN_W'(0);
        end else begin
          o_rreq.len <= BURST_LEN_W'(1);
        end
      end
      REQ_ISSUE: begin
        if (req_fire && req_more) begin
          o_rreq.addr  <= {req_next_page_r, 12'd0};
          req_second_r <= 1'b1;
        end else if (req_fire) begin
          if (!req_cube_r) begin
            if (req_index_r == bin_count - 2'd1) begin
              req_cube_r  <= 1'b1;
              req_index_r <= '0;
            end else begin
              req_index_r <= req_index_r + 2'd1;
            end
          end else if (req_tx_r == i_num_tx - TX_W'(1)) begin
            req_tx_r    <= '0;
            req_index_r <= req_index_r + 2'd1;
          end else begin
            req_tx_r <= req_tx_r + TX_W'(1);
          end
        end
      end
      default: ;
    endcase
  end

  assign o_rreq_valid = (req_state_r == REQ_ISSUE);
  assign o_rreq.ctx = req_ctx_r;

  // ==========================================================================
  // Outstanding reads and drain
  // ==========================================================================

  // Beats flagged with an error are used as they are
  assign rdata_fire = i_rdata_valid && o_rdata_ready;
  assign unused_err = i_rdata.err;
  assign unused_offset = ^req_offset_r[4:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      draining_r    <= 1'b0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(req_fire) -
          OUTSTANDING_W'(rdata_fire && i_rdata.last);
      if (i_abort) begin
        draining_r <= 1'b1;
      end else if (draining_r && (outstanding_r == '0) && (req_state_r != REQ_ISSUE)) begin
        draining_r <= 1'b0;
      end
    end
  end

  assign o_draining    = draining_r;
  assign o_outstanding = (outstanding_r != '0) || (req_state_r == REQ_ISSUE);

  // ==========================================================================
  // Exponent store
  // ==========================================================================

  data_state_e                  data_state_r;
  logic                         bank_r;
  logic        [           1:0] data_index_r;
  logic        [      TX_W-1:0] data_tx_r;
  logic                         data_half_r;
  cube_mant_e                   data_mant_r;
  logic                         data_split_r;
  logic        [  SPREAD_W-1:0] data_spare_r;
  logic                         data_two_beat;
  logic        [          31:0] xmax_code_r;
  logic        [          31:0] xmax_code;
  logic        [     EXP_W-1:0] xmax;
  logic                         exp_wr_en;
  logic        [EXP_ADDR_W-1:0] exp_wr_addr;
  logic                         exp_rd_en;
  logic        [EXP_ADDR_W-1:0] exp_rd_addr;
  logic        [EXP_BEAT_W-1:0] exp_wr_data;
  logic        [EXP_BEAT_W-1:0] exp_rd_data;
  logic                         cube_done;

  kr_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(EXP_BEAT_W)
  ) u_exp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (exp_wr_en),
      .i_wr_addr(exp_wr_addr),
      .i_wr_data(exp_wr_data),
      .i_rd_en  (exp_rd_en),
      .i_rd_addr(exp_rd_addr),
      .o_rd_data(exp_rd_data)
  );

  // Largest exponent over TX slots below T. The thermometer codes of the
  // exponents are ORed into a register, which keeps compares and decode off
  // the read data path, and the maximum is read off that code by halving.
  logic [31:0] above;

  always_comb begin
    above = '0;
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      exp_wr_data[byte_index*EXP_W+:EXP_W] = i_rdata.data[byte_index*8+:EXP_W];
      if ((5'({data_tx_r[2:0], 1'b0}) + 5'(byte_index >> 4)) < 5'(i_num_tx)) begin
        above = above | ~(32'hffff_ffff << i_rdata.data[byte_index*8+:EXP_W]);
      end
    end
  end

  // Expanded exponents are max(0, X - (16 - M)), so the code of their maximum
  // is the stored code shifted down by 16 - M.
  always_comb begin
    case (data_mant_r)
      MANT_12: xmax_code = xmax_code_r >> (PACK_W - 12);
      MANT_8:  xmax_code = xmax_code_r >> (PACK_W - 8);
      default: xmax_code = xmax_code_r;
    endcase
  end

  always_comb begin
    xmax[4] = xmax_code[15];
    xmax[3] = xmax_code[{xmax[4], 4'd7}];
    xmax[2] = xmax_code[{xmax[4:3], 3'd3}];
    xmax[1] = xmax_code[{xmax[4:2], 2'd1}];
    xmax[0] = xmax_code[{xmax[4:1], 1'd0}];
  end

  assign exp_wr_en   = (data_state_r == DATA_EXP) && rdata_fire;
  assign exp_wr_addr = {data_index_r, data_tx_r[2:0]};

  // ==========================================================================
  // Element assembly
  // ==========================================================================

  // Elements of 64 and 48 bytes take two beats and the first is held in
  // lead_r. An element of 48 bytes starts at byte 16 of its first beat for an
  // odd range bin.
  logic                         lead_take;
  logic                         final_take;
  logic                         beat_fire;
  logic                         final_fire;
  logic                         beat_final;
  logic        [AXI_DATA_W-1:0] lead_r;
  logic        [ ELEMENT_W-1:0] unpacked;
  logic                         element_valid_r;
  logic        [ ELEMENT_W-1:0] element_r;
  logic        [      RX_W-1:0] element_chan_r;
  logic        [      TX_W-1:0] element_tx_r;
  logic                         element_last_r;
  logic signed [ DOPPLER_W-1:0] element_doppler_r;
  logic        [ DOP_ROW_W-1:0] element_row_r;
  logic                         element_end;
  logic        [     EXP_W-1:0] chan_exp;
  logic        [        RX_W:0] exp_byte;

  assign data_two_beat = (data_mant_r != MANT_8);
  assign element_end = element_valid_r && (element_chan_r == RX_W'(ELEMENT_CH - 1));
  assign lead_take = (data_state_r == DATA_CUBE) && !cube_done && data_two_beat && !data_half_r;
  assign final_take = (data_state_r == DATA_CUBE) && !cube_done &&
      (!data_two_beat || data_half_r) && (!element_valid_r || element_end);
  assign beat_fire = (lead_take || final_take) && i_rdata_valid;
  assign final_fire = final_take && i_rdata_valid;
  assign beat_final = (data_tx_r == i_num_tx - TX_W'(1)) && (data_index_r == bin_count - 2'd1);
  assign exp_rd_en = final_fire;
  assign exp_rd_addr = {data_index_r, data_tx_r[3:1]};

  // Samples of RX 0 to 15 as 16-bit I and Q, sign-extended from M bits
  always_comb begin
    logic [2*AXI_DATA_W-1:0] pair;
    pair = {i_rdata.data, lead_r};
    if (data_split_r) pair = pair >> SPLIT_BITS;
    for (int rx = 0; rx < ELEMENT_CH; rx++) begin
      case (data_mant_r)
        MANT_12: begin
          unpacked[rx*2*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'($signed(pair[rx*2*MANT12_W+:MANT12_W]));
          unpacked[rx*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W] =
              SAMPLE_W'($signed(pair[rx*2*MANT12_W+MANT12_W+:MANT12_W]));
        end
        MANT_8: begin
          unpacked[rx*2*SAMPLE_W+:SAMPLE_W] =
              SAMPLE_W'($signed(i_rdata.data[rx*2*MANT8_W+:MANT8_W]));
          unpacked[rx*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W] =
              SAMPLE_W'($signed(i_rdata.data[rx*2*MANT8_W+MANT8_W+:MANT8_W]));
        end
        default: unpacked[rx*2*SAMPLE_W+:2*SAMPLE_W] = pair[rx*2*SAMPLE_W+:2*SAMPLE_W];
      endcase
    end
  end

  always_comb begin
    case (data_state_r)
      DATA_EXP:  o_rdata_ready = 1'b1;
      DATA_CUBE: o_rdata_ready = lead_take || final_take;
      default:   o_rdata_ready = draining_r;
    endcase
    if (draining_r) o_rdata_ready = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_state_r    <= DATA_IDLE;
      bank_r          <= 1'b0;
      element_valid_r <= 1'b0;
      cube_done       <= 1'b0;
    end else begin
      case (data_state_r)
        DATA_IDLE: begin
          if (!draining_r && (queue_count_r != '0) && i_bank_free[bank_r]) begin
            if (head.eof) begin
              bank_r <= !bank_r;
            end else begin
              data_state_r <= DATA_EXP;
            end
          end
        end
        DATA_EXP: begin
          if (rdata_fire && (data_tx_r[2:0] == 3'(exp_beats - 4'd1)) &&
              (data_index_r == bin_count - 2'd1)) begin
            data_state_r <= DATA_START;
          end
        end
        DATA_START: begin
          data_state_r <= DATA_CUBE;
          cube_done    <= 1'b0;
        end
        DATA_CUBE: begin
          if (final_fire && beat_final) cube_done <= 1'b1;
          if (element_end && element_last_r) begin
            data_state_r <= DATA_IDLE;
            bank_r       <= !bank_r;
          end
        end
        default: data_state_r <= DATA_IDLE;
      endcase

      if (final_fire) begin
        element_valid_r <= 1'b1;
      end else if (element_end) begin
        element_valid_r <= 1'b0;
      end
    end
  end

  // Counters of the element being received
  always_ff @(posedge i_clk) begin
    case (data_state_r)
      DATA_IDLE: begin
        data_index_r <= '0;
        data_tx_r    <= '0;
        data_half_r  <= 1'b0;
        xmax_code_r  <= '0;
        data_mant_r  <= i_ctx_mant[head.ctx];
        data_split_r <= (i_ctx_mant[head.ctx] == MANT_12) && head.rbin[0];
        data_spare_r <= SPREAD_W'(PACK_W - mant_bits(i_ctx_mant[head.ctx]));
      end
      DATA_EXP: begin
        if (rdata_fire) begin
          xmax_code_r <= xmax_code_r | above;
          if (data_tx_r[2:0] == 3'(exp_beats - 4'd1)) begin
            data_tx_r    <= '0;
            data_index_r <= (data_index_r == bin_count - 2'd1) ? 2'd0 : data_index_r + 2'd1;
          end else begin
            data_tx_r <= data_tx_r + TX_W'(1);
          end
        end
      end
      DATA_CUBE: begin
        if (beat_fire && data_two_beat) data_half_r <= !data_half_r;
        if (final_fire) begin
          if (data_tx_r == i_num_tx - TX_W'(1)) begin
            data_tx_r    <= '0;
            data_index_r <= data_index_r + 2'd1;
          end else begin
            data_tx_r <= data_tx_r + TX_W'(1);
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (lead_take && i_rdata_valid) lead_r <= i_rdata.data;
  end

  always_ff @(posedge i_clk) begin
    if (final_fire) begin
      element_r <= unpacked;
      element_chan_r <= '0;
      element_tx_r <= data_tx_r;
      element_last_r <= beat_final;
      element_doppler_r <= signed_bin(
          bin_of(head.dbin, data_index_r, i_dop_avg_en, i_log2_nd), i_log2_nd
      );
      element_row_r <= dop_row_of(data_index_r, i_dop_avg_en);
    end else if (element_valid_r) begin
      element_chan_r <= element_chan_r + RX_W'(1);
    end
  end

  assign queue_pop = ((data_state_r == DATA_IDLE) && !draining_r && (queue_count_r != '0) &&
                      i_bank_free[bank_r] && head.eof) ||
      ((data_state_r == DATA_CUBE) && element_end && element_last_r);

  // ==========================================================================
  // Grid start and channel tokens
  // ==========================================================================

  // Tokens are picked from the element and registered with their stored
  // exponent, then expanded to 16-bit mantissas in a second stage, which
  // keeps the expansion off the exponent RAM read path.
  logic                        pick_valid_r;
  logic                        pick_last_r;
  logic                        pick_skip_r;
  logic                        pick_bank_r;
  logic        [DOP_ROW_W-1:0] pick_row_r;
  logic signed [DOPPLER_W-1:0] pick_doppler_r;
  logic        [     TX_W-1:0] pick_tx_r;
  logic        [     RX_W-1:0] pick_rx_r;
  logic signed [ SAMPLE_W-1:0] pick_re_r;
  logic signed [ SAMPLE_W-1:0] pick_im_r;
  logic        [    EXP_W-1:0] pick_exp_r;
  logic        [ SPREAD_W-1:0] pick_spare_r;
  logic signed [    GAP_W-1:0] pick_gap_r;
  logic        [ SPREAD_W-1:0] spread;
  logic signed [    GAP_W-1:0] expanded_shift;

  assign exp_byte = {element_tx_r[0], element_chan_r};
  assign chan_exp = exp_rd_data[exp_byte*EXP_W+:EXP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_start      <= 1'b0;
      pick_valid_r <= 1'b0;
      o_tok_valid  <= 1'b0;
    end else begin
      o_start <= ((data_state_r == DATA_IDLE) && !draining_r && (queue_count_r != '0) &&
                  i_bank_free[bank_r]) && head.eof || (data_state_r == DATA_START);
      pick_valid_r <= element_valid_r || ((data_state_r == DATA_IDLE) && !draining_r &&
                                       (queue_count_r != '0) && i_bank_free[bank_r] && head.eof);
      o_tok_valid <= pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_start_bank   <= bank_r;
    o_start_det    <= head;
    o_start_xmax   <= xmax;
    pick_last_r    <= element_valid_r ? (element_end && element_last_r) : 1'b1;
    pick_skip_r    <= !element_valid_r;
    pick_bank_r    <= bank_r;
    pick_row_r     <= element_row_r;
    pick_doppler_r <= element_doppler_r;
    pick_tx_r      <= element_tx_r;
    pick_rx_r      <= element_chan_r;
    pick_re_r      <= element_r[element_chan_r*32+:SAMPLE_W];
    pick_im_r      <= element_r[element_chan_r*32+SAMPLE_W+:SAMPLE_W];
    pick_exp_r     <= chan_exp;
    pick_spare_r   <= data_spare_r;
    pick_gap_r     <= $signed({1'b0, xmax}) - $signed({1'b0, chan_exp});
  end

  // Expansion: shift = min(X, 16 - M), v16 = m << shift, X16 = X - shift
  assign spread = (pick_exp_r < EXP_W'(pick_spare_r)) ? SPREAD_W'(pick_exp_r) : pick_spare_r;
  assign expanded_shift = pick_gap_r + $signed({1'b0, spread});

  always_ff @(posedge i_clk) begin
    o_tok_last    <= pick_last_r;
    o_tok_skip    <= pick_skip_r;
    o_tok_bank    <= pick_bank_r;
    o_tok_row     <= pick_row_r;
    o_tok_doppler <= pick_doppler_r;
    o_tok_tx      <= pick_tx_r;
    o_tok_rx      <= pick_rx_r;
    o_tok_re      <= pick_re_r <<< spread;
    o_tok_im      <= pick_im_r <<< spread;
    o_tok_shift   <= SHIFT_W'(expanded_shift);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq
  ));
  a_held_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid |-> i_active);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'd2);
  a_no_read_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rdata_fire && i_rdata.last |-> outstanding_r != '0 || req_fire);
  a_shift_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_valid_r && !pick_skip_r |-> expanded_shift >= 0);
  a_rreq_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rreq_valid |-> (8'(o_rreq.addr[11:5]) + 8'(o_rreq.len)) < 8'd128);
  a_spread_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_valid_r |-> spread <= SPREAD_W'(PACK_W - 8));
`endif

endmodule
