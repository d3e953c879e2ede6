// ============================================================================
// kr_ram_macro.sv : one-port fakeram macro or its model
// ============================================================================

module kr_ram_macro #(
    parameter int WORDS  = 2048,
    parameter int BITS   = 39,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [  BITS-1:0] i_wr_data,
    output logic [  BITS-1:0] o_rd_data
);

  if (2 ** ADDR_W < WORDS) begin : g_addr_check
    $error("kr_ram_macro: ADDR_W does not cover WORDS");
  end

  // Platform geometries
  localparam bit KNOWN = (WORDS == 2048 && BITS == 39) || (WORDS == 256 && BITS == 256) ||
                         (WORDS == 256 && BITS == 128) || (WORDS == 256 && BITS == 64) ||
                         (WORDS == 256 && BITS == 32) || (WORDS == 128 && BITS == 64);

  if (!KNOWN) begin : g_unknown
    $error("kr_ram_macro: no platform cell of %0d x %0d", WORDS, BITS);
  end

`ifdef KR_SYN_FAKERAM

  // ==========================================================================
  // Platform cells
  // ==========================================================================

  if (WORDS == 2048 && BITS == 39) begin : g_2048x39
    fakeram7_2048x39 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (WORDS == 256 && BITS == 256) begin : g_256x256
    fakeram7_256x256 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (WORDS == 256 && BITS == 128) begin : g_256x128
    fakeram_256x128 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (WORDS == 256 && BITS == 64) begin : g_256x64
    fakeram_256x64 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (WORDS == 256 && BITS == 32) begin : g_256x32
    fakeram7_256x32 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else begin : g_128x64
    fakeram7_128x64 u_cell (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end

`else

  // ==========================================================================
  // Simulation model
  // ==========================================================================

  kr_sram_model #(
      .WORDS (WORDS),
      .BITS  (BITS),
      .ADDR_W(ADDR_W)
  ) u_cell (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_wr),
      .addr_in(i_addr),
      .wd_in  (i_wr_data),
      .rd_out (o_rd_data)
  );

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

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!settled) !$isunknown(i_en));
  a_access_known :
  assert property (@(posedge i_clk) disable iff (!settled) i_en |-> !$isunknown({i_wr, i_addr}));

  if (WORDS < 2 ** ADDR_W) begin : g_range
    a_addr_range :
    assert property (@(posedge i_clk) disable iff (!settled) i_en |-> i_addr < ADDR_W'(WORDS));
  end
`endif

endmodule
