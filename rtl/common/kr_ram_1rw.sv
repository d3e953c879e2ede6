// ============================================================================
// kr_ram_1rw.sv : one-port synchronous RAM wrapper
// ============================================================================

module kr_ram_1rw #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  if (2 ** ADDR_W < DEPTH) begin : g_addr_check
    $error("kr_ram_1rw: ADDR_W does not cover DEPTH");
  end

  // Read data is valid in the cycle after a read and holds while i_en is low.
  // After a write it is undefined.
  localparam int FLOP_MAX_BITS = 4096;

  // Column width of a 256-word macro: least padding, then fewest columns
  function automatic int column_bits(input int width);
    int best;
    int best_padded;
    int padded;
    best        = 256;
    best_padded = ((width + 255) / 256) * 256;
    for (int bits = 128; bits >= 32; bits = bits / 2) begin
      padded = ((width + bits - 1) / bits) * bits;
      if (padded < best_padded) begin
        best        = bits;
        best_padded = padded;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) mem[i_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) o_rd_data <= mem[i_addr];
    end

  end else begin : g_macros

    // ========================================================================
    // Macro tiling
    // ========================================================================

    // The 2048-word macro is taken for deep arrays unless its padding costs
    // more than a quarter over 256-word banks. Every fakeram has the same
    // area per bit, so padded bits stand for area.
    localparam int COLUMN_256 = column_bits(WIDTH);
    localparam int BITS_2048 = ((DEPTH + 2047) / 2048) * 2048 * (((WIDTH + 38) / 39) * 39);
    localparam int BITS_256 = ((DEPTH + 255) / 256) * 256 *
        (((WIDTH + COLUMN_256 - 1) / COLUMN_256) * COLUMN_256);
    localparam int MACRO_WORDS = (DEPTH > 1024 && 4 * BITS_2048 <= 5 * BITS_256) ? 2048 :
                                 ((DEPTH > 128) ? 256 : 128);
    localparam int MACRO_BITS = (MACRO_WORDS == 2048) ? 39 :
                                ((MACRO_WORDS == 128) ? 64 : COLUMN_256);
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int BANKS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_BITS;

    logic [    PADDED_W-1:0] wr_data_padded;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      BANK_W-1:0] bank;
    logic [      BANK_W-1:0] rd_bank_r;
    logic [    PADDED_W-1:0] bank_rd_data   [BANKS];

    assign wr_data_padded = PADDED_W'(i_wr_data);

    // Address split
    if (BANKS > 1) begin : g_banked
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign bank       = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign bank       = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) rd_bank_r <= bank;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic hit;

      assign hit = i_en && (bank == BANK_W'(b));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        kr_ram_macro #(
            .WORDS(MACRO_WORDS),
            .BITS (MACRO_BITS)
        ) u_macro (
            .i_clk    (i_clk),
            .i_en     (hit),
            .i_wr     (i_wr),
            .i_addr   (macro_addr),
            .i_wr_data(wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
            .o_rd_data(bank_rd_data[b][column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Read bank select
    assign o_rd_data = bank_rd_data[rd_bank_r][WIDTH-1:0];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset, so its checks start at the third clock edge,
  // when the callers' reset has cleared their enables. The counter exists
  // only in simulation and is cleared by an initial block.
  logic [1:0] settle_r;
  logic       settled;

  initial settle_r = '0;

  assign settled = (settle_r == 2'd3);

  always @(posedge i_clk) begin
    if (!settled) settle_r <= settle_r + 2'd1;
  end

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!settled) !$isunknown(i_en));
  a_access_known :
  assert property (@(posedge i_clk) disable iff (!settled) i_en |-> !$isunknown({i_wr, i_addr}));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_range :
    assert property (@(posedge i_clk) disable iff (!settled) i_en |-> i_addr < ADDR_W'(DEPTH));
  end
`endif

endmodule
