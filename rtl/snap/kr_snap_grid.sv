// ============================================================================
// kr_snap_grid.sv : virtual-grid accumulation banks and output stream
// ============================================================================

module kr_snap_grid
  import kr_pkg::*;
  import kr_snap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_abort,
    output logic                          o_clearing,
    // Frame configuration
    input  logic        [LOG2_GRID_W-1:0] i_log2_naz,
    input  logic        [LOG2_GRID_W-1:0] i_log2_nel,
    // Detection start from the gather
    output logic        [      BANKS-1:0] o_bank_free,
    input  logic                          i_start,
    input  logic                          i_start_bank,
    input  det_t                          i_start_det,
    input  logic        [      EXP_W-1:0] i_start_xmax,
    // Contributions from the channel pipeline
    input  logic                          i_valid,
    input  logic                          i_last,
    input  logic                          i_skip,
    input  logic                          i_bank,
    input  logic        [  DOP_ROW_W-1:0] i_row,
    input  logic        [       EL_W-1:0] i_el,
    input  logic        [       AZ_W-1:0] i_az,
    input  logic signed [     CHAN_W-1:0] i_re,
    input  logic signed [     CHAN_W-1:0] i_im,
    // Grid stream
    output logic                          o_grid_valid,
    input  logic                          i_grid_ready,
    output grid_smp_t                     o_grid
);

  localparam int CELL_W = 27;
  localparam int CELLS = AZ_MAX * EL_MAX;
  localparam int CELL_ADDR_W = $clog2(CELLS);
  localparam int NEIGHBOUR_CELLS = REF_ELEM_MAX * EL_MAX;
  localparam int NEIGHBOUR_AZ_W = $clog2(REF_ELEM_MAX);
  localparam int GRID_W = 18;
  localparam int OUT_BITS = 17;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  // ==========================================================================
  // Bank state
  // ==========================================================================

  logic [       BANKS-1:0] busy_r;
  logic [       BANKS-1:0] full_r;
  det_t                    det_r        [2];
  logic [       EXP_W-1:0] xmax_r       [2];
  logic [      EL_MAX-1:0] rows_r       [2];
  logic [ CELL_BITS_W-1:0] bits_r       [2];
  logic                    clearing_r;
  logic [ CELL_ADDR_W-1:0] clear_addr_r;

  // RAM ports per bank and Doppler row. The neighbour rows drop the azimuth
  // bits above 31.
  logic [DOP_ROWS_AVG-1:0] ram_wr_en    [2];
  logic [ CELL_ADDR_W-1:0] ram_wr_addr  [2] [DOP_ROWS_AVG];
  logic [    2*CELL_W-1:0] ram_wr_data  [2] [DOP_ROWS_AVG];
  logic [DOP_ROWS_AVG-1:0] ram_rd_en    [2];
  logic [ CELL_ADDR_W-1:0] ram_rd_addr  [2] [DOP_ROWS_AVG];
  logic [    2*CELL_W-1:0] ram_rd_data  [2] [DOP_ROWS_AVG];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    kr_ram_1r1w #(
        .DEPTH(CELLS),
        .WIDTH(2 * CELL_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_wr_en[bank][DOP_ROW_CENTRE]),
        .i_wr_addr(ram_wr_addr[bank][DOP_ROW_CENTRE]),
        .i_wr_data(ram_wr_data[bank][DOP_ROW_CENTRE]),
        .i_rd_en  (ram_rd_en[bank][DOP_ROW_CENTRE]),
        .i_rd_addr(ram_rd_addr[bank][DOP_ROW_CENTRE]),
        .o_rd_data(ram_rd_data[bank][DOP_ROW_CENTRE])
    );

    for (genvar row = DOP_ROW_LOW; row <= DOP_ROW_HIGH; row++) begin : g_neighbour
      localparam int NEIGHBOUR_ADDR_W = $clog2(NEIGHBOUR_CELLS);

      logic [NEIGHBOUR_ADDR_W-1:0] wr_cell;
      logic [NEIGHBOUR_ADDR_W-1:0] rd_cell;

      assign wr_cell = {
        ram_wr_addr[bank][row][CELL_ADDR_W-1-:4], ram_wr_addr[bank][row][NEIGHBOUR_AZ_W-1:0]
      };
      assign rd_cell = {
        ram_rd_addr[bank][row][CELL_ADDR_W-1-:4], ram_rd_addr[bank][row][NEIGHBOUR_AZ_W-1:0]
      };

      kr_ram_1r1w #(
          .DEPTH(NEIGHBOUR_CELLS),
          .WIDTH(2 * CELL_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (ram_wr_en[bank][row]),
          .i_wr_addr(wr_cell),
          .i_wr_data(ram_wr_data[bank][row]),
          .i_rd_en  (ram_rd_en[bank][row]),
          .i_rd_addr(rd_cell),
          .o_rd_data(ram_rd_data[bank][row])
      );
    end
  end

  assign o_clearing  = clearing_r;
  assign o_bank_free = clearing_r ? '0 : ~busy_r;

  // Clear after reset and abort, so no cell relies on RAM contents
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == CELL_ADDR_W'(CELLS - 1)) clearing_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Accumulation
  // ==========================================================================

  logic                          read_valid_r;
  logic                          read_last_r;
  logic                          read_skip_r;
  logic                          read_bank_r;
  logic        [  DOP_ROW_W-1:0] read_row_r;
  logic        [CELL_ADDR_W-1:0] read_addr_r;
  logic signed [     CHAN_W-1:0] read_re_r;
  logic signed [     CHAN_W-1:0] read_im_r;
  logic        [   2*CELL_W-1:0] read_cell_r;
  logic                          acc_valid_r;
  logic                          acc_last_r;
  logic                          acc_skip_r;
  logic                          acc_bank_r;
  logic        [  DOP_ROW_W-1:0] acc_row_r;
  logic        [CELL_ADDR_W-1:0] acc_addr_r;
  logic signed [     CHAN_W-1:0] acc_re_r;
  logic signed [     CHAN_W-1:0] acc_im_r;
  logic                          prev_valid_r;
  logic                          prev_bank_r;
  logic        [  DOP_ROW_W-1:0] prev_row_r;
  logic        [CELL_ADDR_W-1:0] prev_addr_r;
  logic        [   2*CELL_W-1:0] prev_data_r;
  logic                          late_valid_r;
  logic                          late_bank_r;
  logic        [  DOP_ROW_W-1:0] late_row_r;
  logic        [CELL_ADDR_W-1:0] late_addr_r;
  logic        [   2*CELL_W-1:0] late_data_r;
  logic                          read_hit;
  logic                          late_hit;
  logic                          acc_hit_r;
  logic        [   2*CELL_W-1:0] old_cell;
  logic signed [     CELL_W-1:0] sum_re;
  logic signed [     CELL_W-1:0] sum_im;
  logic                          acc_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_valid_r <= 1'b0;
      acc_valid_r  <= 1'b0;
      prev_valid_r <= 1'b0;
      late_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_valid;
      acc_valid_r  <= read_valid_r;
      prev_valid_r <= acc_write;
      late_valid_r <= prev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_last_r <= i_last;
    read_skip_r <= i_skip;
    read_bank_r <= i_bank;
    read_row_r  <= i_row;
    read_addr_r <= {i_el, i_az};
    read_re_r   <= i_re;
    read_im_r   <= i_im;
    acc_last_r  <= read_last_r;
    acc_skip_r  <= read_skip_r;
    acc_bank_r  <= read_bank_r;
    acc_row_r   <= read_row_r;
    acc_addr_r  <= read_addr_r;
    acc_re_r    <= read_re_r;
    acc_im_r    <= read_im_r;
    prev_bank_r <= acc_bank_r;
    prev_row_r  <= acc_row_r;
    prev_addr_r <= acc_addr_r;
    prev_data_r <= {sum_im, sum_re};
    late_bank_r <= prev_bank_r;
    late_row_r  <= prev_row_r;
    late_addr_r <= prev_addr_r;
    late_data_r <= prev_data_r;
  end

  // The sum is written to the RAM from the prev registers, a cycle after the
  // add, because it fans out to every accumulator macro. A read therefore
  // misses the three sums before it. The newest is forwarded at the add, and
  // the two older ones are merged into the read register, newer first.
  assign read_hit = prev_valid_r && (prev_bank_r == read_bank_r) && (prev_row_r == read_row_r) &&
      (prev_addr_r == read_addr_r);
  assign late_hit = late_valid_r && (late_bank_r == read_bank_r) && (late_row_r == read_row_r) &&
      (late_addr_r == read_addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      acc_hit_r <= 1'b0;
    end else begin
      acc_hit_r <= acc_write && (acc_bank_r == read_bank_r) && (acc_row_r == read_row_r) &&
          (acc_addr_r == read_addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_hit) begin
      read_cell_r <= prev_data_r;
    end else if (late_hit) begin
      read_cell_r <= late_data_r;
    end else begin
      read_cell_r <= ram_rd_data[read_bank_r][read_row_r];
    end
  end

  assign old_cell = acc_hit_r ? prev_data_r : read_cell_r;
  assign sum_re = $signed(old_cell[CELL_W-1:0]) + CELL_W'(acc_re_r);
  assign sum_im = $signed(old_cell[2*CELL_W-1:CELL_W]) + CELL_W'(acc_im_r);
  assign acc_write = acc_valid_r && !acc_skip_r;

  // Bit count of the written values
  function automatic logic [CELL_BITS_W-1:0] bits_needed(input logic signed [CELL_W-1:0] value);
    logic [CELL_W-1:0] magnitude;
    logic [CELL_BITS_W-1:0] count;
    magnitude = value[CELL_W-1] ? ~value : value;
    count = CELL_BITS_W'(1);
    for (int bit_index = 0; bit_index < CELL_W - 1; bit_index++) begin
      if (magnitude[bit_index]) count = CELL_BITS_W'(bit_index + 2);
    end
    return count;
  endfunction

  logic                          stat_valid_r;
  logic                          stat_last_r;
  logic                          stat_write_r;
  logic                          stat_bank_r;
  logic signed [     CELL_W-1:0] stat_re_r;
  logic signed [     CELL_W-1:0] stat_im_r;
  logic        [CELL_BITS_W-1:0] stat_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= acc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stat_last_r  <= acc_last_r;
    stat_write_r <= acc_write;
    stat_bank_r  <= acc_bank_r;
    stat_re_r    <= sum_re;
    stat_im_r    <= sum_im;
  end

  assign stat_bits = (bits_needed(
      stat_re_r
  ) > bits_needed(
      stat_im_r
  )) ? bits_needed(
      stat_re_r
  ) : bits_needed(
      stat_im_r
  );

  // ==========================================================================
  // Stream out
  // ==========================================================================

  logic                           stream_r;
  logic                           stream_bank_r;
  logic        [        EL_W-1:0] row_r;
  logic        [        AZ_W-1:0] col_r;
  logic        [ OUT_SHIFT_W-1:0] shift_r;
  logic                           issue;
  logic                           issue_read;
  logic                           issue_neighbour;
  logic                           issue_row_end;
  logic                           issue_end;
  logic        [FIFO_COUNT_W-1:0] fifo_count;
  logic                           fifo_ready;
  logic                           pipe1_valid_r;
  logic                           pipe2_valid_r;
  grid_smp_t                      pipe1_r;
  grid_smp_t                      pipe2_r;
  logic                           pipe1_read_r;
  logic                           pipe1_neighbour_r;
  logic                           pipe1_bank_r;
  logic        [ OUT_SHIFT_W-1:0] pipe1_shift_r;
  logic signed [      CELL_W-1:0] floor_re_r        [DOP_ROWS_AVG];
  logic signed [      CELL_W-1:0] floor_im_r        [DOP_ROWS_AVG];
  logic                           up_re_r           [DOP_ROWS_AVG];
  logic                           up_im_r           [DOP_ROWS_AVG];
  det_t                           stream_det;
  logic        [    2*CELL_W-1:0] read_cell         [DOP_ROWS_AVG];
  grid_smp_t                      fifo_in;

  assign stream_det = det_r[stream_bank_r];
  assign issue = stream_r &&
      ((32'(fifo_count) + 32'(pipe1_valid_r) + 32'(pipe2_valid_r)) < FIFO_DEPTH);
  assign issue_read = issue && !stream_det.eof && rows_r[stream_bank_r][row_r];
  assign issue_neighbour = issue_read && (col_r[6:NEIGHBOUR_AZ_W] == '0);
  assign issue_row_end = stream_det.eof || !rows_r[stream_bank_r][row_r] ||
      (col_r == AZ_W'(((AZ_W + 1)'(1) << i_log2_naz) - (AZ_W + 1)'(1)));
  assign issue_end = stream_det.eof ||
      (issue_row_end && (row_r == EL_W'(((EL_W + 1)'(1) << i_log2_nel) - (EL_W + 1)'(1))));

  // Bank handover and row walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r        <= '0;
      full_r        <= '0;
      stream_r      <= 1'b0;
      stream_bank_r <= 1'b0;
    end else begin
      if (i_start) busy_r[i_start_bank] <= 1'b1;
      if (stat_valid_r && stat_last_r) full_r[stat_bank_r] <= 1'b1;
      if (!stream_r && full_r[stream_bank_r]) begin
        stream_r <= 1'b1;
      end else if (issue && issue_end) begin
        stream_r              <= 1'b0;
        busy_r[stream_bank_r] <= 1'b0;
        full_r[stream_bank_r] <= 1'b0;
        stream_bank_r         <= !stream_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stream_r) begin
      row_r <= '0;
      col_r <= '0;
      shift_r <= (bits_r[stream_bank_r] > CELL_BITS_W'(OUT_BITS)) ?
          OUT_SHIFT_W'(bits_r[stream_bank_r] - CELL_BITS_W'(OUT_BITS)) : '0;
    end else if (issue) begin
      if (issue_row_end) begin
        row_r <= row_r + EL_W'(1);
        col_r <= '0;
      end else begin
        col_r <= col_r + AZ_W'(1);
      end
    end
  end

  // Per-bank detection data
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      det_r[i_start_bank]  <= i_start_det;
      xmax_r[i_start_bank] <= i_start_xmax;
      rows_r[i_start_bank] <= '0;
      bits_r[i_start_bank] <= '0;
    end
    if (acc_write && (acc_row_r == DOP_ROW_W'(DOP_ROW_CENTRE))) begin
      rows_r[acc_bank_r][acc_addr_r[CELL_ADDR_W-1-:4]] <= 1'b1;
    end
    if (stat_valid_r && stat_write_r && (stat_bits > bits_r[stat_bank_r])) begin
      bits_r[stat_bank_r] <= stat_bits;
    end
  end

  // RAM port selection. The stream reads and clears the neighbour cells of
  // azimuth 0 to 31 only, because higher columns alias them.
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < DOP_ROWS_AVG; row++) begin
        ram_rd_en[bank][row]   = 1'b0;
        ram_rd_addr[bank][row] = {i_el, i_az};
        ram_wr_en[bank][row]   = 1'b0;
        ram_wr_addr[bank][row] = prev_addr_r;
        ram_wr_data[bank][row] = prev_data_r;
        if (clearing_r) begin
          ram_wr_en[bank][row]   = 1'b1;
          ram_wr_addr[bank][row] = clear_addr_r;
          ram_wr_data[bank][row] = '0;
        end else if (stream_r && (stream_bank_r == 1'(bank))) begin
          ram_rd_en[bank][row]   = (row == DOP_ROW_CENTRE) ? issue_read : issue_neighbour;
          ram_rd_addr[bank][row] = {row_r, col_r};
          ram_wr_en[bank][row]   = (row == DOP_ROW_CENTRE) ? issue_read : issue_neighbour;
          ram_wr_addr[bank][row] = {row_r, col_r};
          ram_wr_data[bank][row] = '0;
        end else begin
          ram_rd_en[bank][row] = i_valid && !i_skip && (i_bank == 1'(bank)) &&
              (i_row == DOP_ROW_W'(row));
          ram_wr_en[bank][row] = prev_valid_r && (prev_bank_r == 1'(bank)) &&
              (prev_row_r == DOP_ROW_W'(row));
        end
      end
    end
  end

  // Output pipe: read, round, then into the FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pipe1_valid_r <= 1'b0;
      pipe2_valid_r <= 1'b0;
    end else begin
      pipe1_valid_r <= issue;
      pipe2_valid_r <= pipe1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pipe1_r           <= '0;
    pipe1_r.az        <= issue_read ? col_r : '0;
    pipe1_r.el        <= stream_det.eof ? '0 : row_r;
    pipe1_r.zero_row  <= !issue_read;
    pipe1_r.eor       <= issue_row_end;
    pipe1_r.eod       <= issue_end;
    pipe1_r.exp       <= stream_det.eof ? 6'd0 : 6'(xmax_r[stream_bank_r]) + 6'(shift_r);
    pipe1_r.det       <= stream_det;
    pipe1_read_r      <= issue_read;
    pipe1_neighbour_r <= issue_neighbour;
    pipe1_bank_r      <= stream_bank_r;
    pipe1_shift_r     <= shift_r;
  end

  function automatic logic round_bit(input logic [CELL_W-1:0] value,
                                     input logic [OUT_SHIFT_W-1:0] shift);
    logic [CELL_W-1:0] below_half;
    logic [4:0] position;
    if (shift == '0) return 1'b0;
    position   = 5'(shift) - 5'd1;
    below_half = value & ((CELL_W'(1) << position) - CELL_W'(1));
    return value[position] && ((below_half != '0) || value[position+5'd1]);
  endfunction

  always_comb begin
    read_cell[DOP_ROW_CENTRE] = pipe1_read_r ? ram_rd_data[pipe1_bank_r][DOP_ROW_CENTRE] : '0;
    for (int row = DOP_ROW_LOW; row <= DOP_ROW_HIGH; row++) begin
      read_cell[row] = pipe1_neighbour_r ? ram_rd_data[pipe1_bank_r][row] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    pipe2_r <= pipe1_r;
    for (int row = 0; row < DOP_ROWS_AVG; row++) begin
      floor_re_r[row] <= $signed(read_cell[row][CELL_W-1:0]) >>> pipe1_shift_r;
      floor_im_r[row] <= $signed(read_cell[row][2*CELL_W-1:CELL_W]) >>> pipe1_shift_r;
      up_re_r[row]    <= round_bit(read_cell[row][CELL_W-1:0], pipe1_shift_r);
      up_im_r[row]    <= round_bit(read_cell[row][2*CELL_W-1:CELL_W], pipe1_shift_r);
    end
  end

  // Rounded rows into the item
  always_comb begin
    fifo_in       = pipe2_r;
    fifo_in.re    = GRID_W'(floor_re_r[DOP_ROW_CENTRE] + CELL_W'(up_re_r[DOP_ROW_CENTRE]));
    fifo_in.im    = GRID_W'(floor_im_r[DOP_ROW_CENTRE] + CELL_W'(up_im_r[DOP_ROW_CENTRE]));
    fifo_in.lo_re = GRID_W'(floor_re_r[DOP_ROW_LOW] + CELL_W'(up_re_r[DOP_ROW_LOW]));
    fifo_in.lo_im = GRID_W'(floor_im_r[DOP_ROW_LOW] + CELL_W'(up_im_r[DOP_ROW_LOW]));
    fifo_in.hi_re = GRID_W'(floor_re_r[DOP_ROW_HIGH] + CELL_W'(up_re_r[DOP_ROW_HIGH]));
    fifo_in.hi_im = GRID_W'(floor_im_r[DOP_ROW_HIGH] + CELL_W'(up_im_r[DOP_ROW_HIGH]));
  end

  kr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(grid_smp_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_abort),
      .i_valid(pipe2_valid_r),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(o_grid_valid),
      .i_ready(i_grid_ready),
      .o_data (o_grid),
      .o_count(fifo_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe2_valid_r |-> fifo_ready);
  // An abort clears the output FIFO in step with kr_afft, so a refused sample
  // is dropped then rather than held
  a_grid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_valid && !i_grid_ready && !i_abort |=> o_grid_valid && $stable(
      o_grid
  ));
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r[i_start_bank]);
  a_write_not_streamed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prev_valid_r |-> !(stream_r && (stream_bank_r == prev_bank_r)));
  a_acc_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   acc_valid_r |-> acc_hit_r == (prev_valid_r && (prev_bank_r == acc_bank_r) &&
                   (prev_row_r == acc_row_r) && (prev_addr_r == acc_addr_r)));
  a_neighbour_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   acc_write && (acc_row_r != DOP_ROW_W'(DOP_ROW_CENTRE)) |->
                   (acc_row_r <= DOP_ROW_W'(DOP_ROW_HIGH)) &&
                   (acc_addr_r[6:NEIGHBOUR_AZ_W] == '0));
  a_no_stream_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !stream_r);
`endif

endmodule
