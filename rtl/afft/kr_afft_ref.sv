// ============================================================================
// kr_afft_ref.sv : row store and refinement request stream
// ============================================================================

module kr_afft_ref
  import kr_pkg::*;
  import kr_afft_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_abort,
    input  logic        [LOG2_GRID_W-1:0] i_log2_naz,
    input  logic                          i_dop_avg,
    // Grid items as accepted by the azimuth engine
    input  logic                          i_grid_fire,
    input  grid_smp_t                     i_grid,
    // Post stage
    input  logic                          i_release,
    input  logic                          i_send,
    input  logic        [       EL_W-1:0] i_send_row,
    input  logic signed [    FIELD_W-1:0] i_az_fft,
    input  logic signed [    FIELD_W-1:0] i_el_fft,
    input  logic signed [    FIELD_W-1:0] i_snr,
    input  det_t                          i_det,
    output logic                          o_send_done,
    // Request beats
    output logic                          o_ref_valid,
    input  logic                          i_ref_ready,
    output refine_smp_t                   o_ref
);

  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int ELEM_MAX = REF_ELEM_MAX;
  localparam int ELEM_W = $clog2(ELEM_MAX);
  localparam int ROW_W = EL_W;
  localparam int GRID_W = SMP_W;
  localparam int VALUE_W = CPLX_W;
  localparam int HELD_W = 2;
  localparam int STORE_W = DOP_ROWS_AVG * VALUE_W;
  localparam int STORE_ADDR_W = SLOT_W + ROW_W + ELEM_W;
  localparam int STORE_DEPTH = SLOTS * EL_MAX * ELEM_MAX;
  localparam int GRID_EXP_W = 6;

  // ==========================================================================
  // Slot ring
  // ==========================================================================

  // One bit above the slot index tells a full ring from an empty one
  logic [  SLOT_W:0] alloc_ptr_r;
  logic [  SLOT_W:0] free_ptr_r;
  logic              in_det_r;
  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  logic              first_item;
  logic              data_item;
  logic              store_item;

  // The detection fields reach the beats from the post stage instead
  logic              unused_grid;

  assign unused_grid = ^{i_grid.eor, i_grid.det};
  assign write_slot  = alloc_ptr_r[SLOT_W-1:0];
  assign read_slot   = free_ptr_r[SLOT_W-1:0];
  assign first_item  = i_grid_fire && !in_det_r;
  assign data_item   = i_grid_fire && !i_grid.zero_row;
  assign store_item  = data_item && (i_grid.az < AZ_W'(ELEM_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      alloc_ptr_r <= '0;
      free_ptr_r  <= '0;
      in_det_r    <= 1'b0;
    end else begin
      if (i_grid_fire) begin
        in_det_r <= !i_grid.eod;
        if (i_grid.eod) alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (i_release) free_ptr_r <= free_ptr_r + 1'b1;
    end
  end

  logic [EL_MAX-1:0] rows_r[SLOTS];
  logic [GRID_EXP_W-1:0] exp_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '{default: '0};
    end else begin
      if (first_item) rows_r[write_slot] <= '0;
      if (data_item) rows_r[write_slot][i_grid.el] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_item) exp_r[write_slot] <= i_grid.exp;
  end

  // ==========================================================================
  // Row store
  // ==========================================================================

  logic                    store_wr_en_r;
  logic [STORE_ADDR_W-1:0] store_wr_addr_r;
  logic [     STORE_W-1:0] store_wr_data_r;
  logic                    store_rd_en;
  logic [STORE_ADDR_W-1:0] store_rd_addr;
  logic [     STORE_W-1:0] store_rd_data;

  // The write is registered so that the input register, which also feeds
  // the azimuth transform, does not drive every bank of the store. A slot is
  // only read for a request, long after its last write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_wr_en_r <= 1'b0;
    end else begin
      store_wr_en_r <= store_item;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_item) begin
      store_wr_addr_r <= {write_slot, i_grid.el, i_grid.az[ELEM_W-1:0]};
      store_wr_data_r <= {
        i_grid.hi_im, i_grid.hi_re, i_grid.lo_im, i_grid.lo_re, i_grid.im, i_grid.re
      };
    end
  end

  kr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_row_store (
      .i_clk    (i_clk),
      .i_wr_en  (store_wr_en_r),
      .i_wr_addr(store_wr_addr_r),
      .i_wr_data(store_wr_data_r),
      .i_rd_en  (store_rd_en),
      .i_rd_addr(store_rd_addr),
      .o_rd_data(store_rd_data)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================

  logic                 sending_r;
  logic [    ROW_W-1:0] row_r;
  logic                 row_used_r;
  logic [   ELEM_W-1:0] issue_r;
  logic [DOP_ROW_W-1:0] issue_dop_r;
  logic [   ELEM_W-1:0] last_elem;
  logic [DOP_ROW_W-1:0] last_dop;
  logic                 issue_row_end;
  logic                 fetch_r;
  logic [   ELEM_W-1:0] fetch_elem_r;
  logic [DOP_ROW_W-1:0] fetch_dop_r;
  logic                 out_valid_r;
  logic                 spare_valid_r;
  logic                 out_pop;
  logic [   HELD_W-1:0] held_nxt;

  assign last_elem     = (i_log2_naz >= LOG2_GRID_W'(ELEM_W)) ? ELEM_W'(ELEM_MAX - 1) :
      ELEM_W'(((ELEM_W + 1)'(1) << i_log2_naz) - 1'b1);
  assign last_dop = i_dop_avg ? DOP_ROW_W'(DOP_ROWS_AVG - 1) : DOP_ROW_W'(DOP_ROW_CENTRE);
  assign issue_row_end = (issue_r == last_elem);
  assign out_pop = out_valid_r && i_ref_ready;
  assign held_nxt = HELD_W'(out_valid_r) + HELD_W'(spare_valid_r) + HELD_W'(fetch_r) - HELD_W'(out_pop);
  assign store_rd_en = sending_r && (held_nxt < HELD_W'(2));
  assign store_rd_addr = {read_slot, row_r, issue_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sending_r <= 1'b0;
    end else if (i_send) begin
      sending_r <= 1'b1;
    end else if (store_rd_en && issue_row_end && (issue_dop_r == last_dop)) begin
      sending_r <= 1'b0;
    end
  end

  // Element walk, one Doppler row after the other
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_send) begin
      issue_r     <= '0;
      issue_dop_r <= DOP_ROW_W'(DOP_ROW_CENTRE);
    end else if (store_rd_en) begin
      if (issue_row_end) begin
        issue_r     <= '0;
        issue_dop_r <= issue_dop_r + 1'b1;
      end else begin
        issue_r <= issue_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_send) begin
      row_r      <= i_send_row;
      row_used_r <= rows_r[read_slot][i_send_row];
    end
    fetch_elem_r <= issue_r;
    fetch_dop_r  <= issue_dop_r;
  end

  // ==========================================================================
  // Output register and spare
  // ==========================================================================

  // The read takes a cycle, so its data lands in the output register or, when
  // that is held by back-pressure, in the spare.
  logic [  VALUE_W-1:0] read_data;
  logic [  VALUE_W-1:0] out_data_r;
  logic [   ELEM_W-1:0] out_elem_r;
  logic [DOP_ROW_W-1:0] out_dop_r;
  logic [  VALUE_W-1:0] spare_data_r;
  logic [   ELEM_W-1:0] spare_elem_r;
  logic [DOP_ROW_W-1:0] spare_dop_r;

  // Doppler row of the fetched word
  always_comb begin
    read_data = '0;
    if (row_used_r) begin
      case (fetch_dop_r)
        DOP_ROW_W'(DOP_ROW_LOW):  read_data = store_rd_data[DOP_ROW_LOW*VALUE_W+:VALUE_W];
        DOP_ROW_W'(DOP_ROW_HIGH): read_data = store_rd_data[DOP_ROW_HIGH*VALUE_W+:VALUE_W];
        default:                  read_data = store_rd_data[DOP_ROW_CENTRE*VALUE_W+:VALUE_W];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      fetch_r       <= 1'b0;
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      fetch_r <= store_rd_en;
      if (!out_valid_r || out_pop) begin
        if (spare_valid_r) begin
          out_valid_r   <= 1'b1;
          spare_valid_r <= fetch_r;
        end else begin
          out_valid_r <= fetch_r;
        end
      end else if (fetch_r) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_valid_r || out_pop) begin
      out_data_r <= spare_valid_r ? spare_data_r : read_data;
      out_elem_r <= spare_valid_r ? spare_elem_r : fetch_elem_r;
      out_dop_r  <= spare_valid_r ? spare_dop_r : fetch_dop_r;
      if (spare_valid_r && fetch_r) begin
        spare_data_r <= read_data;
        spare_elem_r <= fetch_elem_r;
        spare_dop_r  <= fetch_dop_r;
      end
    end else if (fetch_r) begin
      spare_data_r <= read_data;
      spare_elem_r <= fetch_elem_r;
      spare_dop_r  <= fetch_dop_r;
    end
  end

  // ==========================================================================
  // Request beat
  // ==========================================================================

  always_comb begin
    o_ref        = '0;
    o_ref.re     = out_data_r[GRID_W-1:0];
    o_ref.im     = out_data_r[VALUE_W-1:GRID_W];
    o_ref.elem   = out_elem_r;
    o_ref.dop    = out_dop_r;
    o_ref.exp    = exp_r[read_slot];
    o_ref.last   = (out_elem_r == last_elem) && (out_dop_r == last_dop);
    o_ref.az_fft = i_az_fft;
    o_ref.el_fft = i_el_fft;
    o_ref.snr    = i_snr;
    o_ref.det    = i_det;
  end

  assign o_ref_valid = out_valid_r;
  assign o_send_done = out_pop && o_ref.last;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SLOT_W:0] held_slots;

  assign held_slots = alloc_ptr_r - free_ptr_r;

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_item |-> held_slots < (SLOT_W + 1)'(SLOTS));
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> held_slots != '0);
  a_send_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_send |-> !sending_r && !fetch_r && !out_valid_r && !spare_valid_r);
  a_release_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release |-> !sending_r && !fetch_r && !spare_valid_r &&
                   (!out_valid_r || o_send_done));
  a_ref_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ref_valid && !i_ref_ready && !i_abort |=> o_ref_valid && $stable(
      o_ref
  ));
  a_elem_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_pop && !o_ref.last && (o_ref.elem != last_elem) && !i_abort |=>
                   !o_ref_valid || ((o_ref.elem == $past(
      o_ref.elem
  ) + 1'b1) && (o_ref.dop == $past(
      o_ref.dop
  ))));
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_pop && !o_ref.last && (o_ref.elem == last_elem) && !i_abort |=>
                   !o_ref_valid || ((o_ref.elem == '0) &&
                   (o_ref.dop == $past(
      o_ref.dop
  ) + 1'b1)));
  a_dop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_valid |-> o_ref.dop <= last_dop);
`endif

endmodule
