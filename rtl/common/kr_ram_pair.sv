// ============================================================================
// kr_ram_pair.sv : sequential 1R1W RAM on a double-width one-port RAM
// ============================================================================

module kr_ram_pair #(
    parameter int DEPTH  = 4096,
    parameter int WIDTH  = 51,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // One RAM word holds the even and the odd word of a pair. The even word of
  // a write is held until the odd word completes the pair, and an even read
  // fetches both words, so the odd read costs no RAM access.
  localparam int PAIR_DEPTH = DEPTH / 2;
  localparam int PAIR_ADDR_W = ADDR_W - 1;
  localparam int PAIR_W = 2 * WIDTH;

  if (DEPTH % 2 != 0) begin : g_odd_depth
    $error("kr_ram_pair: DEPTH must be even");
  end

  logic [PAIR_ADDR_W-1:0] wr_pair;
  logic                   wr_even;
  logic                   wr_odd;
  logic [PAIR_ADDR_W-1:0] rd_pair;
  logic                   rd_even;
  logic                   rd_odd;

  assign wr_pair = i_wr_addr[ADDR_W-1:1];
  assign wr_even = i_wr_en && !i_wr_addr[0];
  assign wr_odd  = i_wr_en && i_wr_addr[0];
  assign rd_pair = i_rd_addr[ADDR_W-1:1];
  assign rd_even = i_rd_en && !i_rd_addr[0];
  assign rd_odd  = i_rd_en && i_rd_addr[0];

  // ==========================================================================
  // Write pairing
  // ==========================================================================

  logic                   half_valid_r;
  logic [PAIR_ADDR_W-1:0] half_pair_r;
  logic [      WIDTH-1:0] half_data_r;
  logic                   pend_valid_r;
  logic [PAIR_ADDR_W-1:0] pend_pair_r;
  logic [     PAIR_W-1:0] pend_data_r;
  logic                   drain;

  // A completed pair waits in one register for a cycle without an even read.
  // Pairs complete at most every other cycle and even reads of a sequential
  // stream come at most every other cycle, so the register always drains in
  // time.
  assign drain = pend_valid_r && !rd_even;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else begin
      if (wr_even) half_valid_r <= 1'b1;
      else if (wr_odd) half_valid_r <= 1'b0;

      if (wr_odd) pend_valid_r <= 1'b1;
      else if (drain) pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_even) begin
      half_pair_r <= wr_pair;
      half_data_r <= i_wr_data;
    end
    if (wr_odd) begin
      pend_pair_r <= wr_pair;
      pend_data_r <= {i_wr_data, half_data_r};
    end
  end

  // ==========================================================================
  // Pair RAM
  // ==========================================================================

  logic                   ram_en;
  logic [PAIR_ADDR_W-1:0] ram_addr;
  logic [     PAIR_W-1:0] ram_rd_data;

  assign ram_en   = rd_even || drain;
  assign ram_addr = rd_even ? rd_pair : pend_pair_r;

  kr_ram_1rw #(
      .DEPTH (PAIR_DEPTH),
      .WIDTH (PAIR_W),
      .ADDR_W(PAIR_ADDR_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_wr     (!rd_even),
      .i_addr   (ram_addr),
      .i_wr_data(pend_data_r),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Read forwarding
  // ==========================================================================

  // An even read of a pair still held in the write registers takes those
  // words instead of the RAM's. The choice is registered with the read.
  logic             fresh_r;
  logic             use_low_r;
  logic             use_high_r;
  logic [WIDTH-1:0] fwd_low_r;
  logic [WIDTH-1:0] fwd_high_r;
  logic             half_hit;
  logic             pend_hit;

  assign half_hit = half_valid_r && (half_pair_r == rd_pair);
  assign pend_hit = pend_valid_r && (pend_pair_r == rd_pair);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= rd_even;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_even) begin
      use_low_r  <= half_hit || pend_hit;
      use_high_r <= pend_hit;
      fwd_low_r  <= half_hit ? half_data_r : pend_data_r[WIDTH-1:0];
      fwd_high_r <= pend_data_r[PAIR_W-1:WIDTH];
    end
  end

  // ==========================================================================
  // Read output
  // ==========================================================================

  // The odd word of the last even read is kept in high_r for its odd read,
  // and an odd write to that pair updates it. An odd write in the cycle of
  // the even read reaches high_r through the pair register a cycle later.
  logic [PAIR_ADDR_W-1:0] held_pair_r;
  logic                   held_fix_r;
  logic                   held_write;
  logic [      WIDTH-1:0] pair_low;
  logic [      WIDTH-1:0] pair_high;
  logic [      WIDTH-1:0] high_now;
  logic [      WIDTH-1:0] high_r;
  logic [      WIDTH-1:0] out_r;

  assign pair_low   = use_low_r ? fwd_low_r : ram_rd_data[WIDTH-1:0];
  assign pair_high  = use_high_r ? fwd_high_r : ram_rd_data[PAIR_W-1:WIDTH];
  assign high_now   = held_fix_r ? pend_data_r[PAIR_W-1:WIDTH] : pair_high;
  assign held_write = wr_odd && !rd_even && (wr_pair == held_pair_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_fix_r <= 1'b0;
    end else begin
      held_fix_r <= rd_even && wr_odd && (wr_pair == rd_pair);
    end
  end

  // The RAM output is used only in the cycle after its read, because a
  // drain write may follow and leave it undefined.
  always_ff @(posedge i_clk) begin
    if (rd_even) held_pair_r <= rd_pair;

    if (held_write) high_r <= i_wr_data;
    else if (fresh_r) high_r <= high_now;

    if (fresh_r && !rd_even) begin
      out_r <= rd_odd ? high_now : pair_low;
    end else if (!fresh_r && rd_odd) begin
      out_r <= high_r;
    end
  end

  assign o_rd_data = fresh_r ? pair_low : out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic held_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_open_r <= 1'b0;
    end else if (rd_even) begin
      held_open_r <= 1'b1;
    end else if (rd_odd) begin
      held_open_r <= 1'b0;
    end
  end

  a_odd_write_completes_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_odd |-> half_valid_r && half_pair_r == wr_pair);
  a_pending_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_odd && pend_valid_r |-> drain);
  a_odd_read_follows_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_odd |-> held_open_r && held_pair_r == rd_pair);
  a_enables_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_wr_en, i_rd_en}));
  a_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_addr));
  a_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_addr));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_wr_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wr_en |-> i_wr_addr < ADDR_W'(DEPTH));
    a_rd_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rd_en |-> i_rd_addr < ADDR_W'(DEPTH));
  end
`endif

endmodule
