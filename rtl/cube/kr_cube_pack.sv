// ============================================================================
// kr_cube_pack.sv : range-bin words to staging entries at M bits
// ============================================================================

module kr_cube_pack
  import kr_pkg::*;
  import kr_cube_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Range-bin word or exponent entry
    input  logic                           i_valid,
    input  logic                           i_exp,
    input  logic         [    ENTRY_W-1:0] i_data,
    input  logic                           i_row_last,
    input  logic         [      CTX_W-1:0] i_ctx,
    input  cube_mant_e                     i_mant,
    // Cut of the row being packed
    input  logic                           i_cut,
    input  logic         [ROW_ENTRY_W-1:0] i_cut_entry,
    // Staging FIFO write
    output logic                           o_push,
    output stage_entry_t                   o_entry,
    output logic         [    AHEAD_W-1:0] o_ahead,
    output logic                           o_busy,
    output logic                           o_exp_busy
);

  // ==========================================================================
  // Stage 1: samples cut to M bits
  // ==========================================================================

  logic [        ENTRY_W-1:0] narrow;
  logic [QUARTER_COUNT_W-1:0] quarters;

  // Sample x of an element is I in bits 2Mx+M-1:2Mx and Q above it
  always_comb begin
    narrow   = '0;
    quarters = QUARTER_COUNT_W'(ENTRY_QUARTERS);
    if (i_exp) begin
      narrow = i_data;
    end else begin
      case (i_mant)
        MANT_12: begin
          quarters = QUARTER_COUNT_W'(3);
          for (int rx = 0; rx < NRX; rx++) begin
            narrow[24*rx+:12]    = i_data[32*rx+:12];
            narrow[24*rx+12+:12] = i_data[32*rx+16+:12];
          end
        end
        MANT_8: begin
          quarters = QUARTER_COUNT_W'(2);
          for (int rx = 0; rx < NRX; rx++) begin
            narrow[16*rx+:8]   = i_data[32*rx+:8];
            narrow[16*rx+8+:8] = i_data[32*rx+16+:8];
          end
        end
        default: narrow = i_data;
      endcase
    end
  end

  logic                       p1_valid_r;
  logic                       p1_exp_r;
  logic                       p1_row_last_r;
  logic [          CTX_W-1:0] p1_ctx_r;
  logic [QUARTER_COUNT_W-1:0] p1_quarters_r;
  logic [        ENTRY_W-1:0] p1_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_exp_r      <= i_exp;
      p1_row_last_r <= i_row_last || i_exp;
      p1_ctx_r      <= i_ctx;
      p1_quarters_r <= quarters;
      p1_data_r     <= narrow;
    end
  end

  // ==========================================================================
  // Stage 2: gearbox to 512-bit entries
  // ==========================================================================

  // Elements are 2, 3 or 4 quarters of an entry, so the shift into the entry
  // being filled takes one of four positions. Every row is a whole number of
  // entries, so the gearbox is empty at each row end.
  logic [         HOLD_W-1:0] hold_r;
  logic [QUARTER_COUNT_W-1:0] fill_r;
  logic [ ENTRY_W+HOLD_W-1:0] combined;
  logic [QUARTER_COUNT_W-1:0] total;
  logic                       emit;

  always_comb begin
    combined = '0;
    case (fill_r[1:0])
      2'd1:    combined = {{(HOLD_W - 1 * QUARTER_W) {1'b0}}, p1_data_r, hold_r[0+:1*QUARTER_W]};
      2'd2:    combined = {{(HOLD_W - 2 * QUARTER_W) {1'b0}}, p1_data_r, hold_r[0+:2*QUARTER_W]};
      2'd3:    combined = {p1_data_r, hold_r};
      default: combined = {{HOLD_W{1'b0}}, p1_data_r};
    endcase
  end

  assign total = fill_r + p1_quarters_r;
  assign emit  = p1_valid_r && (total >= QUARTER_COUNT_W'(ENTRY_QUARTERS));

  logic                   p2_valid_r;
  logic                   p2_exp_r;
  logic                   p2_row_end_r;
  logic [      CTX_W-1:0] p2_ctx_r;
  logic [    ENTRY_W-1:0] p2_data_r;
  logic [ROW_ENTRY_W-1:0] p2_index_r;
  logic [ROW_ENTRY_W-1:0] row_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r      <= '0;
      p2_valid_r  <= 1'b0;
      row_index_r <= '0;
    end else begin
      p2_valid_r <= emit;
      if (p1_valid_r) begin
        fill_r <= emit ? total - QUARTER_COUNT_W'(ENTRY_QUARTERS) : total;
      end
      if (emit) begin
        row_index_r <= p1_row_last_r ? '0 : row_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      hold_r <= emit ? combined[ENTRY_W+:HOLD_W] : combined[HOLD_W-1:0];
    end
    if (emit) begin
      p2_exp_r     <= p1_exp_r;
      p2_row_end_r <= p1_row_last_r;
      p2_ctx_r     <= p1_ctx_r;
      p2_data_r    <= combined[ENTRY_W-1:0];
      p2_index_r   <= row_index_r;
    end
  end

  // ==========================================================================
  // Staging entry
  // ==========================================================================

  // A row cut at a 4 KB boundary ends its first burst on the entry named by
  // the cut, so that entry carries the last flag too.
  assign o_push       = p2_valid_r;
  assign o_entry.data = p2_data_r;
  assign o_entry.ctx  = p2_ctx_r;
  assign o_entry.last = p2_row_end_r || (!p2_exp_r && i_cut && (p2_index_r == i_cut_entry));
  assign o_ahead      = AHEAD_W'(p1_valid_r) + AHEAD_W'(p2_valid_r);
  assign o_busy       = p1_valid_r || p2_valid_r || (fill_r != '0);
  assign o_exp_busy   = (p1_valid_r && p1_exp_r) || (p2_valid_r && p2_exp_r);

  // Assertions
`ifndef SYNTHESIS
  a_exp_whole :
  assert property (@(posedge i_clk) !i_rst_n || !p1_valid_r || !p1_exp_r || (fill_r == '0));
  a_row_whole :
  assert property (@(posedge i_clk) !i_rst_n || !p1_valid_r || !p1_row_last_r ||
                   (total == QUARTER_COUNT_W'(ENTRY_QUARTERS)));
  a_fill_bound :
  assert property (@(posedge i_clk) !i_rst_n || (fill_r < QUARTER_COUNT_W'(ENTRY_QUARTERS)));
  a_cut_inside_row :
  assert property (@(posedge i_clk) !i_rst_n || !p2_valid_r || p2_exp_r || !i_cut ||
                   !p2_row_end_r || (p2_index_r > i_cut_entry));
`endif

endmodule
