// ============================================================================
// kr_cfar_range.sv : range training sums and ranked training cells
// ============================================================================

module kr_cfar_range
  import kr_pkg::*;
#(
    parameter  int ND_MAX    = kr_pkg::ND_MAX,
    parameter  int TRAIN_MAX = 8,
    parameter  int GUARD_MAX = 4,
    parameter  int LANES     = 9,
    parameter  int ROW_W     = $clog2(NR_MAX),
    parameter  int ALIGN_W   = 23,
    parameter  int SUM_W     = 27,
    parameter  int COUNT_W   = 6,
    parameter  int GROUPS    = 3,
    localparam int COL_W     = $clog2(ND_MAX),
    localparam int GROUP_W   = $clog2(GROUPS + 1),
    localparam int POSITIONS = GROUPS * LANES
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Static for the frame
    input  logic [CFAR_TRAIN_R_W-1:0]              i_train,
    input  logic [CFAR_GUARD_R_W-1:0]              i_guard,
    input  logic [ CFAR_RANK_R_W-1:0]              i_rank,
    input  logic [ CFAR_EXTENT_W-1:0]              i_extent,
    input  logic [           ROW_W:0]              i_nr,
    // One group of the column, lanes in row order
    input  logic                                   i_load,
    input  logic [       GROUP_W-1:0]              i_load_group,
    input  logic [        GROUPS-1:0]              i_load_select,
    input  logic [         LANES-1:0][POWER_W-1:0] i_lanes,
    input  logic [           ROW_W:0]              i_sweep,
    input  logic [         COL_W-1:0]              i_col,
    input  logic                                   i_update,
    // Rows of the sweep present in the frame, from the first group on
    output logic [     POSITIONS-1:0]              o_present,
    // Test inputs, valid ten cycles after the first group
    output logic [         SUM_W-1:0]              o_sum_lag,
    output logic [       COUNT_W-1:0]              o_count_lag,
    output logic [         SUM_W-1:0]              o_sum_lead,
    output logic [       COUNT_W-1:0]              o_count_lead,
    output logic [       ALIGN_W-1:0]              o_ordered,
    output logic [       ALIGN_W-1:0]              o_cut,
    output logic [   POWER_EXP_W-1:0]              o_exp
);

  // Position p of a column holds the row at offset p - CENTRE from the cell
  // under test
  localparam int CENTRE = POSITIONS / 2;
  localparam int POS_W = $clog2(POSITIONS + 1);
  localparam int RANK_W = $clog2(2 * TRAIN_MAX);
  localparam int TALLY_W = RANK_W + 1;
  localparam int RANKS_W = POSITIONS * RANK_W;
  localparam int EDGE_W = ROW_W + 3;
  localparam int OUT_DELAY = 7;

  if (CENTRE < TRAIN_MAX + GUARD_MAX + 1) begin : g_positions_check
    $error("a column needs %0d positions", 2 * (TRAIN_MAX + GUARD_MAX + 1) + 1);
  end

  function automatic logic word_below(input logic [POWER_W-1:0] word,
                                      input logic [POWER_W-1:0] other);
    logic [ POWER_EXP_W-1:0] word_exp;
    logic [ POWER_EXP_W-1:0] other_exp;
    logic [POWER_MANT_W-1:0] word_mant;
    logic [POWER_MANT_W-1:0] other_mant;
    {word_exp, word_mant}   = word;
    {other_exp, other_mant} = other;
    if (word_exp != other_exp) return word_exp < other_exp;
    return word_mant < other_mant;
  endfunction

  function automatic logic [RANK_W-1:0] rank_field(input logic [RANKS_W-1:0] ranks,
                                                   input int position);
    if (position >= POSITIONS) return '0;
    return ranks[position*RANK_W+:RANK_W];
  endfunction

  // ==========================================================================
  // Window positions
  // ==========================================================================

  // Between two rows each side loses its farthest or nearest cell and gains
  // one at the other end. Positions are those of the new row, and ranks kept
  // from the row before sit one position higher. The window is static for a
  // frame, so its positions and masks are registered to keep the window
  // arithmetic out of the exponent search.
  logic [POSITIONS-1:0] lag_new_r;
  logic [POSITIONS-1:0] lead_new_r;
  logic [POSITIONS-1:0] stay_r;
  logic [POSITIONS-1:0] test_cells_r;
  logic [    POS_W-1:0] in_lag_pos_r;
  logic [    POS_W-1:0] in_lead_pos_r;
  logic [    POS_W-1:0] out_lag_pos_r;
  logic [    POS_W-1:0] out_lead_pos_r;
  logic [POSITIONS-1:0] in_lag_tap_r;
  logic [POSITIONS-1:0] in_lead_tap_r;

  always_ff @(posedge i_clk) begin
    in_lag_pos_r   <= POS_W'(CENTRE - 1) - POS_W'(i_guard);
    in_lead_pos_r  <= POS_W'(CENTRE) + POS_W'(i_extent);
    out_lag_pos_r  <= POS_W'(CENTRE - 1) - POS_W'(i_extent);
    out_lead_pos_r <= POS_W'(CENTRE) + POS_W'(i_guard);
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < POSITIONS; p++) begin
      lag_new_r[p] <= POS_W'(p) > out_lag_pos_r && POS_W'(p) <= in_lag_pos_r;
      lead_new_r[p] <= POS_W'(p) > out_lead_pos_r && POS_W'(p) <= in_lead_pos_r;
      stay_r[p] <= (POS_W'(p) > out_lag_pos_r && POS_W'(p) < in_lag_pos_r) ||
          (POS_W'(p) > out_lead_pos_r && POS_W'(p) < in_lead_pos_r);
      test_cells_r[p] <= (POS_W'(p) > out_lag_pos_r && POS_W'(p) <= in_lag_pos_r) ||
          (POS_W'(p) > out_lead_pos_r && POS_W'(p) <= in_lead_pos_r) || p == CENTRE;
      in_lag_tap_r[p] <= POS_W'(p) == in_lag_pos_r;
      in_lead_tap_r[p] <= POS_W'(p) == in_lead_pos_r;
    end
  end

  // Row of position p is sweep - extent + p - CENTRE, present when inside the
  // frame
  // Both edges are clipped to the column first, so that each position
  // compares against a short value
  function automatic logic [POS_W-1:0] clip_edge(input logic signed [EDGE_W-1:0] edge_pos);
    if (edge_pos < 0) return '0;
    if (edge_pos > EDGE_W'(POSITIONS)) return POS_W'(POSITIONS);
    return POS_W'(edge_pos);
  endfunction

  function automatic logic [POSITIONS-1:0] present_of(input logic [ROW_W:0] sweep);
    logic signed [   EDGE_W-1:0] low;
    logic signed [   EDGE_W-1:0] high;
    logic        [    POS_W-1:0] low_clip;
    logic        [    POS_W-1:0] high_clip;
    logic        [POSITIONS-1:0] present;
    low       = EDGE_W'(CENTRE) + EDGE_W'(i_extent) - EDGE_W'(sweep);
    high      = low + EDGE_W'(i_nr);
    low_clip  = clip_edge(low);
    high_clip = clip_edge(high);
    for (int p = 0; p < POSITIONS; p++) present[p] = POS_W'(p) >= low_clip && POS_W'(p) < high_clip;
    return present;
  endfunction

  // ==========================================================================
  // Arrival
  // ==========================================================================

  // The common exponent and the entering cells are known once the last group
  // is in, so every group waits three cycles before it is used
  logic [  POSITIONS-1:0] present_now;
  logic [      LANES-1:0] lane_in_test;
  logic [POWER_EXP_W-1:0] column_exp;
  logic [POWER_EXP_W-1:0] exp_run_r;
  logic [    POWER_W-1:0] in_lag_run_r;
  logic [    POWER_W-1:0] in_lead_run_r;
  logic [    POWER_W-1:0] in_lag_word;
  logic [    POWER_W-1:0] in_lead_word;
  logic [    POWER_W-1:0] cut_run_r;
  logic [  POSITIONS-1:0] present_r;
  logic                   last_group;

  // The rows present are taken from the sweep of the cycle before, which is
  // the same sweep for every column that updates ranks or feeds a test, to
  // keep the edge arithmetic out of the exponent search
  logic [  POSITIONS-1:0] present_next_r;

  always_ff @(posedge i_clk) begin
    present_next_r <= present_of(i_sweep);
  end

  assign present_now = present_next_r;
  assign last_group  = i_load && i_load_group == GROUP_W'(2);

  // The largest exponent of the group and of the groups before is found by
  // comparing every pair of inputs at once. The group select comes one-hot
  // from a register, so the lane masks are one gate deep.
  localparam int EXP_INPUTS = LANES + 1;

  logic [EXP_INPUTS-1:0][POWER_EXP_W-1:0] exp_in;
  logic [EXP_INPUTS-1:0][ EXP_INPUTS-1:0] exp_at_least;
  logic [EXP_INPUTS-1:0]                  exp_largest;

  always_comb begin
    in_lag_word  = in_lag_run_r;
    in_lead_word = in_lead_run_r;
    for (int i = 0; i < LANES; i++) begin
      logic lane_in_lag;
      logic lane_in_lead;
      lane_in_test[i] = 1'b0;
      lane_in_lag     = 1'b0;
      lane_in_lead    = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        if (i_load_select[g]) begin
          lane_in_test[i] = lane_in_test[i] | (present_now[LANES*g+i] && test_cells_r[LANES*g+i]);
          lane_in_lag     = lane_in_lag | in_lag_tap_r[LANES*g+i];
          lane_in_lead    = lane_in_lead | in_lead_tap_r[LANES*g+i];
        end
      end
      if (lane_in_lag) in_lag_word = i_lanes[i];
      if (lane_in_lead) in_lead_word = i_lanes[i];
    end
  end

  // Input i is taken when it is above every input before it and not below
  // any input after it, so exactly one input is taken
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      exp_in[i] = lane_in_test[i] ? i_lanes[i][POWER_W-1-:POWER_EXP_W] : '0;
    end
    exp_in[LANES] = i_load_select[0] ? '0 : exp_run_r;
    exp_at_least  = '0;
    for (int i = 0; i < EXP_INPUTS; i++) begin
      for (int j = i + 1; j < EXP_INPUTS; j++) exp_at_least[i][j] = exp_in[i] >= exp_in[j];
    end
    column_exp = '0;
    for (int i = 0; i < EXP_INPUTS; i++) begin
      exp_largest[i] = 1'b1;
      for (int j = 0; j < EXP_INPUTS; j++) begin
        if (j < i) exp_largest[i] = exp_largest[i] && !exp_at_least[j][i];
        if (j > i) exp_largest[i] = exp_largest[i] && exp_at_least[i][j];
      end
      if (exp_largest[i]) column_exp = column_exp | exp_in[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      exp_run_r     <= column_exp;
      in_lag_run_r  <= in_lag_word;
      in_lead_run_r <= in_lead_word;
      if (i_load_group == GROUP_W'(1)) cut_run_r <= i_lanes[CENTRE-LANES];
      if (i_load_group == '0) present_r <= present_now;
    end
  end

  assign o_present = present_r;

  // Ranks of the row before, read while the second group arrives
  logic [RANKS_W-1:0] rank_read;
  logic               rank_write_r;
  logic [  COL_W-1:0] rank_write_col_r;
  logic [RANKS_W-1:0] rank_write_data_r;

  // Loads come on a fixed phase of the four-cycle step, so the write of a
  // column, seven cycles after its first group, never meets a read
  logic               rank_read_en;

  assign rank_read_en = i_load && i_load_group == GROUP_W'(1);

  kr_ram_1rw #(
      .DEPTH(ND_MAX),
      .WIDTH(RANKS_W)
  ) u_ranks (
      .i_clk    (i_clk),
      .i_en     (rank_read_en || rank_write_r),
      .i_wr     (rank_write_r),
      .i_addr   (rank_write_r ? rank_write_col_r : i_col),
      .i_wr_data(rank_write_data_r),
      .o_rd_data(rank_read)
  );

  // Column context, taken with the last group. The window flags, the target
  // rank and the ranks of the leaving cells are formed here from the rows
  // present, which are known from the first group on, so that the rank
  // update starts from registers.
  logic [  POSITIONS-1:0] step_present_r;
  logic [  POSITIONS-1:0] step_stay_r;
  logic [  POSITIONS-1:0] step_train_r;
  logic                   in_lag_valid_r;
  logic                   in_lead_valid_r;
  logic                   out_lag_valid_r;
  logic                   out_lead_valid_r;
  logic [     RANK_W-1:0] out_lag_rank_r;
  logic [     RANK_W-1:0] out_lead_rank_r;
  logic [     RANK_W-1:0] target_rank_r;
  logic [    TALLY_W-1:0] cells;
  logic [     RANK_W-1:0] target_next;
  logic [POWER_EXP_W-1:0] step_exp_r;
  logic [    POWER_W-1:0] step_in_lag_r;
  logic [    POWER_W-1:0] step_in_lead_r;
  logic [    POWER_W-1:0] step_cut_r;
  logic [    RANKS_W-1:0] step_ranks_r;
  logic                   step_update_r;
  logic [      COL_W-1:0] step_col_r;

  assign cells = TALLY_W'($countones(present_r & (lag_new_r | lead_new_r)));
  assign target_next = (TALLY_W'(i_rank) < cells) ? RANK_W'(i_rank) : RANK_W'(cells - TALLY_W'(1));

  always_ff @(posedge i_clk) begin
    if (last_group) begin
      step_present_r   <= present_r;
      step_stay_r      <= present_r & stay_r;
      step_train_r     <= present_r & (lag_new_r | lead_new_r);
      in_lag_valid_r   <= present_r[in_lag_pos_r];
      in_lead_valid_r  <= present_r[in_lead_pos_r];
      out_lag_valid_r  <= present_r[out_lag_pos_r];
      out_lead_valid_r <= present_r[out_lead_pos_r];
      out_lag_rank_r   <= rank_field(rank_read, int'(out_lag_pos_r) + 1);
      out_lead_rank_r  <= rank_field(rank_read, int'(out_lead_pos_r) + 1);
      target_rank_r    <= target_next;
      step_exp_r       <= column_exp;
      step_in_lag_r    <= in_lag_word;
      step_in_lead_r   <= in_lead_word;
      step_cut_r       <= cut_run_r;
      step_ranks_r     <= rank_read;
      step_update_r    <= i_update;
      step_col_r       <= i_col;
    end
  end

  // Groups three cycles late
  logic [2:0]                           load_line_r;
  logic [2:0][GROUP_W-1:0]              group_line_r;
  logic [2:0][  LANES-1:0][POWER_W-1:0] lanes_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_line_r <= '0;
    else load_line_r <= {load_line_r[1:0], i_load};
  end

  always_ff @(posedge i_clk) begin
    group_line_r <= {group_line_r[1:0], i_load_group};
    lanes_line_r <= {lanes_line_r[1:0], i_lanes};
  end

  // ==========================================================================
  // Rank update
  // ==========================================================================

  logic                            process_valid;
  logic [GROUP_W-1:0]              process_group;
  logic [  LANES-1:0][POWER_W-1:0] lane_word;
  logic                            in_lag_valid;
  logic                            in_lead_valid;
  logic                            out_lag_valid;
  logic                            out_lead_valid;
  logic [ RANK_W-1:0]              out_lag_rank;
  logic [ RANK_W-1:0]              out_lead_rank;
  logic [ RANK_W-1:0]              target_rank;
  logic [  LANES-1:0][ RANK_W-1:0] lane_rank;
  logic [  LANES-1:0]              lane_hit;
  logic [  LANES-1:0]              lane_stay;
  logic [  LANES-1:0]              below_lag;
  logic [  LANES-1:0]              below_lead;
  logic [TALLY_W-1:0]              group_below_lag;
  logic [TALLY_W-1:0]              group_below_lead;
  logic [POWER_W-1:0]              group_hit_word;

  assign process_valid = load_line_r[2];
  assign process_group = group_line_r[2];
  assign lane_word = lanes_line_r[2];
  assign in_lag_valid = in_lag_valid_r;
  assign in_lead_valid = in_lead_valid_r;
  assign out_lag_valid = out_lag_valid_r;
  assign out_lead_valid = out_lead_valid_r;
  assign out_lag_rank = out_lag_rank_r;
  assign out_lead_rank = out_lead_rank_r;
  assign target_rank = target_rank_r;

  // Each kept cell moves down for every leaving cell below it and up for
  // every entering cell below it. An entering lag cell is younger than the
  // lag cells and older than the lead cells, and ties go to the older cell.
  always_comb begin
    group_below_lag  = '0;
    group_below_lead = '0;
    group_hit_word   = '0;
    for (int i = 0; i < LANES; i++) begin
      int                position;
      logic [RANK_W-1:0] old_rank;
      logic              tie_younger;
      position = LANES * int'(process_group) + i;
      old_rank = rank_field(step_ranks_r, position + 1);
      tie_younger = position > CENTRE;
      lane_stay[i] = step_stay_r[position];
      below_lag[i] = word_below(step_in_lag_r, lane_word[i]) ||
          (tie_younger && step_in_lag_r == lane_word[i]);
      below_lead[i] = word_below(step_in_lead_r, lane_word[i]);
      lane_rank[i] = old_rank - RANK_W'(out_lag_valid && out_lag_rank < old_rank)
          - RANK_W'(out_lead_valid && out_lead_rank < old_rank)
          + RANK_W'(in_lag_valid && below_lag[i]) + RANK_W'(in_lead_valid && below_lead[i]);
      lane_hit[i] = lane_stay[i] && lane_rank[i] == target_rank;
      group_below_lag += TALLY_W'(lane_stay[i] && !below_lag[i]);
      group_below_lead += TALLY_W'(lane_stay[i] && !below_lead[i]);
      if (lane_hit[i]) group_hit_word = group_hit_word | lane_word[i];
    end
  end

  logic [RANKS_W-1:0] new_ranks_r;
  logic [TALLY_W-1:0] below_lag_r;
  logic [TALLY_W-1:0] below_lead_r;
  logic [POWER_W-1:0] hit_word_r;
  logic               finish_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) finish_r <= 1'b0;
    else finish_r <= process_valid && process_group == GROUP_W'(2);
  end

  always_ff @(posedge i_clk) begin
    if (process_valid) begin
      for (int i = 0; i < LANES; i++) begin
        for (int g = 0; g < 3; g++) begin
          if (process_group == GROUP_W'(g)) new_ranks_r[(LANES*g+i)*RANK_W+:RANK_W] <= lane_rank[i];
        end
      end
      if (process_group == '0) begin
        below_lag_r  <= group_below_lag;
        below_lead_r <= group_below_lead;
        hit_word_r   <= group_hit_word;
      end else begin
        below_lag_r  <= below_lag_r + group_below_lag;
        below_lead_r <= below_lead_r + group_below_lead;
        hit_word_r   <= hit_word_r | group_hit_word;
      end
    end
  end

  // ==========================================================================
  // Entering cells
  // ==========================================================================

  logic                   lead_below_lag_r;
  logic [     RANK_W-1:0] in_lag_rank;
  logic [     RANK_W-1:0] in_lead_rank;
  logic [    POWER_W-1:0] ordered_word_r;
  logic [POWER_EXP_W-1:0] ordered_exp_r;
  logic [    RANKS_W-1:0] written_ranks;

  always_ff @(posedge i_clk) begin
    if (process_valid) lead_below_lag_r <= word_below(step_in_lead_r, step_in_lag_r);
  end

  assign in_lag_rank  = RANK_W'(below_lag_r) + RANK_W'(in_lead_valid && lead_below_lag_r);
  assign in_lead_rank = RANK_W'(below_lead_r) + RANK_W'(in_lag_valid && !lead_below_lag_r);

  always_comb begin
    written_ranks = new_ranks_r;
    written_ranks[int'(in_lag_pos_r)*RANK_W+:RANK_W] = in_lag_rank;
    written_ranks[int'(in_lead_pos_r)*RANK_W+:RANK_W] = in_lead_rank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rank_write_r <= 1'b0;
    else rank_write_r <= finish_r && step_update_r;
  end

  always_ff @(posedge i_clk) begin
    if (finish_r) begin
      rank_write_col_r  <= step_col_r;
      rank_write_data_r <= written_ranks;
      ordered_exp_r     <= step_exp_r;
      if (in_lag_valid && in_lag_rank == target_rank) ordered_word_r <= step_in_lag_r;
      else if (in_lead_valid && in_lead_rank == target_rank) ordered_word_r <= step_in_lead_r;
      else ordered_word_r <= hit_word_r;
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  // Group 0 holds lag cells only and group 2 lead cells only. In group 1,
  // lanes 0 to 3 are lag cells, lane 4 is the CUT and lanes 5 to 8 are lead
  // cells. One tree of one add a stage therefore serves both sides, with the
  // training values registered after alignment. Group 1 is split after the
  // third level: its lead half joins group 2 in the third level, and its lag
  // half joins group 0 in the fourth, so each side leaves the tree complete.
  localparam int LEVEL_1_W = ALIGN_W + 1;
  localparam int LEVEL_2_W = ALIGN_W + 2;
  localparam int LEVEL_3_W = ALIGN_W + 3;
  localparam int SPLIT_LANE = LANES / 2;
  localparam int TREE_STAGES = 5;

  if (LANES != 9 || CENTRE != LANES + SPLIT_LANE) begin : g_tree_check
    $error("the sum tree is built for nine lanes around the CUT");
  end

  logic [LANES-1:0][ALIGN_W-1:0] lane_value;
  logic [LANES-1:0][ALIGN_W-1:0] lane_train;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    kr_cfar_align #(
        .ALIGN_W(ALIGN_W)
    ) u_align (
        .i_word (lane_word[i]),
        .i_exp  (step_exp_r),
        .o_value(lane_value[i])
    );

    logic lane_used;

    assign lane_used = step_train_r[LANES*int'(process_group)+i];
    assign lane_train[i] = lane_used ? lane_value[i] : '0;
  end

  // Group of each tree level
  logic [TREE_STAGES-1:0]              tree_valid_r;
  logic [TREE_STAGES-1:0][GROUP_W-1:0] tree_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tree_valid_r <= '0;
    else tree_valid_r <= {tree_valid_r[TREE_STAGES-2:0], process_valid};
  end

  always_ff @(posedge i_clk) begin
    tree_group_r <= {tree_group_r[TREE_STAGES-2:0], process_group};
  end

  // Tree levels
  logic [    LANES-1:0][  ALIGN_W-1:0] train_r;
  logic [          3:0][LEVEL_1_W-1:0] pair_r;
  logic [  ALIGN_W-1:0]                split_1_r;
  logic [LEVEL_2_W-1:0]                low_2_r;
  logic [LEVEL_2_W-1:0]                high_2_r;
  logic [  ALIGN_W-1:0]                split_2_r;
  logic [LEVEL_3_W-1:0]                low_3_r;
  logic [LEVEL_3_W-1:0]                high_3_r;
  logic [    SUM_W-1:0]                group_4_r;
  logic [    SUM_W-1:0]                sum_lag_r;
  logic                                lead_join;
  logic                                lag_join;

  assign lead_join = tree_group_r[2] == GROUP_W'(2);
  assign lag_join  = tree_group_r[3] == GROUP_W'(1);

  always_ff @(posedge i_clk) begin
    train_r   <= lane_train;
    pair_r[0] <= LEVEL_1_W'(train_r[0]) + LEVEL_1_W'(train_r[1]);
    pair_r[1] <= LEVEL_1_W'(train_r[2]) + LEVEL_1_W'(train_r[3]);
    pair_r[2] <= LEVEL_1_W'(train_r[5]) + LEVEL_1_W'(train_r[6]);
    pair_r[3] <= LEVEL_1_W'(train_r[7]) + LEVEL_1_W'(train_r[8]);
    split_1_r <= train_r[SPLIT_LANE];
    low_2_r   <= LEVEL_2_W'(pair_r[0]) + LEVEL_2_W'(pair_r[1]);
    high_2_r  <= LEVEL_2_W'(pair_r[2]) + LEVEL_2_W'(pair_r[3]);
    split_2_r <= split_1_r;
    low_3_r   <= LEVEL_3_W'(low_2_r) + LEVEL_3_W'(split_2_r);
    high_3_r  <= LEVEL_3_W'(high_2_r) + (lead_join ? high_3_r : '0);
    group_4_r <= SUM_W'(low_3_r) + (lag_join ? group_4_r : SUM_W'(high_3_r));
  end

  // The lag sum leaves the fourth level one cycle before the lead sum and is
  // held for it. The lead sum is read from the fourth level in the one cycle
  // that the threshold takes it.
  always_ff @(posedge i_clk) begin
    if (tree_valid_r[TREE_STAGES-1] && tree_group_r[TREE_STAGES-1] == GROUP_W'(1)) begin
      sum_lag_r <= group_4_r;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The CUT, exponent and counts wait for the sums
  typedef struct packed {
    logic [ALIGN_W-1:0]     cut;
    logic [POWER_EXP_W-1:0] exp;
    logic [COUNT_W-1:0]     count_lag;
    logic [COUNT_W-1:0]     count_lead;
  } side_t;

  logic  [ALIGN_W-1:0] cut_value;
  logic  [ALIGN_W-1:0] ordered_value;
  logic  [ALIGN_W-1:0] ordered_value_r;
  side_t               side_line_r     [OUT_DELAY];
  logic  [ALIGN_W-1:0] ordered_line_r  [        2];

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_cut (
      .i_word (step_cut_r),
      .i_exp  (step_exp_r),
      .o_value(cut_value)
  );

  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_ordered (
      .i_word (ordered_word_r),
      .i_exp  (ordered_exp_r),
      .o_value(ordered_value)
  );

  always_ff @(posedge i_clk) begin
    side_line_r[0] <= '{
        cut: cut_value,
        exp: step_exp_r,
        count_lag: COUNT_W'($countones(step_present_r & lag_new_r)),
        count_lead: COUNT_W'($countones(step_present_r & lead_new_r))
    };
    for (int k = 1; k < OUT_DELAY; k++) side_line_r[k] <= side_line_r[k-1];
    ordered_value_r   <= ordered_value;
    ordered_line_r[0] <= ordered_value_r;
    ordered_line_r[1] <= ordered_line_r[0];
  end

  assign o_sum_lag    = sum_lag_r;
  assign o_sum_lead   = group_4_r;
  assign o_count_lag  = side_line_r[OUT_DELAY-1].count_lag;
  assign o_count_lead = side_line_r[OUT_DELAY-1].count_lead;
  assign o_cut        = side_line_r[OUT_DELAY-1].cut;
  assign o_exp        = side_line_r[OUT_DELAY-1].exp;
  assign o_ordered    = ordered_line_r[1];

  // Assertions
`ifndef SYNTHESIS
  // An abort may cut a column short, so only the order of groups is checked
  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && i_load_group != '0 |-> $past(
      i_load
  ) && i_load_group == $past(
      i_load_group
  ) + GROUP_W'(1));
  a_rank_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rank_read_en && rank_write_r));
  a_window_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load |-> i_train >= 4'd1 && i_train <= 4'(TRAIN_MAX)
                              && i_guard <= 3'(GUARD_MAX)
                              && i_extent == CFAR_EXTENT_W'(i_train) + CFAR_EXTENT_W'(i_guard));
  logic [TALLY_W-1:0] hits_r;

  always_ff @(posedge i_clk) begin
    if (process_valid) begin
      hits_r <= (process_group == '0 ? '0 : hits_r) + TALLY_W'($countones(lane_hit));
    end
  end

  a_one_ranked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   finish_r && step_update_r |-> hits_r + TALLY_W'(in_lag_valid && in_lag_rank == target_rank)
                                + TALLY_W'(in_lead_valid && in_lead_rank == target_rank)
                                == TALLY_W'(1));
`endif

endmodule
