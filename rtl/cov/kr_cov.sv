// ============================================================================
// kr_cov.sv : smoothed forward-backward covariance in the real basis
// ============================================================================

module kr_cov
  import kr_pkg::*;
#(
    parameter int LOG2_NAZ_W = $clog2($clog2(AZ_MAX) + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic        [LOG2_NAZ_W-1:0] i_log2_naz,
    input  logic                         i_dop_avg,
    output logic                         o_idle,
    // Refinement request
    input  logic                         i_ref_valid,
    output logic                         o_ref_ready,
    input  refine_smp_t                  i_ref,
    // Matrix to the solver
    output logic                         o_mat_valid,
    input  logic                         i_mat_ready,
    output jac_in_t                      o_mat
);

  localparam int M_MAX = REF_ELEM_MAX;
  localparam int D_MAX = DOP_ROWS_AVG;
  localparam int L_MAX = 16;
  localparam int L_MIN = 8;
  localparam int SMP_W = 18;
  localparam int SUM_W = SMP_W + 1;
  localparam int ELEM_W = 2 * SMP_W;
  localparam int ELEM_DEPTH = D_MAX * M_MAX;
  localparam int ELEM_ADDR_W = $clog2(ELEM_DEPTH);
  localparam int ACC_W = 48;
  localparam int NMAC = 4;
  localparam int UNIT_W = $clog2(NMAC);
  localparam int TRI_MAX = L_MAX * (L_MAX + 1) / 2;
  localparam int TRI_W = $clog2(TRI_MAX);
  localparam int ACC_DEPTH = TRI_MAX / NMAC;
  localparam int WORD_W = $clog2(ACC_DEPTH);
  localparam int IDX_W = $clog2(M_MAX);
  localparam int L_IDX_W = $clog2(L_MAX);
  localparam int L_MIN_IDX_W = $clog2(L_MIN);
  localparam int DRAIN_CYCLES = 8;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int BEATS = L_MAX * L_MAX;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int TAG_W = $bits(o_mat.tag);
  localparam int STATE_W = 3;

  typedef enum logic [STATE_W-1:0] {
    ST_LOAD  = STATE_W'(0),
    ST_ROW   = STATE_W'(1),
    ST_ZSUM  = STATE_W'(2),
    ST_ZRND  = STATE_W'(3),
    ST_MAC   = STATE_W'(4),
    ST_DRAIN = STATE_W'(5),
    ST_OUT   = STATE_W'(6)
  } state_e;

  // Matrix position carried beside the converter
  typedef struct packed {
    logic [L_IDX_W-1:0] row;
    logic [L_IDX_W-1:0] col;
    logic               last;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  typedef struct packed {
    logic [IDX_W-1:0] i;
    logic [IDX_W-1:0] j;
  } pair_t;

  state_e                 state_r;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  logic   [      IDX_W:0] load_m_count;
  logic                   load_l16;
  logic   [      IDX_W:0] load_l_count;
  logic   [DOP_ROW_W-1:0] load_d_count;
  logic   [      IDX_W:0] m_count;
  logic                   l16;
  logic   [      IDX_W:0] l_count;
  logic   [      IDX_W:0] p_count;
  logic   [DOP_ROW_W-1:0] d_count;

  assign load_m_count = (i_log2_naz >= LOG2_NAZ_W'(IDX_W)) ? (IDX_W + 1)'(M_MAX) :
      (IDX_W + 1)'(1) << i_log2_naz;
  assign load_l16 = (load_m_count == (IDX_W + 1)'(M_MAX));
  assign load_l_count = load_l16 ? (IDX_W + 1)'(L_MAX) : (IDX_W + 1)'(L_MIN);
  assign load_d_count = i_dop_avg ? DOP_ROW_W'(DOP_ROWS_AVG) : DOP_ROW_W'(1);

  // The loader counts with the sizes at the inputs. Every later step uses a
  // registered copy, which keeps the size inputs off the sequencing paths and
  // has settled long before the last beat of a request.
  always_ff @(posedge i_clk) begin
    m_count <= load_m_count;
    l16 <= load_l16;
    l_count <= load_l_count;
    p_count <= (load_m_count > load_l_count) ?
        load_m_count - load_l_count + (IDX_W + 1)'(1) : (IDX_W + 1)'(1);
    d_count <= load_d_count;
  end

  // ==========================================================================
  // Element buffer
  // ==========================================================================

  logic                   load_beat;
  logic                   loading_r;
  logic [  DOP_ROW_W-1:0] next_dop_r;
  logic [      IDX_W-1:0] next_elem_r;
  logic                   fetch_en;
  logic [     ELEM_W-1:0] fetch_data;
  logic [  DOP_ROW_W-1:0] dop_r;
  logic [        IDX_W:0] fetch_r;
  logic                   store_en_r;
  logic [ELEM_ADDR_W-1:0] store_addr_r;
  logic [     ELEM_W-1:0] store_data_r;

  logic                   unused_ref;

  assign o_ref_ready = !i_flush && (state_r == ST_LOAD);
  assign unused_ref  = ^{i_ref.exp, i_ref.az_fft, i_ref.el_fft, i_ref.snr, i_ref.det};
  assign load_beat   = i_ref_valid && o_ref_ready;

  // The write is registered to keep the input ports off the register file,
  // whose hold time exceeds their minimum input delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      store_en_r <= 1'b0;
    end else begin
      store_en_r <= load_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    store_addr_r <= {i_ref.dop, i_ref.elem};
    store_data_r <= {i_ref.im, i_ref.re};
  end

  // Elements of every Doppler row, addressed by row and element
  kr_ram_1r1w #(
      .DEPTH        (ELEM_DEPTH),
      .WIDTH        (ELEM_W),
      .FLOP_MAX_BITS(0)
  ) u_elem_ram (
      .i_clk    (i_clk),
      .i_wr_en  (store_en_r),
      .i_wr_addr(store_addr_r),
      .i_wr_data(store_data_r),
      .i_rd_en  (fetch_en),
      .i_rd_addr({dop_r, fetch_r[IDX_W-1:0]}),
      .o_rd_data(fetch_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      loading_r   <= 1'b0;
      next_dop_r  <= '0;
      next_elem_r <= '0;
    end else if (load_beat) begin
      loading_r <= !i_ref.last;
      if (i_ref.last) begin
        next_dop_r  <= '0;
        next_elem_r <= '0;
      end else if ((IDX_W + 1)'(next_elem_r) == load_m_count - (IDX_W + 1)'(1)) begin
        next_dop_r  <= next_dop_r + 1'b1;
        next_elem_r <= '0;
      end else begin
        next_elem_r <= next_elem_r + IDX_W'(1);
      end
    end
  end

  // ==========================================================================
  // Subarray window and real-basis vector
  // ==========================================================================

  logic signed [SMP_W-1:0] row_re        [M_MAX];
  logic signed [SMP_W-1:0] row_im        [M_MAX];
  logic signed [SUM_W-1:0] zs_re         [L_MAX];
  logic signed [SUM_W-1:0] zs_im         [L_MAX];
  logic signed [SMP_W-1:0] z_re          [L_MAX];
  logic signed [SMP_W-1:0] z_im          [L_MAX];
  logic        [  IDX_W:0] sub_r;
  logic                    first_pass_r;
  logic                    fetch_valid_r;
  logic                    fetch_keep_r;
  logic                    row_done;

  // Halve with convergent rounding and saturate to the sample width
  function automatic logic signed [SMP_W-1:0] round_half(input logic signed [SUM_W-1:0] value);
    logic signed [  SUM_W:0] biased;
    logic signed [SUM_W-1:0] halved;
    biased = $signed({value[SUM_W-1], value}) + $signed({{SUM_W{1'b0}}, value[1]});
    halved = SUM_W'(biased >>> 1);
    if (halved[SUM_W-1] != halved[SUM_W-2]) begin
      return halved[SUM_W-1] ? {1'b1, {(SMP_W - 1) {1'b0}}} : {1'b0, {(SMP_W - 1) {1'b1}}};
    end
    return halved[SMP_W-1:0];
  endfunction

  // Row fetch, one element a cycle shifted in at the top, zero past the
  // row length
  assign fetch_en = (state_r == ST_ROW) && !fetch_r[IDX_W];
  assign row_done = (state_r == ST_ROW) && fetch_r[IDX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fetch_r       <= '0;
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_r       <= fetch_en ? fetch_r + 1'b1 : '0;
      fetch_valid_r <= fetch_en;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_keep_r <= fetch_r < m_count;
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_ROW: begin
        if (fetch_valid_r) begin
          for (int k = 0; k < M_MAX - 1; k++) begin
            row_re[k] <= row_re[k+1];
            row_im[k] <= row_im[k+1];
          end
          row_re[M_MAX-1] <= fetch_keep_r ? fetch_data[SMP_W-1:0] : '0;
          row_im[M_MAX-1] <= fetch_keep_r ? fetch_data[ELEM_W-1:SMP_W] : '0;
        end
      end
      ST_ZSUM: begin
        for (int k = 0; k < M_MAX - 1; k++) begin
          row_re[k] <= row_re[k+1];
          row_im[k] <= row_im[k+1];
        end
        row_re[M_MAX-1] <= '0;
        row_im[M_MAX-1] <= '0;
      end
      default: ;
    endcase
  end

  // Sums for the symmetric half, differences times j for the other half
  always_ff @(posedge i_clk) begin
    if (state_r == ST_ZSUM) begin
      if (l16) begin
        for (int i = 0; i < 8; i++) begin
          zs_re[i]   <= SUM_W'(row_re[i]) + SUM_W'(row_re[15-i]);
          zs_im[i]   <= SUM_W'(row_im[i]) + SUM_W'(row_im[15-i]);
          zs_re[8+i] <= SUM_W'(row_im[15-i]) - SUM_W'(row_im[i]);
          zs_im[8+i] <= SUM_W'(row_re[i]) - SUM_W'(row_re[15-i]);
        end
      end else begin
        for (int i = 0; i < 4; i++) begin
          zs_re[i]   <= SUM_W'(row_re[i]) + SUM_W'(row_re[7-i]);
          zs_im[i]   <= SUM_W'(row_im[i]) + SUM_W'(row_im[7-i]);
          zs_re[4+i] <= SUM_W'(row_im[7-i]) - SUM_W'(row_im[i]);
          zs_im[4+i] <= SUM_W'(row_re[i]) - SUM_W'(row_re[7-i]);
        end
        for (int i = 8; i < L_MAX; i++) begin
          zs_re[i] <= '0;
          zs_im[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ZRND) begin
      for (int i = 0; i < L_MAX; i++) begin
        z_re[i] <= round_half(zs_re[i]);
        z_im[i] <= round_half(zs_im[i]);
      end
    end
  end

  // ==========================================================================
  // Pair issue
  // ==========================================================================

  pair_t                    pair_r;
  pair_t                    pair       [NMAC+1];
  logic        [WORD_W-1:0] word_r;
  logic        [  NMAC-1:0] issue;
  logic                     pass_done;
  logic        [ ACC_W-1:0] mac_rd_data[  NMAC];
  logic                     mac_busy;
  logic signed [ SMP_W-1:0] a_re       [  NMAC];
  logic signed [ SMP_W-1:0] a_im       [  NMAC];
  logic signed [ SMP_W-1:0] b_re       [  NMAC];
  logic signed [ SMP_W-1:0] b_im       [  NMAC];
  logic                     rd_en;
  logic        [WORD_W-1:0] rd_word;

  function automatic pair_t next_pair(input pair_t current, input logic [IDX_W:0] length);
    pair_t result;
    if ((IDX_W + 1)'(current.j) == length - (IDX_W + 1)'(1)) begin
      result.i = current.i + IDX_W'(1);
      result.j = current.i + IDX_W'(1);
    end else begin
      result.i = current.i;
      result.j = current.j + IDX_W'(1);
    end
    return result;
  endfunction

  always_comb begin
    pair[0] = pair_r;
    for (int u = 1; u <= NMAC; u++) pair[u] = next_pair(pair[u-1], l_count);
    for (int u = 0; u < NMAC; u++) begin
      issue[u] = (state_r == ST_MAC) && ((IDX_W + 1)'(pair[u].i) < l_count);
    end
  end

  assign pass_done = (state_r == ST_MAC) && ((IDX_W + 1)'(pair[NMAC].i) >= l_count);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MAC && !pass_done) begin
      pair_r <= pair[NMAC];
      word_r <= word_r + WORD_W'(1);
    end else begin
      pair_r <= '0;
      word_r <= '0;
    end
  end

  always_comb begin
    for (int u = 0; u < NMAC; u++) begin
      a_re[u] = z_re[pair[u].i[L_IDX_W-1:0]];
      a_im[u] = z_im[pair[u].i[L_IDX_W-1:0]];
      b_re[u] = z_re[pair[u].j[L_IDX_W-1:0]];
      b_im[u] = z_im[pair[u].j[L_IDX_W-1:0]];
    end
  end

  // The triangle holds a whole number of words at both lengths, so the units
  // always take pairs together
  kr_cov_mac #(
      .NMAC (NMAC),
      .SMP_W(SMP_W),
      .ACC_W(ACC_W),
      .DEPTH(ACC_DEPTH)
  ) u_mac (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_issue  (issue[0]),
      .i_first  (first_pass_r),
      .i_addr   (word_r),
      .i_a_re   (a_re),
      .i_a_im   (a_im),
      .i_b_re   (b_re),
      .i_b_im   (b_im),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_word),
      .o_rd_data(mac_rd_data),
      .o_busy   (mac_busy)
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  logic                fifo_push;
  side_t               float_side;
  logic  [DRAIN_W-1:0] drain_r;
  logic  [   BEAT_W:0] beat_r;
  logic                out_issue;
  logic  [  TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= ST_LOAD;
      dop_r        <= '0;
      sub_r        <= '0;
      first_pass_r <= 1'b0;
      drain_r      <= '0;
      beat_r       <= '0;
      tag_r        <= '0;
    end else begin
      case (state_r)
        ST_LOAD: begin
          if (load_beat && i_ref.last) begin
            state_r      <= ST_ROW;
            dop_r        <= '0;
            first_pass_r <= 1'b1;
          end
        end
        ST_ROW: begin
          if (row_done) begin
            state_r <= ST_ZSUM;
            sub_r   <= '0;
          end
        end
        ST_ZSUM: state_r <= ST_ZRND;
        ST_ZRND: state_r <= ST_MAC;
        ST_MAC: begin
          if (pass_done) begin
            first_pass_r <= 1'b0;
            if (sub_r + (IDX_W + 1)'(1) < p_count) begin
              sub_r   <= sub_r + (IDX_W + 1)'(1);
              state_r <= ST_ZSUM;
            end else if (dop_r + 1'b1 < d_count) begin
              dop_r   <= dop_r + 1'b1;
              state_r <= ST_ROW;
            end else begin
              drain_r <= DRAIN_W'(DRAIN_CYCLES);
              state_r <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          drain_r <= drain_r - 1'b1;
          if (drain_r == DRAIN_W'(1)) begin
            state_r <= ST_OUT;
            beat_r  <= '0;
          end
        end
        ST_OUT: begin
          if (out_issue) begin
            beat_r <= beat_r + (BEAT_W + 1)'(1);
            if (beat_r == (BEAT_W + 1)'(BEATS - 1)) state_r <= ST_LOAD;
          end
        end
        default: state_r <= ST_LOAD;
      endcase
      if (fifo_push && float_side.last) tag_r <= tag_r + 1'b1;
    end
  end

  // ==========================================================================
  // Matrix read-out
  // ==========================================================================

  logic    [     L_IDX_W-1:0] out_row;
  logic    [     L_IDX_W-1:0] out_col;
  logic    [     L_IDX_W-1:0] tri_i;
  logic    [     L_IDX_W-1:0] tri_j;
  logic    [       TRI_W-1:0] tri_index;
  logic                       out_inside;
  logic    [FIFO_COUNT_W-1:0] fifo_count;
  logic    [FIFO_COUNT_W-1:0] inflight_r;
  logic                       rd_valid_r;
  logic                       rd_zero_r;
  logic    [      UNIT_W-1:0] rd_unit_r;
  side_t                      rd_side_r;
  logic    [       ACC_W-1:0] float_in;
  logic                       float_valid;
  logic    [    JFLOAT_W-1:0] float_value;
  jac_in_t                    fifo_in;
  logic                       fifo_ready;

  // Offset of row i in the packed upper triangle
  function automatic logic [TRI_W-1:0] tri_base(input logic [L_IDX_W-1:0] i, input logic length16);
    logic [TRI_W-1:0] base;
    if (length16) begin
      case (i)
        0:    base = 0;
        1:    base = 16;
        2:    base = 31;
        3:    base = 45;
        4:    base = 58;
        5:    base = 70;
        6:    base = 81;
        7:    base = 91;
        8:    base = 100;
        9:    base = 108;
        10:   base = 115;
        11:   base = 121;
        12:   base = 126;
        13:   base = 130;
        14:   base = 133;
        default: base = 135;
      endcase
    end else begin
      case (i[L_MIN_IDX_W-1:0])
        0:    base = 0;
        1:    base = 8;
        2:    base = 15;
        3:    base = 21;
        4:    base = 26;
        5:    base = 30;
        6:    base = 33;
        default: base = 35;
      endcase
    end
    return base;
  endfunction

  assign out_row = beat_r[2*L_IDX_W-1:L_IDX_W];
  assign out_col = beat_r[L_IDX_W-1:0];
  assign tri_i = (out_row < out_col) ? out_row : out_col;
  assign tri_j = (out_row < out_col) ? out_col : out_row;
  assign tri_index = tri_base(tri_i, l16) + TRI_W'(tri_j - tri_i);
  assign out_inside = ((IDX_W + 1)'(out_row) < l_count) && ((IDX_W + 1)'(out_col) < l_count);
  assign out_issue  = (state_r == ST_OUT) &&
      ((FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(inflight_r) <
       (FIFO_COUNT_W + 1)'(FIFO_DEPTH));
  assign rd_en = out_issue && out_inside;
  assign rd_word = WORD_W'(tri_index[TRI_W-1:UNIT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_valid_r <= 1'b0;
      inflight_r <= '0;
    end else begin
      rd_valid_r <= out_issue;
      inflight_r <= inflight_r + FIFO_COUNT_W'(out_issue) - FIFO_COUNT_W'(fifo_push);
    end
  end

  always_ff @(posedge i_clk) begin
    rd_zero_r <= !out_inside;
    rd_unit_r <= tri_index[UNIT_W-1:0];
    rd_side_r <= '{row: out_row, col: out_col, last: (beat_r == (BEAT_W + 1)'(BEATS - 1))};
  end

  assign float_in = rd_zero_r ? '0 : mac_rd_data[rd_unit_r];

  kr_cov_float #(
      .IN_W  (ACC_W),
      .SIDE_W(SIDE_W)
  ) u_float (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(rd_valid_r),
      .i_value(float_in),
      .i_side (rd_side_r),
      .o_valid(float_valid),
      .o_value(float_value),
      .o_side (float_side)
  );

  assign fifo_push     = float_valid;
  assign fifo_in.value = float_value;
  assign fifo_in.row   = float_side.row;
  assign fifo_in.col   = float_side.col;
  assign fifo_in.last  = float_side.last;
  assign fifo_in.tag   = tag_r;

  kr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(jac_in_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(o_mat_valid),
      .i_ready(i_mat_ready),
      .o_data (o_mat),
      .o_count(fifo_count)
  );

  assign o_idle = (state_r == ST_LOAD) && !loading_r && !o_mat_valid &&
                  (fifo_count == '0) && (inflight_r == '0) && !mac_busy;

  // Assertions
`ifndef SYNTHESIS
  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   load_beat |-> i_ref.dop == next_dop_r && i_ref.elem == next_elem_r);
  a_load_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   load_beat |-> i_ref.last == (next_dop_r == load_d_count - 1'b1 &&
                   (IDX_W + 1)'(next_elem_r) == load_m_count - (IDX_W + 1)'(1)));
  a_sizes_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   load_beat && i_ref.last |-> m_count == load_m_count && d_count == load_d_count);
  a_fifo_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fifo_push |-> fifo_ready);
  a_mat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_mat_valid && !i_mat_ready |=> o_mat_valid && $stable(
      o_mat
  ));
  a_readout_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   state_r == ST_OUT |-> !mac_busy);
  a_fetch_after_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   fetch_en && store_en_r |-> store_addr_r != {dop_r, fetch_r[IDX_W-1:0]});
  a_issue_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) issue == '0 || issue == '1);
`endif

endmodule
