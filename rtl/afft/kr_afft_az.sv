// ============================================================================
// kr_afft_az.sv : azimuth engine and transpose buffer writes
// ============================================================================

module kr_afft_az
  import kr_pkg::*;
  import kr_afft_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_abort,
    input  logic                        i_active,
    input  logic      [LOG2_GRID_W-1:0] i_log2_naz,
    output logic                        o_busy,
    // Snapshot from kr_snap
    input  logic                        i_grid_valid,
    output logic                        o_grid_ready,
    input  grid_smp_t                   i_grid,
    // Transpose buffer writes
    output logic                        o_tp_wr_en,
    output logic      [ BUF_ADDR_W-1:0] o_tp_wr_addr,
    output logic      [     CPLX_W-1:0] o_tp_wr_data,
    // Buffer handover to the elevation engine
    output logic      [       NBUF-1:0] o_buf_done,
    output det_t                        o_buf_det    [NBUF],
    output logic      [     EL_MAX-1:0] o_buf_rows   [NBUF],
    input  logic      [       NBUF-1:0] i_buf_release
);

  localparam int LOG2_AZ = AZ_W;
  localparam int COUNT_W = BUF_ADDR_W;

  typedef struct packed {
    logic            buffer;
    logic [EL_W-1:0] row;
  } user_t;

  localparam int USER_W = $bits(user_t);

  // ==========================================================================
  // Input and buffer allocation
  // ==========================================================================

  logic                      write_buf_r;
  logic                      in_det_r;
  logic                      has_rows_r;
  logic                      flush_r;
  logic                      flush_buf_r;
  logic                      flush_done_r;
  logic                      done_buf_r;
  logic        [COUNT_W-1:0] fed_r;
  logic        [COUNT_W-1:0] written_r;
  logic        [   NBUF-1:0] busy_r;
  logic        [   NBUF-1:0] done_r;
  logic                      fire;
  logic                      unused_grid;
  logic                      data_item;
  logic                      flush_end;
  logic                      sdf_valid;
  user_t                     sdf_user;
  user_t                     in_user;
  logic signed [  SMP_W-1:0] sdf_re;
  logic signed [  SMP_W-1:0] sdf_im;

  assign o_grid_ready = i_active && !flush_r && (in_det_r || !busy_r[write_buf_r]);
  assign fire         = i_grid_valid && o_grid_ready;
  assign data_item    = fire && !i_grid.zero_row;
  assign flush_end    = flush_r && ((written_r + COUNT_W'(sdf_valid)) == fed_r);
  assign in_user      = '{buffer: write_buf_r, row: i_grid.el};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      write_buf_r  <= 1'b0;
      in_det_r     <= 1'b0;
      has_rows_r   <= 1'b0;
      flush_r      <= 1'b0;
      flush_done_r <= 1'b0;
      busy_r       <= '0;
      done_r       <= '0;
    end else begin
      flush_done_r <= flush_end;
      if (fire) begin
        if (!in_det_r) busy_r[write_buf_r] <= 1'b1;
        if (i_grid.eod) begin
          in_det_r    <= 1'b0;
          has_rows_r  <= 1'b0;
          write_buf_r <= !write_buf_r;
          if (data_item || has_rows_r) begin
            flush_r     <= 1'b1;
            flush_buf_r <= write_buf_r;
          end else begin
            done_r[write_buf_r] <= 1'b1;
          end
        end else begin
          in_det_r <= 1'b1;
          if (data_item) has_rows_r <= 1'b1;
        end
      end
      if (flush_end) flush_r <= 1'b0;
      if (flush_done_r) done_r[done_buf_r] <= 1'b1;
      for (int buffer = 0; buffer < NBUF; buffer++) begin
        if (i_buf_release[buffer]) begin
          busy_r[buffer] <= 1'b0;
          done_r[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    done_buf_r <= flush_buf_r;
  end

  always_ff @(posedge i_clk) begin
    if (fire && !in_det_r) begin
      o_buf_det[write_buf_r]  <= i_grid.det;
      o_buf_rows[write_buf_r] <= '0;
    end
    if (data_item) o_buf_rows[write_buf_r][i_grid.el] <= 1'b1;
  end

  // The exponent and the Doppler neighbours do not enter the transform
  assign unused_grid = ^{i_grid.exp, i_grid.lo_re, i_grid.lo_im, i_grid.hi_re, i_grid.hi_im};
  assign o_buf_done  = done_r;
  assign o_busy      = in_det_r || flush_r || (busy_r != '0);

  // ==========================================================================
  // Row transform
  // ==========================================================================

  // Samples fed and written since the last restart close the flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || flush_end) begin
      fed_r     <= '0;
      written_r <= '0;
    end else begin
      fed_r     <= fed_r + COUNT_W'(data_item);
      written_r <= written_r + 12'(sdf_valid);
    end
  end

  // After the last row the transform is fed zeros until that row is out,
  // then restarted so the next detection begins on a block boundary.
  kr_afft_sdf #(
      .LOG2_N_MAX(LOG2_AZ),
      .USER_W    (USER_W)
  ) u_sdf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(i_abort || flush_end),
      .i_en     (data_item || flush_r),
      .i_log2_n (i_log2_naz),
      .i_valid  (data_item),
      .i_user   (in_user),
      .i_re     (i_grid.re),
      .i_im     (i_grid.im),
      .o_valid  (sdf_valid),
      .o_user   (sdf_user),
      .o_re     (sdf_re),
      .o_im     (sdf_im)
  );

  // ==========================================================================
  // Transpose writes
  // ==========================================================================

  logic [LOG2_AZ-1:0] out_count_r;
  logic [LOG2_AZ-1:0] reversed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || flush_end) begin
      out_count_r <= '0;
    end else if (sdf_valid) begin
      out_count_r <= (out_count_r + 1'b1) & LOG2_AZ'(((LOG2_AZ + 1)'(1) << i_log2_naz) - 1'b1);
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < LOG2_AZ; bit_index++) begin
      reversed[bit_index] = out_count_r[LOG2_AZ-1-bit_index];
    end
  end

  // The write is registered because its address and data fan out to every
  // bank of the buffer. The buffer is handed over one cycle after the flush
  // ends, so the last row is written before it can be read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_tp_wr_en <= 1'b0;
    end else begin
      o_tp_wr_en <= sdf_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sdf_valid) begin
      o_tp_wr_addr <= {
        sdf_user.buffer, sdf_user.row, reversed >> (LOG2_GRID_W'(LOG2_AZ) - i_log2_naz)
      };
      o_tp_wr_data <= {sdf_im, sdf_re};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [AZ_W-1:0] in_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      in_col_r <= '0;
    end else if (data_item) begin
      in_col_r <= i_grid.eor ? '0 : in_col_r + 1'b1;
    end
  end

  a_grid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_item |-> (i_grid.az == in_col_r));
  a_row_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_item && i_grid.eor |-> (i_grid.az == AZ_W'(((AZ_W + 1)'(1) << i_log2_naz) - 1'b1)));
  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_release[0] |-> done_r[0]);
  a_no_write_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sdf_valid |-> busy_r[sdf_user.buffer]);
  a_no_write_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tp_wr_en |-> busy_r[o_tp_wr_addr[BUF_ADDR_W-1]] && !done_r[o_tp_wr_addr[BUF_ADDR_W-1]]);
`endif

endmodule
