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

endmodule
