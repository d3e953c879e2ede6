// ============================================================================
// kr_cfar_os_merge.sv : ranked value of two sorted arrays
// ============================================================================

module kr_cfar_os_merge #(
    parameter int DEPTH  = 16,
    parameter int KEY_W  = 24,
    parameter int RANK_W = 6
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic [ DEPTH-1:0][KEY_W-1:0] i_lag,
    input  logic [ DEPTH-1:0][KEY_W-1:0] i_lead,
    input  logic [RANK_W-1:0]            i_rank,
    output logic [ KEY_W-2:0]            o_value
);

  // ==========================================================================
  // Pairwise compare
  // ==========================================================================

  // lead_below_r[i][j] is set when lead key j sorts before lag key i. Ties put
  // the lag key first, so every valid key gets its own merged position.
  logic [DEPTH-1:0][DEPTH-1:0] lead_below_r;
  logic [DEPTH-1:0][KEY_W-1:0] lag_r;
  logic [DEPTH-1:0][KEY_W-1:0] lead_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        lead_below_r[i][j] <= i_lead[j] < i_lag[i];
      end
    end
    lag_r  <= i_lag;
    lead_r <= i_lead;
  end

  // ==========================================================================
  // Merged positions
  // ==========================================================================

  logic [DEPTH-1:0][RANK_W-1:0] lag_position;
  logic [DEPTH-1:0][RANK_W-1:0] lead_position;
  logic [DEPTH-1:0]             lag_hit_r;
  logic [DEPTH-1:0]             lead_hit_r;
  logic [DEPTH-1:0][ KEY_W-2:0] lag_hold_r;
  logic [DEPTH-1:0][ KEY_W-2:0] lead_hold_r;

  // Counts are summed as balanced trees to keep the stage short
  function automatic logic [RANK_W-1:0] count_ones(input logic [DEPTH-1:0] bits);
    logic [RANK_W-1:0] node[2*DEPTH];
    node[0] = '0;
    for (int i = 0; i < DEPTH; i++) node[DEPTH+i] = RANK_W'(bits[i]);
    for (int i = DEPTH - 1; i >= 1; i--) node[i] = node[2*i] + node[2*i+1];
    return node[1];
  endfunction

  logic [DEPTH-1:0][DEPTH-1:0] lag_not_below;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) lag_not_below[j][i] = !lead_below_r[i][j];
    end
    for (int i = 0; i < DEPTH; i++) begin
      lag_position[i]  = RANK_W'(i) + count_ones(lead_below_r[i]);
      lead_position[i] = RANK_W'(i) + count_ones(lag_not_below[i]);
    end
  end

  // Only keys present can match, because the rank is below the cell count
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      lag_hit_r[i]  <= lag_position[i] == i_rank && !(&lag_r[i]);
      lead_hit_r[i] <= lead_position[i] == i_rank && !(&lead_r[i]);
    end
    for (int i = 0; i < DEPTH; i++) begin
      lag_hold_r[i]  <= lag_r[i][KEY_W-2:0];
      lead_hold_r[i] <= lead_r[i][KEY_W-2:0];
    end
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  logic [2*DEPTH-1:0][KEY_W-2:0] hit_value;
  logic [  KEY_W-2:0]            value_nxt;

  function automatic logic [KEY_W-2:0] or_tree(input logic [2*DEPTH-1:0][KEY_W-2:0] values);
    logic [KEY_W-2:0] node[4*DEPTH];
    node[0] = '0;
    for (int i = 0; i < 2 * DEPTH; i++) node[2*DEPTH+i] = values[i];
    for (int i = 2 * DEPTH - 1; i >= 1; i--) node[i] = node[2*i] | node[2*i+1];
    return node[1];
  endfunction

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      hit_value[i]       = lag_hit_r[i] ? lag_hold_r[i] : '0;
      hit_value[DEPTH+i] = lead_hit_r[i] ? lead_hold_r[i] : '0;
    end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot0(
      {lag_hit_r, lead_hit_r}
  ));
`endif

endmodule
