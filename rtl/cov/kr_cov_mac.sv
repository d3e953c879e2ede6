// ============================================================================
// kr_cov_mac.sv : covariance multiply-accumulate units
// ============================================================================

module kr_cov_mac #(
    parameter int NMAC   = 4,
    parameter int SMP_W  = 18,
    parameter int ACC_W  = 48,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    // Pair issue, one pair per unit
    input  logic                     i_issue,
    input  logic                     i_first,
    input  logic        [ADDR_W-1:0] i_addr,
    input  logic signed [ SMP_W-1:0] i_a_re   [NMAC],
    input  logic signed [ SMP_W-1:0] i_a_im   [NMAC],
    input  logic signed [ SMP_W-1:0] i_b_re   [NMAC],
    input  logic signed [ SMP_W-1:0] i_b_im   [NMAC],
    // Read-out
    input  logic                     i_rd_en,
    input  logic        [ADDR_W-1:0] i_rd_addr,
    output logic        [ ACC_W-1:0] o_rd_data[NMAC],
    output logic                     o_busy
);

  localparam int PROD_W = 2 * SMP_W;
  localparam int RAM_W = NMAC * ACC_W;

  // Pipeline stages of a pair
  localparam int READ_STAGE = 2;
  localparam int ACC_STAGE = 4;
  localparam int WRITE_STAGE = 6;
  localparam int STAGES = WRITE_STAGE + 1;

  // Multiply split into the upper and lower halves of both operands
  localparam int SPLIT = SMP_W / 2;
  localparam int UPPER_W = SMP_W - SPLIT;
  localparam int HH_W = 2 * UPPER_W;
  localparam int CROSS_W = UPPER_W + SPLIT + 1;
  localparam int LL_W = 2 * SPLIT;
  localparam int UPPER_PROD_W = PROD_W - SPLIT;

  // Product sum and accumulation split below the middle, to shorten the
  // carry chains of the low adds, which have the least slack
  localparam int LOW_W = 20;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam int PHI_W = PROD_W - LOW_W;
  localparam int SHI_W = PHI_W + 2;

  // The cross products are added in the product stage up to bit LOW_W only,
  // and above it in the next stage, beside the low product sum
  localparam int ULO_W = LOW_W - SPLIT;
  localparam int UCARRY_W = 2;

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  // Every unit takes a pair in the same cycle and writes the same word, so
  // one control pipeline and one RAM word serve all of them.
  logic              valid_r     [       STAGES];
  logic              first_r     [ACC_STAGE + 1];
  logic [ADDR_W-1:0] addr_r      [       STAGES];
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ RAM_W-1:0] ram_rd_data;
  logic [ RAM_W-1:0] acc_old_r;
  logic [ RAM_W-1:0] ram_wr_data;

  always_comb begin
    o_busy = 1'b0;
    for (int k = 0; k < STAGES; k++) o_busy = o_busy || valid_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int k = 0; k < STAGES; k++) valid_r[k] <= 1'b0;
    end else begin
      valid_r[0] <= i_issue;
      for (int k = 1; k < STAGES; k++) valid_r[k] <= valid_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    first_r[0] <= i_first;
    addr_r[0]  <= i_addr;
    for (int k = 1; k <= ACC_STAGE; k++) first_r[k] <= first_r[k-1];
    for (int k = 1; k < STAGES; k++) addr_r[k] <= addr_r[k-1];
  end

  // The register file output is registered before the accumulation add
  always_ff @(posedge i_clk) begin
    acc_old_r <= ram_rd_data;
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  for (genvar u = 0; u < NMAC; u++) begin : g_unit
    logic signed [         SMP_W-1:0] a_re_r;
    logic signed [         SMP_W-1:0] a_im_r;
    logic signed [         SMP_W-1:0] b_re_r;
    logic signed [         SMP_W-1:0] b_im_r;
    logic signed [          HH_W-1:0] part_re_hh_r;
    logic signed [          HH_W-1:0] part_im_hh_r;
    logic signed [       CROSS_W-1:0] part_re_hl_r;
    logic signed [       CROSS_W-1:0] part_im_hl_r;
    logic signed [       CROSS_W-1:0] part_re_lh_r;
    logic signed [       CROSS_W-1:0] part_im_lh_r;
    logic        [          LL_W-1:0] part_re_ll_r;
    logic        [          LL_W-1:0] part_im_ll_r;
    logic        [  UPPER_PROD_W-1:0] upper_base_re;
    logic        [  UPPER_PROD_W-1:0] upper_base_im;
    logic        [  UPPER_PROD_W-1:0] cross_hl_re;
    logic        [  UPPER_PROD_W-1:0] cross_hl_im;
    logic        [  UPPER_PROD_W-1:0] cross_lh_re;
    logic        [  UPPER_PROD_W-1:0] cross_lh_im;
    logic        [ULO_W+UCARRY_W-1:0] upper_lo_re;
    logic        [ULO_W+UCARRY_W-1:0] upper_lo_im;
    logic        [         LOW_W-1:0] prod_re_lo_r;
    logic        [         LOW_W-1:0] prod_im_lo_r;
    logic        [      UCARRY_W-1:0] carry_re_r;
    logic        [      UCARRY_W-1:0] carry_im_r;
    logic        [         PHI_W-1:0] base_re_hi_r;
    logic        [         PHI_W-1:0] base_im_hi_r;
    logic        [         PHI_W-1:0] hl_re_hi_r;
    logic        [         PHI_W-1:0] hl_im_hi_r;
    logic        [         PHI_W-1:0] lh_re_hi_r;
    logic        [         PHI_W-1:0] lh_im_hi_r;
    logic        [           LOW_W:0] sum_lo_r;
    logic        [         LOW_W-1:0] sum_lo_d_r;
    logic signed [         SHI_W-1:0] sum_hi_d_r;
    logic signed [         PHI_W-1:0] prod_re_hi_r;
    logic signed [         PHI_W-1:0] prod_im_hi_r;
    logic signed [         SHI_W-1:0] sum_hi_r;
    logic        [           LOW_W:0] acc_lo_r;
    logic signed [        HIGH_W-1:0] acc_hi_r;
    logic        [         ACC_W-1:0] acc_new_r;
    logic        [         ACC_W-1:0] acc_old;

    // Operands
    always_ff @(posedge i_clk) begin
      a_re_r <= i_a_re[u];
      a_im_r <= i_a_im[u];
      b_re_r <= i_b_re[u];
      b_im_r <= i_b_im[u];
    end

    // Products in two stages, four 9x9 partial products by the signed upper
    // and unsigned lower halves of both operands, then their sum
    always_ff @(posedge i_clk) begin
      part_re_hh_r <= $signed(a_re_r[SMP_W-1:SPLIT]) * $signed(b_re_r[SMP_W-1:SPLIT]);
      part_im_hh_r <= $signed(a_im_r[SMP_W-1:SPLIT]) * $signed(b_im_r[SMP_W-1:SPLIT]);
      part_re_hl_r <= $signed(a_re_r[SMP_W-1:SPLIT]) * $signed({1'b0, b_re_r[SPLIT-1:0]});
      part_im_hl_r <= $signed(a_im_r[SMP_W-1:SPLIT]) * $signed({1'b0, b_im_r[SPLIT-1:0]});
      part_re_lh_r <= $signed({1'b0, a_re_r[SPLIT-1:0]}) * $signed(b_re_r[SMP_W-1:SPLIT]);
      part_im_lh_r <= $signed({1'b0, a_im_r[SPLIT-1:0]}) * $signed(b_im_r[SMP_W-1:SPLIT]);
      part_re_ll_r <= a_re_r[SPLIT-1:0] * b_re_r[SPLIT-1:0];
      part_im_ll_r <= a_im_r[SPLIT-1:0] * b_im_r[SPLIT-1:0];
    end

    // The upper and lower products do not overlap, so they are placed side
    // by side and only the cross products are added above bit SPLIT
    assign upper_base_re = {part_re_hh_r, part_re_ll_r[LL_W-1:SPLIT]};
    assign upper_base_im = {part_im_hh_r, part_im_ll_r[LL_W-1:SPLIT]};
    assign cross_hl_re = UPPER_PROD_W'(part_re_hl_r);
    assign cross_hl_im = UPPER_PROD_W'(part_im_hl_r);
    assign cross_lh_re = UPPER_PROD_W'(part_re_lh_r);
    assign cross_lh_im = UPPER_PROD_W'(part_im_lh_r);

    // Product up to bit LOW_W
    assign upper_lo_re = (ULO_W + UCARRY_W)'(upper_base_re[ULO_W-1:0]) +
        (ULO_W + UCARRY_W)'(cross_hl_re[ULO_W-1:0]) + (ULO_W + UCARRY_W)'(cross_lh_re[ULO_W-1:0]);
    assign upper_lo_im = (ULO_W + UCARRY_W)'(upper_base_im[ULO_W-1:0]) +
        (ULO_W + UCARRY_W)'(cross_hl_im[ULO_W-1:0]) + (ULO_W + UCARRY_W)'(cross_lh_im[ULO_W-1:0]);

    always_ff @(posedge i_clk) begin
      prod_re_lo_r <= {upper_lo_re[ULO_W-1:0], part_re_ll_r[SPLIT-1:0]};
      prod_im_lo_r <= {upper_lo_im[ULO_W-1:0], part_im_ll_r[SPLIT-1:0]};
      carry_re_r   <= upper_lo_re[ULO_W+:UCARRY_W];
      carry_im_r   <= upper_lo_im[ULO_W+:UCARRY_W];
      base_re_hi_r <= upper_base_re[UPPER_PROD_W-1:ULO_W];
      base_im_hi_r <= upper_base_im[UPPER_PROD_W-1:ULO_W];
      hl_re_hi_r   <= cross_hl_re[UPPER_PROD_W-1:ULO_W];
      hl_im_hi_r   <= cross_hl_im[UPPER_PROD_W-1:ULO_W];
      lh_re_hi_r   <= cross_lh_re[UPPER_PROD_W-1:ULO_W];
      lh_im_hi_r   <= cross_lh_im[UPPER_PROD_W-1:ULO_W];
    end

    // Product sum low part, and the product above bit LOW_W
    always_ff @(posedge i_clk) begin
      sum_lo_r     <= {1'b0, prod_re_lo_r} + {1'b0, prod_im_lo_r};
      prod_re_hi_r <= base_re_hi_r + hl_re_hi_r + lh_re_hi_r + PHI_W'(carry_re_r);
      prod_im_hi_r <= base_im_hi_r + hl_im_hi_r + lh_im_hi_r + PHI_W'(carry_im_r);
    end

    always_ff @(posedge i_clk) begin
      sum_hi_r   <= SHI_W'(prod_re_hi_r) + SHI_W'(prod_im_hi_r) + SHI_W'(sum_lo_r[LOW_W]);
      sum_lo_d_r <= sum_lo_r[LOW_W-1:0];
    end

    // Accumulation, low then high part
    assign acc_old = first_r[ACC_STAGE] ? '0 : acc_old_r[u*ACC_W+:ACC_W];

    always_ff @(posedge i_clk) begin
      sum_hi_d_r <= sum_hi_r;
      acc_lo_r   <= {1'b0, acc_old[LOW_W-1:0]} + {1'b0, sum_lo_d_r};
      acc_hi_r   <= acc_old[ACC_W-1:LOW_W];
    end

    always_ff @(posedge i_clk) begin
      acc_new_r[LOW_W-1:0] <= acc_lo_r[LOW_W-1:0];
      acc_new_r[ACC_W-1:LOW_W] <= acc_hi_r + HIGH_W'(sum_hi_d_r) + HIGH_W'(acc_lo_r[LOW_W]);
    end

    assign ram_wr_data[u*ACC_W+:ACC_W] = acc_new_r;
    assign o_rd_data[u] = ram_rd_data[u*ACC_W+:ACC_W];
  end

  // ==========================================================================
  // Accumulator RAM
  // ==========================================================================

  assign ram_rd_en   = (valid_r[READ_STAGE] && !first_r[READ_STAGE]) || i_rd_en;
  assign ram_rd_addr = valid_r[READ_STAGE] ? addr_r[READ_STAGE] : i_rd_addr;

  kr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_acc_ram (
      .i_clk    (i_clk),
      .i_wr_en  (valid_r[WRITE_STAGE]),
      .i_wr_addr(addr_r[WRITE_STAGE]),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Assertions
`ifndef SYNTHESIS
  a_readout_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !valid_r[READ_STAGE]);
  for (genvar k = READ_STAGE + 1; k <= WRITE_STAGE; k++) begin : g_rmw_check
    a_no_rmw_overlap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[READ_STAGE] && !first_r[READ_STAGE] |->
                     !(valid_r[k] && addr_r[k] == addr_r[READ_STAGE]));
  end
`endif

endmodule
