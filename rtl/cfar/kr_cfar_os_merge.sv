// ============================================================================
// kr_cfar_os_merge.sv : ranked value of two sorted arrays
// ============================================================================

module kr_cfar_os_merge #(
    parameter int DEPTH  = 16,
    parameter int KEY_W  = 24,
    parameter int RANK_W = 6,
    parameter int PASSES = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic [ DEPTH-1:0][KEY_W-1:0] i_lag,
    input  logic [ DEPTH-1:0][KEY_W-1:0] i_lead,
    input  logic [RANK_W-1:0]            i_rank,
    output logic [ KEY_W-2:0]            o_value
);

  localparam int GROUP = DEPTH / PASSES;
  localparam int PASS_W = $clog2(PASSES);
  localparam int INDEX_W = $clog2(DEPTH);

  // ==========================================================================
  // Capture
  // ==========================================================================

  // Both arrays are held while one group of lag keys a cycle is compared with
  // every lead key
  logic                         busy_r;
  logic [PASS_W-1:0]            pass_r;
  logic [ DEPTH-1:0][KEY_W-1:0] lag_r;
  logic [ DEPTH-1:0][KEY_W-1:0] lead_r;
  logic [RANK_W-1:0]            rank_r;
  logic                         last_pass;

  assign last_pass = busy_r && pass_r == PASS_W'(PASSES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      pass_r <= '0;
    end else if (i_valid) begin
      busy_r <= 1'b1;
      pass_r <= '0;
    end else if (busy_r) begin
      busy_r <= !last_pass;
      pass_r <= pass_r + PASS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      lag_r  <= i_lag;
      lead_r <= i_lead;
      rank_r <= i_rank;
    end
  end

  // ==========================================================================
  // Pass compare
  // ==========================================================================

  // below_1_r[i][j] is set when lead key j sorts before lag key i of the
  // group. Ties put the lag key first, so every valid key gets its own merged
  // position.
  logic                         pass_1_r;
  logic                         first_1_r;
  logic                         last_1_r;
  logic [PASS_W-1:0]            group_1_r;
  logic [ GROUP-1:0][DEPTH-1:0] below_1_r;
  logic [ GROUP-1:0][KEY_W-1:0] key_1_r;
  logic [RANK_W-1:0]            rank_1_r;
  logic [ DEPTH-1:0][KEY_W-2:0] lead_hold_r;
  logic [ GROUP-1:0][KEY_W-1:0] group_lag;

  always_comb begin
    for (int i = 0; i < GROUP; i++) group_lag[i] = lag_r[GROUP*int'(pass_r)+i];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_1_r <= 1'b0;
    else pass_1_r <= busy_r;
  end

  always_ff @(posedge i_clk) begin
    first_1_r <= pass_r == '0;
    last_1_r  <= last_pass;
    group_1_r <= pass_r;
    rank_1_r  <= rank_r;
    for (int i = 0; i < GROUP; i++) begin
      for (int j = 0; j < DEPTH; j++) below_1_r[i][j] <= lead_r[j] < group_lag[i];
    end
    key_1_r <= group_lag;
  end

  // The next capture may replace lead_r right after the last pass
  always_ff @(posedge i_clk) begin
    if (last_pass) begin
      for (int j = 0; j < DEPTH; j++) lead_hold_r[j] <= lead_r[j][KEY_W-2:0];
    end
  end

  // ==========================================================================
  // Lag positions
  // ==========================================================================

  // Counts are summed as balanced trees to keep the stage short
  function automatic logic [RANK_W-1:0] count_ones(input logic [DEPTH-1:0] bits);
    logic [RANK_W-1:0] node[2*DEPTH];
    node[0] = '0;
    for (int i = 0; i < DEPTH; i++) node[DEPTH+i] = RANK_W'(bits[i]);
    for (int i = DEPTH - 1; i >= 1; i--) node[i] = node[2*i] + node[2*i+1];
    return node[1];
  endfunction

  logic [ GROUP-1:0][RANK_W-1:0] lag_position;
  logic [RANK_W-1:0]             lag_ahead;
  logic                          done_2_r;
  logic [RANK_W-1:0]             rank_2_r;
  logic [RANK_W-1:0]             lag_ahead_2_r;
  logic                          lag_hit_2_r;
  logic [ KEY_W-2:0]             lag_value_2_r;

  // Only keys present can match, because the rank is below the cell count,
  // and an empty lag key always sorts past the rank
  always_comb begin
    lag_ahead = '0;
    for (int i = 0; i < GROUP; i++) begin
      lag_position[i] = RANK_W'(GROUP * int'(group_1_r) + i) + count_ones(below_1_r[i]);
      lag_ahead += RANK_W'(lag_position[i] < rank_1_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_2_r <= 1'b0;
    else done_2_r <= pass_1_r && last_1_r;
  end

  always_ff @(posedge i_clk) begin
    if (pass_1_r) begin
      rank_2_r <= rank_1_r;
      if (first_1_r) begin
        lag_ahead_2_r <= lag_ahead;
        lag_hit_2_r   <= 1'b0;
        lag_value_2_r <= '0;
      end else begin
        lag_ahead_2_r <= lag_ahead_2_r + lag_ahead;
      end
      for (int i = 0; i < GROUP; i++) begin
        if (lag_position[i] == rank_1_r && !(&key_1_r[i])) begin
          lag_hit_2_r   <= 1'b1;
          lag_value_2_r <= key_1_r[i][KEY_W-2:0];
        end
      end
    end
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  // Without a lag key at the rank, the ranked key is the lead key that has
  // every lag key ahead of the rank before it
  logic [RANK_W-1:0] lead_index;

  assign lead_index = rank_2_r - lag_ahead_2_r;

  always_ff @(posedge i_clk) begin
    if (done_2_r) begin
      o_value <= lag_hit_2_r ? lag_value_2_r : lead_hold_r[INDEX_W'(lead_index)];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r || last_pass);
  a_lead_in_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_2_r && !lag_hit_2_r |-> lead_index < RANK_W'(DEPTH));
`endif

endmodule
