// ============================================================================
// kr_cfar_os_rank.sv : ranked value of unsorted training cells
// ============================================================================

module kr_cfar_os_rank #(
    parameter int COUNT  = 16,
    parameter int KEY_W  = 24,
    parameter int RANK_W = 5
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic [ COUNT-1:0][KEY_W-1:0] i_keys,
    input  logic [RANK_W-1:0]            i_rank,
    output logic [ KEY_W-2:0]            o_value
);

  // ==========================================================================
  // Pairwise compare
  // ==========================================================================

  // later_below_r[i][j], for i < j, is set when key j sorts below key i. Equal
  // keys keep their input order.
  logic [ COUNT-1:0][COUNT-1:0] later_below_r;
  logic [ COUNT-1:0][KEY_W-1:0] keys_r;
  logic [RANK_W-1:0]            rank_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < COUNT; i++) begin
      for (int j = 0; j < COUNT; j++) begin
        if (i < j) later_below_r[i][j] <= i_keys[j] < i_keys[i];
        else later_below_r[i][j] <= 1'b0;
      end
    end
    keys_r <= i_keys;
    rank_r <= i_rank;
  end

  // ==========================================================================
  // Positions
  // ==========================================================================

  logic [COUNT-1:0][ RANK_W:0] position;
  logic [COUNT-1:0]            hit_r;
  logic [COUNT-1:0][KEY_W-2:0] hold_r;

  // Counts are summed as balanced trees to keep the stage short
  function automatic logic [RANK_W:0] count_ones(input logic [COUNT-1:0] bits);
    logic [RANK_W:0] node[2*COUNT];
    node[0] = '0;
    for (int i = 0; i < COUNT; i++) node[COUNT+i] = (RANK_W + 1)'(bits[i]);
    for (int i = COUNT - 1; i >= 1; i--) node[i] = node[2*i] + node[2*i+1];
    return node[1];
  endfunction

  logic [COUNT-1:0][COUNT-1:0] sorts_before;

  // Key j sorts ahead of key i
  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      for (int j = 0; j < COUNT; j++) begin
        if (i < j) sorts_before[i][j] = later_below_r[i][j];
        else if (j < i) sorts_before[i][j] = !later_below_r[j][i];
        else sorts_before[i][j] = 1'b0;
      end
      position[i] = count_ones(sorts_before[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < COUNT; i++) begin
      hit_r[i] <= position[i] == (RANK_W + 1)'(rank_r) && !(&keys_r[i]);
    end
    for (int i = 0; i < COUNT; i++) hold_r[i] <= keys_r[i][KEY_W-2:0];
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  logic [COUNT-1:0][KEY_W-2:0] hit_value;
  logic [KEY_W-2:0]            value_nxt;

  function automatic logic [KEY_W-2:0] or_tree(input logic [COUNT-1:0][KEY_W-2:0] values);
    logic [KEY_W-2:0] node[2*COUNT];
    node[0] = '0;
    for (int i = 0; i < COUNT; i++) node[COUNT+i] = values[i];
    for (int i = COUNT - 1; i >= 1; i--) node[i] = node[2*i] | node[2*i+1];
    return node[1];
  endfunction

  always_comb begin
    for (int i = 0; i < COUNT; i++) hit_value[i] = hit_r[i] ? hold_r[i] : '0;
    value_nxt = or_tree(hit_value);
  end

  always_ff @(posedge i_clk) begin
    o_value <= value_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot0(hit_r));
`endif

endmodule
