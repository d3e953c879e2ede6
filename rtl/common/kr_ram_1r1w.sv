// ============================================================================
// kr_ram_1r1w.sv : one-read one-write synchronous RAM wrapper
// ============================================================================

module kr_ram_1r1w #(
    parameter int DEPTH         = 256,
    parameter int WIDTH         = 32,
    parameter int ADDR_W        = $clog2(DEPTH),
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  if (2 ** ADDR_W < DEPTH) begin : g_addr_check
    $error("kr_ram_1r1w: ADDR_W does not cover DEPTH");
  end

`ifdef KR_SYN_FAKERAM

  // ==========================================================================
  // Synthesis mapping
  // ==========================================================================

  // Only the synthesis flow defines KR_SYN_FAKERAM. Arrays up to
  // FLOP_MAX_BITS, by default the flow's memory limit, stay in flops, and
  // larger ones are tiled from the platform's 1R1W register files, banked on
  // the upper address bits. A unit lowers the limit for a small array whose
  // flops and read multiplexer would be larger than a register file.

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) o_rd_data <= mem[i_rd_addr];
    end
  end else begin : g_macros
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_W-1:0] wr_data_padded;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [      BANK_W-1:0] wr_bank;
    logic [      BANK_W-1:0] rd_bank;
    logic [      BANK_W-1:0] rd_bank_r;
    logic [    PADDED_W-1:0] bank_rd_data   [BANKS];

    assign wr_data_padded = PADDED_W'(i_wr_data);

    // Address split
    if (BANKS > 1) begin : g_banked
      assign wr_macro_addr = i_wr_addr[MACRO_ADDR_W-1:0];
      assign rd_macro_addr = i_rd_addr[MACRO_ADDR_W-1:0];
      assign wr_bank       = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_bank       = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);
      assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
      assign wr_bank       = '0;
      assign rd_bank       = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_bank_r <= rd_bank;
    end

    // Macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic wr_hit;
      logic rd_hit;

      assign wr_hit = i_wr_en && (wr_bank == BANK_W'(bank));
      assign rd_hit = i_rd_en && (rd_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (wr_hit),
              .ren_in   (rd_hit),
              .waddr_in (wr_macro_addr),
              .raddr_in (rd_macro_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (wr_hit),
              .ren_in   (rd_hit),
              .waddr_in (wr_macro_addr),
              .raddr_in (rd_macro_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (wr_hit),
              .ren_in   (rd_hit),
              .waddr_in (wr_macro_addr),
              .raddr_in (rd_macro_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read bank select
    assign o_rd_data = bank_rd_data[rd_bank_r][WIDTH-1:0];
  end

`else

  // Behavioural array; synthesis maps arrays over 4,096 bits to macros. A read
  // of the address being written returns the old contents.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem[i_rd_addr];
  end

`endif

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

  a_enables_known :
  assert property (@(posedge i_clk) disable iff (!settled) !$isunknown({i_wr_en, i_rd_en}));
  a_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!settled) i_wr_en |-> !$isunknown(i_wr_addr));
  a_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!settled) i_rd_en |-> !$isunknown(i_rd_addr));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_wr_addr_range :
    assert property (@(posedge i_clk) disable iff (!settled)
                     i_wr_en |-> i_wr_addr < ADDR_W'(DEPTH));
    a_rd_addr_range :
    assert property (@(posedge i_clk) disable iff (!settled)
                     i_rd_en |-> i_rd_addr < ADDR_W'(DEPTH));
  end
`endif

endmodule
