// ============================================================================
// kr_afft_el.sv : elevation engine, power and peak search
// ============================================================================

module kr_afft_el
  import kr_pkg::*;
  import kr_afft_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_abort,
    input  logic [ LOG2_GRID_W-1:0] i_log2_naz,
    input  logic [ LOG2_GRID_W-1:0] i_log2_nel,
    output logic                    o_busy,
    // Transpose buffers from the azimuth engine
    input  logic [        NBUF-1:0] i_buf_done,
    input  det_t                    i_buf_det    [NBUF],
    input  logic [      EL_MAX-1:0] i_buf_rows   [NBUF],
    output logic [        NBUF-1:0] o_buf_release,
    output logic                    o_tp_rd_en,
    output logic [  BUF_ADDR_W-1:0] o_tp_rd_addr,
    input  logic [      CPLX_W-1:0] i_tp_rd_data,
    // Power buffers to the post stage
    output logic                    o_pw_wr_en,
    output logic [  BUF_ADDR_W-1:0] o_pw_wr_addr,
    output logic [CELL_POWER_W-1:0] o_pw_wr_data,
    output logic [        NBUF-1:0] o_pw_done,
    output det_t                    o_pw_det     [NBUF],
    output logic [        AZ_W-1:0] o_pw_az      [NBUF],
    output logic [        EL_W-1:0] o_pw_el      [NBUF],
    output logic [CELL_POWER_W-1:0] o_pw_peak    [NBUF],
    input  logic [        NBUF-1:0] i_pw_release
);

  localparam int LOG2_EL = EL_W;

  // ==========================================================================
  // Column reads
  // ==========================================================================

  logic                    active_r;
  logic                    reading_r;
  logic                    flush_r;
  logic                    read_buf_r;
  logic                    power_buf_r;
  logic        [ NBUF-1:0] pw_busy_r;
  logic        [ NBUF-1:0] pw_done_r;
  logic        [ AZ_W-1:0] col_r;
  logic        [ EL_W-1:0] row_r;
  logic                    start;
  logic                    start_eof;
  logic                    read_last;
  logic                    flush_end;
  logic                    finish;
  logic                    sdf_valid;
  logic                    sdf_last;
  logic signed [SMP_W-1:0] sdf_re;
  logic signed [SMP_W-1:0] sdf_im;

  assign start = !active_r && i_buf_done[read_buf_r] && !pw_busy_r[power_buf_r];
  assign start_eof = start && i_buf_det[read_buf_r].eof;
  assign read_last = reading_r && (row_r == EL_W'(((EL_W + 1)'(1) << i_log2_nel) - 1'b1)) &&
      (col_r == AZ_W'(((AZ_W + 1)'(1) << i_log2_naz) - 1'b1));
  assign flush_end = flush_r && sdf_valid && sdf_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      active_r    <= 1'b0;
      reading_r   <= 1'b0;
      flush_r     <= 1'b0;
      read_buf_r  <= 1'b0;
      power_buf_r <= 1'b0;
      pw_busy_r   <= '0;
      pw_done_r   <= '0;
    end else begin
      if (start) begin
        pw_busy_r[power_buf_r] <= 1'b1;
        if (start_eof) begin
          pw_done_r[power_buf_r] <= 1'b1;
          power_buf_r            <= !power_buf_r;
          read_buf_r             <= !read_buf_r;
        end else begin
          active_r  <= 1'b1;
          reading_r <= 1'b1;
        end
      end
      if (read_last) begin
        reading_r  <= 1'b0;
        flush_r    <= 1'b1;
        read_buf_r <= !read_buf_r;
      end
      if (flush_end) flush_r <= 1'b0;
      if (finish) begin
        active_r               <= 1'b0;
        pw_done_r[power_buf_r] <= 1'b1;
        power_buf_r            <= !power_buf_r;
      end
      for (int buffer = 0; buffer < NBUF; buffer++) begin
        if (i_pw_release[buffer]) begin
          pw_busy_r[buffer] <= 1'b0;
          pw_done_r[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!reading_r) begin
      col_r <= '0;
      row_r <= '0;
    end else if (row_r == EL_W'(((EL_W + 1)'(1) << i_log2_nel) - 1'b1)) begin
      row_r <= '0;
      col_r <= col_r + 1'b1;
    end else begin
      row_r <= row_r + 1'b1;
    end
  end

  assign o_buf_release = {NBUF{start_eof || read_last}} & {read_buf_r, !read_buf_r};
  assign o_tp_rd_en    = reading_r;
  assign o_tp_rd_addr  = {read_buf_r, row_r, col_r};

  // Unused rows were never written, so they read as zero here
  logic                    data_valid_r;
  logic                    data_last_r;
  logic                    data_used_r;
  logic                    feed_valid_r;
  logic                    feed_last_r;
  logic signed [SMP_W-1:0] feed_re_r;
  logic signed [SMP_W-1:0] feed_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_valid_r <= 1'b0;
      feed_valid_r <= 1'b0;
    end else begin
      data_valid_r <= reading_r;
      feed_valid_r <= data_valid_r;
    end
  end

  // RAM output registered before the transform, whose inactive stages would
  // otherwise pass it straight to the squares
  always_ff @(posedge i_clk) begin
    data_last_r <= read_last;
    data_used_r <= i_buf_rows[read_buf_r][row_r];
    feed_last_r <= data_last_r;
    feed_re_r   <= data_used_r ? i_tp_rd_data[SMP_W-1:0] : '0;
    feed_im_r   <= data_used_r ? i_tp_rd_data[CPLX_W-1:SMP_W] : '0;
  end

  kr_afft_sdf #(
      .LOG2_N_MAX(LOG2_EL),
      .USER_W    (1)
  ) u_sdf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(i_abort || flush_end),
      .i_en     (feed_valid_r || flush_r),
      .i_log2_n (i_log2_nel),
      .i_valid  (feed_valid_r),
      .i_user   (feed_last_r),
      .i_re     (feed_re_r),
      .i_im     (feed_im_r),
      .o_valid  (sdf_valid),
      .o_user   (sdf_last),
      .o_re     (sdf_re),
      .o_im     (sdf_im)
  );

  // ==========================================================================
  // Power
  // ==========================================================================

  logic                      out_valid_r;
  logic                      out_last_r;
  logic signed [  SMP_W-1:0] out_re_r;
  logic signed [  SMP_W-1:0] out_im_r;
  logic        [LOG2_EL-1:0] out_row_r;
  logic        [   AZ_W-1:0] out_col_r;
  logic        [LOG2_EL-1:0] reversed;

  // Transform output registered, which keeps the bypass of unused stages off
  // the square paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= sdf_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_last_r <= sdf_last;
    out_re_r   <= sdf_re;
    out_im_r   <= sdf_im;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || !active_r) begin
      out_row_r <= '0;
      out_col_r <= '0;
    end else if (out_valid_r) begin
      if (out_row_r == LOG2_EL'(((LOG2_EL + 1)'(1) << i_log2_nel) - 1'b1)) begin
        out_row_r <= '0;
        out_col_r <= out_col_r + 1'b1;
      end else begin
        out_row_r <= out_row_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < LOG2_EL; bit_index++) begin
      reversed[bit_index] = out_row_r[LOG2_EL-1-bit_index];
    end
  end

  // Each square is taken from the upper half h (signed) and the lower half l
  // (unsigned) of the sample as h^2 2^18 + h l 2^10 + l^2. The three products
  // are 9 bits by 9, and h^2 and l^2 do not overlap, so one add of the upper
  // 26 bits completes the square. The sum of the squares is split at bit 18.
  localparam int POWER_STAGES = 4;
  localparam int SPLIT = HALF_W / 2;
  localparam int CROSS_SHIFT = SPLIT + 1;
  localparam int UPPER_W = CELL_POWER_W - CROSS_SHIFT;

  logic        [       POWER_STAGES-1:0] power_valid_r;
  logic        [       POWER_STAGES-1:0] power_last_r;
  logic        [               AZ_W-1:0] power_col_r     [POWER_STAGES];
  logic        [               EL_W-1:0] power_row_r     [POWER_STAGES];
  logic signed [              SPLIT-1:0] re_high;
  logic signed [              SPLIT-1:0] im_high;
  logic        [              SPLIT-1:0] re_low;
  logic        [              SPLIT-1:0] im_low;
  logic        [             HALF_W-1:0] part_re_hi_r;
  logic        [             HALF_W-1:0] part_im_hi_r;
  logic        [             HALF_W-1:0] part_re_lo_r;
  logic        [             HALF_W-1:0] part_im_lo_r;
  logic signed [             HALF_W-1:0] part_re_cross_r;
  logic signed [             HALF_W-1:0] part_im_cross_r;
  logic        [       CELL_POWER_W-1:0] square_re_r;
  logic        [       CELL_POWER_W-1:0] square_im_r;
  logic        [               HALF_W:0] low_sum_r;
  logic        [CELL_POWER_W-HALF_W-1:0] high_re_r;
  logic        [CELL_POWER_W-HALF_W-1:0] high_im_r;
  logic        [       CELL_POWER_W-1:0] power_r;

  assign re_high = out_re_r[HALF_W-1:SPLIT];
  assign im_high = out_im_r[HALF_W-1:SPLIT];
  assign re_low  = out_re_r[SPLIT-1:0];
  assign im_low  = out_im_r[SPLIT-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      power_valid_r <= '0;
    end else begin
      power_valid_r <= {power_valid_r[POWER_STAGES-2:0], out_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    power_last_r   <= {power_last_r[POWER_STAGES-2:0], out_valid_r && out_last_r};
    power_col_r[0] <= out_col_r;
    power_row_r[0] <= reversed >> (LOG2_GRID_W'(LOG2_EL) - i_log2_nel);
    for (int stage = 1; stage < POWER_STAGES; stage++) begin
      power_col_r[stage] <= power_col_r[stage-1];
      power_row_r[stage] <= power_row_r[stage-1];
    end
    part_re_hi_r <= HALF_W'(re_high * re_high);
    part_im_hi_r <= HALF_W'(im_high * im_high);
    part_re_lo_r <= HALF_W'(re_low * re_low);
    part_im_lo_r <= HALF_W'(im_low * im_low);
    part_re_cross_r <= re_high * $signed({1'b0, re_low});
    part_im_cross_r <= im_high * $signed({1'b0, im_low});
    square_re_r <= {
      {part_re_hi_r, part_re_lo_r[HALF_W-1:CROSS_SHIFT]} + UPPER_W'(part_re_cross_r),
      part_re_lo_r[CROSS_SHIFT-1:0]
    };
    square_im_r <= {
      {part_im_hi_r, part_im_lo_r[HALF_W-1:CROSS_SHIFT]} + UPPER_W'(part_im_cross_r),
      part_im_lo_r[CROSS_SHIFT-1:0]
    };
    low_sum_r <= {1'b0, square_re_r[HALF_W-1:0]} + {1'b0, square_im_r[HALF_W-1:0]};
    high_re_r <= square_re_r[CELL_POWER_W-1:HALF_W];
    high_im_r <= square_im_r[CELL_POWER_W-1:HALF_W];
    power_r <= {
      high_re_r + high_im_r + (CELL_POWER_W - HALF_W)'(low_sum_r[HALF_W]), low_sum_r[HALF_W-1:0]
    };
  end

  // ==========================================================================
  // Peak search and power buffer writes
  // ==========================================================================

  // Power compare as two 18-bit halves
  function automatic logic greater(input logic [CELL_POWER_W-1:0] a,
                                   input logic [CELL_POWER_W-1:0] b);
    logic high_gt;
    logic high_eq;
    high_gt = a[CELL_POWER_W-1:HALF_W] > b[CELL_POWER_W-1:HALF_W];
    high_eq = a[CELL_POWER_W-1:HALF_W] == b[CELL_POWER_W-1:HALF_W];
    return high_gt || (high_eq && (a[HALF_W-1:0] > b[HALF_W-1:0]));
  endfunction

  logic [CELL_POWER_W-1:0] peak_r;
  logic [        AZ_W-1:0] peak_col_r;
  logic [        EL_W-1:0] peak_row_r;
  logic                    take_peak;

  assign take_peak = greater(
      power_r, peak_r
  ) || ((power_r == peak_r) && (power_col_r[POWER_STAGES-1] == peak_col_r) &&
        (power_row_r[POWER_STAGES-1] < peak_row_r));

  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      peak_r     <= '0;
      peak_col_r <= '0;
      peak_row_r <= '0;
    end else if (power_valid_r[POWER_STAGES-1] && take_peak) begin
      peak_r     <= power_r;
      peak_col_r <= power_col_r[POWER_STAGES-1];
      peak_row_r <= power_row_r[POWER_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      finish <= 1'b0;
    end else begin
      finish <= power_valid_r[POWER_STAGES-1] && power_last_r[POWER_STAGES-1];
    end
  end

  // The write is registered so that the power register drives the peak
  // compare alone and not every bank of the buffer. The post stage reads a
  // buffer at least three cycles after its last write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_pw_wr_en <= 1'b0;
    end else begin
      o_pw_wr_en <= power_valid_r[POWER_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (power_valid_r[POWER_STAGES-1]) begin
      o_pw_wr_addr <= {power_buf_r, power_col_r[POWER_STAGES-1], power_row_r[POWER_STAGES-1]};
      o_pw_wr_data <= power_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) o_pw_det[power_buf_r] <= i_buf_det[read_buf_r];
    if (finish) begin
      o_pw_az[power_buf_r]   <= peak_col_r;
      o_pw_el[power_buf_r]   <= peak_row_r;
      o_pw_peak[power_buf_r] <= peak_r;
    end
  end

  assign o_pw_done = pw_done_r;
  assign o_busy    = active_r || (pw_busy_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !pw_busy_r[power_buf_r]);
  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r |-> i_buf_done[read_buf_r]);
  a_flush_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !reading_r);
`endif

endmodule
