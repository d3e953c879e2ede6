// ============================================================================
// kr_cfar_doppler.sv : Doppler window sums and ranked training cells
// ============================================================================

module kr_cfar_doppler
  import kr_pkg::*;
#(
    parameter int TRAIN_MAX = 16,
    parameter int GUARD_MAX = 8,
    parameter int ALIGN_W   = 23,
    parameter int SUM_W     = 27
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Static for the frame
    input  logic [CFAR_TRAIN_D_W-1:0] i_train,
    input  logic [CFAR_GUARD_D_W-1:0] i_guard,
    input  logic [ CFAR_RANK_D_W-1:0] i_rank,
    // Row word entering the window, at most one every second cycle
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_cut_step,
    input  logic [       POWER_W-1:0] i_word,
    input  logic [   POWER_EXP_W-1:0] i_exp,
    // Test inputs of the completed cell, valid five cycles after entry
    output logic [         SUM_W-1:0] o_sum_lag,
    output logic [         SUM_W-1:0] o_sum_lead,
    output logic [       ALIGN_W-1:0] o_ordered,
    output logic [       ALIGN_W-1:0] o_cut,
    output logic [   POWER_EXP_W-1:0] o_exp
);

  localparam int SLOTS = 2 * TRAIN_MAX;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SIDE_W = $clog2(TRAIN_MAX);
  localparam int RANK_W = SLOT_W;
  localparam int COUNT_W = SLOT_W + 1;
  localparam int GUARD_LEN = 2 * GUARD_MAX + 2;
  localparam int GUARD_W = $clog2(GUARD_LEN);
  localparam int DIFF_W = ALIGN_W + 2;

  // ==========================================================================
  // Training cells
  // ==========================================================================

  // Slots 0 to TRAIN_MAX - 1 hold the lead side and the rest the lag side.
  // Each side is a ring in which the entering cell takes the slot of the cell
  // that leaves. The rank of a present slot counts the present slots below
  // it, and an older slot sorts below a younger one of equal value.
  logic [    SLOTS-1:0][ALIGN_W-1:0] key_r;
  logic [    SLOTS-1:0][ RANK_W-1:0] rank_r;
  logic [    SLOTS-1:0]              present_r;
  logic [   SIDE_W-1:0]              lead_slot_r;
  logic [   SIDE_W-1:0]              lag_slot_r;

  // Cells between the lead and the lag side, newest first. Position k holds
  // the cell that left the lead side k words ago.
  logic [GUARD_LEN-1:0][ALIGN_W-1:0] guard_r;
  logic [GUARD_LEN-1:0]              guard_valid_r;

  // Guard taps, static for the frame
  logic [GUARD_LEN-1:0]              cut_select_r;
  logic [GUARD_LEN-1:0]              lag_select_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < GUARD_LEN; k++) begin
      cut_select_r[k] <= GUARD_W'(k) == GUARD_W'(i_guard);
      lag_select_r[k] <= GUARD_W'(k) == GUARD_W'({i_guard, 1'b0});
    end
  end

  // ==========================================================================
  // Replace event
  // ==========================================================================

  // A lead event enters the new word into the lead ring, and the lag event in
  // the cycle after it enters the cell leaving the guard cells into the lag
  // ring. Both are known a cycle ahead, so the slot, word and validity of
  // each event are registered before it, and so is the compare of its word
  // with every slot. The lag cell is the one that the lead event shifts from
  // guard position 2 GD to 2 GD + 1.
  logic                   entry_valid_r;
  logic                   entry_first_r;
  logic                   entry_cut_step_r;
  logic [    ALIGN_W-1:0] entry_value_r;
  logic [POWER_EXP_W-1:0] entry_exp_r;
  logic                   lead_event;
  logic                   lag_event_r;
  logic                   first_r;
  logic                   cut_step_r;
  logic                   cut_step_2_r;
  logic [POWER_EXP_W-1:0] exp_r;
  logic [    ALIGN_W-1:0] entry_value;
  logic [    ALIGN_W-1:0] lag_value;
  logic                   lag_present;
  logic [     SLOT_W-1:0] next_slot;
  logic [    ALIGN_W-1:0] next_word;
  logic                   event_valid_r;
  logic [      SLOTS-1:0] event_select_r;
  logic [    ALIGN_W-1:0] event_word_r;
  logic [      SLOTS-1:0] at_least_r;

  // Every word of a row is aligned to the row exponent as it enters. Aligned
  // values keep the order of the words, so the value of each rank is that of
  // the word of the same rank.
  kr_cfar_align #(
      .ALIGN_W(ALIGN_W)
  ) u_align_entry (
      .i_word (i_word),
      .i_exp  (i_exp),
      .o_value(entry_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r    <= 1'b0;
      entry_first_r    <= 1'b0;
      entry_cut_step_r <= 1'b0;
    end else begin
      entry_valid_r    <= i_valid;
      entry_first_r    <= i_valid && i_first;
      entry_cut_step_r <= i_valid && i_cut_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      entry_value_r <= entry_value;
      entry_exp_r   <= i_exp;
    end
  end

  always_comb begin
    lag_value   = '0;
    lag_present = 1'b0;
    for (int k = 0; k < GUARD_LEN; k++) begin
      if (lag_select_r[k]) begin
        lag_value   = lag_value | guard_r[k];
        lag_present = lag_present | guard_valid_r[k];
      end
    end
  end

  assign next_slot = entry_valid_r ? {1'b0, entry_first_r ? SIDE_W'(0) : lead_slot_r} :
      {1'b1, first_r ? SIDE_W'(0) : lag_slot_r};
  assign next_word = entry_valid_r ? entry_value_r : lag_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_event   <= 1'b0;
      lag_event_r  <= 1'b0;
      first_r      <= 1'b0;
      cut_step_r   <= 1'b0;
      cut_step_2_r <= 1'b0;
    end else begin
      lead_event   <= entry_valid_r;
      lag_event_r  <= lead_event;
      first_r      <= entry_first_r;
      cut_step_r   <= entry_cut_step_r;
      cut_step_2_r <= cut_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r  <= 1'b0;
      event_select_r <= '0;
    end else begin
      event_valid_r  <= entry_valid_r || (lead_event && !first_r && lag_present);
      event_select_r <= '0;
      if (entry_valid_r || lead_event) event_select_r[next_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_valid_r) exp_r <= entry_exp_r;
    if (entry_valid_r || lead_event) event_word_r <= next_word;
  end

  // The slot written by the event in progress is compared with its new word
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (event_valid_r && event_select_r[i]) at_least_r[i] <= next_word >= event_word_r;
      else at_least_r[i] <= next_word >= key_r[i];
    end
  end

  logic [  SLOTS-1:0]             present_now;
  logic [ALIGN_W-1:0]             old_word;
  logic                           old_present;
  logic [ RANK_W-1:0]             old_rank;
  logic                           remove;
  logic [  SLOTS-1:0]             less;
  logic [ RANK_W-1:0]             new_rank;
  logic [  SLOTS-1:0][RANK_W-1:0] rank_nxt;
  logic [ SIDE_W-1:0]             lead_slot;

  assign lead_slot   = first_r ? '0 : lead_slot_r;
  assign present_now = first_r ? '0 : present_r;
  assign remove      = event_valid_r && old_present;

  always_comb begin
    old_word    = '0;
    old_rank    = '0;
    old_present = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (event_select_r[i]) begin
        old_word    = old_word | key_r[i];
        old_rank    = old_rank | rank_r[i];
        old_present = old_present | present_now[i];
      end
    end
  end

  function automatic logic [COUNT_W-1:0] count_ones(input logic [SLOTS-1:0] bits);
    logic [COUNT_W-1:0] node[2*SLOTS];
    node[0] = '0;
    for (int i = 0; i < SLOTS; i++) node[SLOTS+i] = COUNT_W'(bits[i]);
    for (int i = SLOTS - 1; i >= 1; i--) node[i] = node[2*i] + node[2*i+1];
    return node[1];
  endfunction

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      less[i] = present_now[i] && !event_select_r[i] && at_least_r[i];
    end
    new_rank = RANK_W'(count_ones(less));
    for (int i = 0; i < SLOTS; i++) begin
      rank_nxt[i] = rank_r[i] - RANK_W'(remove && old_rank < rank_r[i]) + RANK_W'(!less[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r     <= '0;
      guard_valid_r <= '0;
      lead_slot_r   <= '0;
      lag_slot_r    <= '0;
    end else begin
      if (event_valid_r) present_r <= present_now | event_select_r;
      if (lead_event) begin
        guard_valid_r <= {
          first_r ? {(GUARD_LEN - 1) {1'b0}} : guard_valid_r[GUARD_LEN-2:0], old_present
        };
        lead_slot_r <= (lead_slot == SIDE_W'(i_train - CFAR_TRAIN_D_W'(1))) ? '0 : lead_slot + SIDE_W'(1);
        if (first_r) lag_slot_r <= '0;
      end else if (event_valid_r) begin
        lag_slot_r <= (lag_slot_r == SIDE_W'(i_train - CFAR_TRAIN_D_W'(1))) ? '0 : lag_slot_r + SIDE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_valid_r) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (event_select_r[i]) begin
          rank_r[i] <= new_rank;
          key_r[i]  <= event_word_r;
        end else if (present_now[i]) begin
          rank_r[i] <= rank_nxt[i];
        end
      end
    end
    if (lead_event) guard_r <= {guard_r[GUARD_LEN-2:0], old_word};
  end

  // ==========================================================================
  // Running sums
  // ==========================================================================

  // The true sums never leave SUM_W bits, so the sums wrap harmlessly
  logic signed [DIFF_W-1:0] diff_r;
  logic                     lead_add_r;
  logic                     lag_add_r;
  logic                     clear_r;
  logic        [ SUM_W-1:0] sum_lead_r;
  logic        [ SUM_W-1:0] sum_lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_add_r <= 1'b0;
      lag_add_r  <= 1'b0;
      clear_r    <= 1'b0;
    end else begin
      lead_add_r <= lead_event;
      lag_add_r  <= lag_event_r && event_valid_r;
      clear_r    <= lead_event && first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r <= $signed({2'b00, event_word_r}) -
        $signed({2'b00, remove ? old_word : {ALIGN_W{1'b0}}});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_lead_r <= '0;
      sum_lag_r  <= '0;
    end else begin
      if (lead_add_r) sum_lead_r <= (clear_r ? '0 : sum_lead_r) + SUM_W'(diff_r);
      if (lead_add_r && clear_r) sum_lag_r <= '0;
      else if (lag_add_r) sum_lag_r <= sum_lag_r + SUM_W'(diff_r);
    end
  end

  // ==========================================================================
  // Ordered statistic and outputs
  // ==========================================================================

  logic                   select_r;
  logic                   output_r;
  logic [    ALIGN_W-1:0] cut_value_r;
  logic [POWER_EXP_W-1:0] cut_exp_r;
  logic [    ALIGN_W-1:0] ordered_value_r;
  logic [    ALIGN_W-1:0] cut_out_r;
  logic [POWER_EXP_W-1:0] exp_out_r;
  logic [    ALIGN_W-1:0] ranked_value;
  logic [      SLOTS-1:0] hit;
  logic [    ALIGN_W-1:0] cut_value;

  always_comb begin
    cut_value = '0;
    for (int k = 0; k < GUARD_LEN; k++) begin
      if (cut_select_r[k]) cut_value = cut_value | guard_r[k];
    end
  end

  always_comb begin
    ranked_value = '0;
    for (int i = 0; i < SLOTS; i++) begin
      hit[i] = present_r[i] && rank_r[i] == RANK_W'(i_rank);
      if (hit[i]) ranked_value = ranked_value | key_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= 1'b0;
      output_r <= 1'b0;
    end else begin
      select_r <= lag_event_r && cut_step_2_r;
      output_r <= select_r;
    end
  end

  // The first word of the next row may replace exp_r in the cycle of the lag
  // event, so the exponent is taken with the centre word
  always_ff @(posedge i_clk) begin
    if (lag_event_r) begin
      cut_value_r <= cut_value;
      cut_exp_r   <= exp_r;
    end
    if (select_r) begin
      ordered_value_r <= ranked_value;
      cut_out_r       <= cut_value_r;
      exp_out_r       <= cut_exp_r;
    end
  end

  // The outputs are read in the cycle of output_r, before the next entry
  // moves the sums and the ordered statistic
  assign o_ordered  = ordered_value_r;
  assign o_cut      = cut_out_r;
  assign o_exp      = exp_out_r;
  assign o_sum_lag  = sum_lag_r;
  assign o_sum_lead = sum_lead_r;

  // Assertions
`ifndef SYNTHESIS
  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid);
  a_span_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_train >= CFAR_TRAIN_D_W'(1) && i_train <= CFAR_TRAIN_D_W'(TRAIN_MAX)
                               && i_guard <= 4'(GUARD_MAX));
  a_rank_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_rank < {i_train, 1'b0});
  a_one_event_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_valid_r |-> $onehot(
      event_select_r
  ));
  a_one_ranked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_r |-> $onehot(hit));
  a_window_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_r |-> 6'(count_ones(
      present_r
  )) == {i_train, 1'b0});
  localparam logic [SUM_W:0] SUM_LIMIT = (SUM_W + 1)'(TRAIN_MAX) << ALIGN_W;

  a_sums_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   output_r |-> {1'b0, sum_lead_r} < SUM_LIMIT && {1'b0, sum_lag_r} < SUM_LIMIT);
`endif

endmodule
