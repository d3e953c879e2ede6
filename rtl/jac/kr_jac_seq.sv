// ============================================================================
// kr_jac_seq.sv : solver microcode sequencer
// ============================================================================

module kr_jac_seq
  import kr_pkg::*;
  import kr_jac_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Microcode load
    input  logic                       i_ram_wr_valid,
    input  cfg_ram_wr_t                i_ram_wr,
    // Solve request
    input  logic                       i_start,
    input  logic                       i_bank,
    input  logic                       i_ucode_bank,
    input  logic        [  STEP_W-1:0] i_iter,
    input  logic        [SWEEPS_W-1:0] i_sweeps,
    output logic                       o_busy,
    output logic                       o_done,
    // Broadcast to the PEs
    output jbus_t                      o_bus,
    output logic        [   DEC_W-1:0] o_dec_a,
    output logic        [   DEC_W-1:0] o_dec_v,
    output logic        [ ANGLE_W-1:0] o_scale_a,
    output logic        [ ANGLE_W-1:0] o_scale_v
);

  localparam int RAM_ADDR_W = UCODE_ADDR_W + 1;
  localparam int DRAIN_W = 7;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_FETCH = 2'd1,
    SEQ_RUN   = 2'd2,
    SEQ_DRAIN = 2'd3
  } seq_state_e;

  // ==========================================================================
  // Microcode RAM
  // ==========================================================================

  logic                  ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic                  ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [   UCODE_W-1:0] ram_rd_data;

  assign ram_wr_en   = i_ram_wr_valid && (i_ram_wr.ram == RAM_UCODE) &&
                       (i_ram_wr.addr < CFG_RAM_ADDR_W'(UCODE_DEPTH));
  assign ram_wr_addr = {i_ram_wr.bank, i_ram_wr.addr[UCODE_ADDR_W-1:0]};

  kr_ram_1r1w #(
      .DEPTH(2 * UCODE_DEPTH),
      .WIDTH(UCODE_W)
  ) u_ucode_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(i_ram_wr.data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Solve settings
  // ==========================================================================

  seq_state_e                    state_r;
  logic                          bank_r;
  logic                          ucode_bank_r;
  logic       [      STEP_W-1:0] iter_r;
  logic       [      LOOP_W-1:0] sweep_steps_r;
  logic       [UCODE_ADDR_W-1:0] pc_r;
  logic       [      HOLD_W-1:0] hold_r;
  logic       [     DRAIN_W-1:0] drain_r;
  logic       [UCODE_ADDR_W-1:0] loop_start_r;
  logic       [      LOOP_W-1:0] loop_count_r;
  logic                          second_item_r;
  logic                          bank_end_r;
  jbus_t                         bus_r;

  logic       [      LOOP_W-1:0] sweeps_wide;

  // A sweep count of 0 runs one sweep
  assign sweeps_wide = (i_sweeps == '0) ? LOOP_W'(1) : LOOP_W'(i_sweeps);

  // ==========================================================================
  // Issue
  // ==========================================================================

  jinstr_t                    word;
  logic                       issue;
  logic    [      STEP_W-1:0] steps;
  logic    [      HOLD_W-1:0] duration_less_one;
  logic                       branch;
  logic    [UCODE_ADDR_W-1:0] next_pc;
  logic                       cordic_issue;
  logic                       pe_issue;
  logic    [     DRAIN_W-1:0] drain_count_down;
  logic    [     DRAIN_W-1:0] drain_issue;

  logic                       unused_word_bits;

  assign word             = jinstr_t'(ram_rd_data);
  assign unused_word_bits = ^word.zero;

  always_comb begin
    if (word.op == OP_ADDSUB) begin
      steps = STEP_W'(1);
    end else if (word.iter) begin
      steps = iter_r;
    end else begin
      steps = word.repeat_count;
    end
  end

  assign issue = (state_r == SEQ_RUN) && (hold_r == '0) && !(word.sync && (drain_r != '0)) &&
                 !bank_end_r;

  always_comb begin
    unique case (word.op)
      OP_ROT, OP_VEC, OP_SCALE, OP_ADDSUB: duration_less_one = {steps, 1'b0} - 1'b1;
      OP_WAIT: duration_less_one = (steps == '0) ? '0 : HOLD_W'(steps - 1'b1);
      default: duration_less_one = '0;
    endcase
  end

  assign branch = (word.op == OP_ENDL) && (loop_count_r > LOOP_W'(1));
  assign next_pc = branch ? loop_start_r : pc_r + 1'b1;
  assign cordic_issue = issue && is_cordic_op(word.op);
  assign pe_issue = issue && is_pe_op(word.op);

  assign drain_count_down = (drain_r != '0) ? drain_r - 1'b1 : '0;
  assign drain_issue = DRAIN_W'(SYNC_LAT - 1) + DRAIN_W'({steps, 1'b0});

  always_comb begin
    ram_rd_en   = 1'b0;
    ram_rd_addr = {ucode_bank_r, next_pc};
    if (state_r == SEQ_IDLE && i_start) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = {i_ucode_bank, UCODE_ADDR_W'(0)};
    end else if (issue && word.op != OP_END) begin
      ram_rd_en = 1'b1;
    end
  end

  // ==========================================================================
  // Control state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEQ_IDLE;
      bank_r        <= 1'b0;
      ucode_bank_r  <= 1'b0;
      iter_r        <= '0;
      sweep_steps_r <= '0;
      pc_r          <= '0;
      hold_r        <= '0;
      drain_r       <= '0;
      loop_start_r  <= '0;
      loop_count_r  <= '0;
      second_item_r <= 1'b0;
      bank_end_r    <= 1'b0;
    end else begin
      drain_r <= drain_count_down;
      if (hold_r != '0) hold_r <= hold_r - 1'b1;

      unique case (state_r)
        SEQ_IDLE: begin
          if (i_start) begin
            state_r       <= SEQ_FETCH;
            bank_r        <= i_bank;
            ucode_bank_r  <= i_ucode_bank;
            iter_r        <= i_iter;
            sweep_steps_r <= sweeps_wide * LOOP_W'(STEPS_PER_SWEEP);
            pc_r          <= '0;
            loop_count_r  <= '0;
            bank_end_r    <= 1'b0;
          end
        end
        SEQ_FETCH: begin
          state_r <= SEQ_RUN;
        end
        SEQ_RUN: begin
          // Implied END with SYNC after the last word of the bank
          if (bank_end_r && hold_r == '0 && drain_r == '0) state_r <= SEQ_DRAIN;

          if (issue) begin
            pc_r   <= next_pc;
            hold_r <= duration_less_one;
            if (cordic_issue && drain_issue > drain_count_down) drain_r <= drain_issue;
            unique case (word.op)
              OP_LOOP: begin
                loop_start_r <= pc_r + 1'b1;
                loop_count_r <= word.iter ? sweep_steps_r : LOOP_W'(word.repeat_count);
              end
              OP_ENDL: begin
                if (loop_count_r != '0) loop_count_r <= loop_count_r - 1'b1;
              end
              OP_END: begin
                state_r <= SEQ_DRAIN;
              end
              default: ;
            endcase

            // A program without END, such as a bank that was never loaded,
            // ends after the last word of its bank, so the solve is bounded
            if (pc_r == '1 && !branch && word.op != OP_END) bank_end_r <= 1'b1;
          end
        end
        default: begin
          if (drain_r == '0 && !second_item_r) state_r <= SEQ_IDLE;
        end
      endcase

      second_item_r <= cordic_issue;
    end
  end

  assign o_busy = (state_r != SEQ_IDLE);
  assign o_done = (state_r == SEQ_DRAIN) && (drain_r == '0) && !second_item_r;

  // ==========================================================================
  // Broadcast register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_r.valid <= 1'b0;
    end else begin
      bus_r.valid <= pe_issue || second_item_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pe_issue) begin
      bus_r.op      <= word.op;
      bus_r.classes <= word.classes;
      bus_r.item    <= 1'b0;
      bus_r.steps   <= steps;
      bus_r.quad    <= word.quad;
      bus_r.pattern <= word.pattern;
      bus_r.angle   <= word.angle;
      bus_r.dec     <= word.dec;
      bus_r.bank    <= bank_r;
      bus_r.sync    <= word.sync;
    end else if (second_item_r) begin
      bus_r.item <= 1'b1;
      bus_r.sync <= 1'b0;
    end
  end

  assign o_bus = bus_r;

  // ==========================================================================
  // Scale tracking
  // ==========================================================================

  logic [GAIN_W-1:0] gain_one_sided;
  logic [GAIN_W-1:0] gain_two_sided;
  logic [GAIN_W-1:0] log_a_r;
  logic [GAIN_W-1:0] log_v_r;
  logic [ DEC_W-1:0] dec_a_r;
  logic [ DEC_W-1:0] dec_v_r;
  logic [GAIN_W-1:0] log_a_sum;
  logic [GAIN_W-1:0] log_v_sum;
  logic [GAIN_W-1:0] scale_a_full;
  logic [GAIN_W-1:0] scale_v_full;

  kr_jac_gain_rom u_gain_rom (
      .i_iter     (iter_r),
      .o_one_sided(gain_one_sided),
      .o_two_sided(gain_two_sided)
  );

  assign log_a_sum = log_a_r + gain_two_sided;
  assign log_v_sum = log_v_r + gain_one_sided;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_a_r <= '0;
      log_v_r <= '0;
      dec_a_r <= '0;
      dec_v_r <= '0;
    end else if (state_r == SEQ_IDLE && i_start) begin
      log_a_r <= '0;
      log_v_r <= '0;
      dec_a_r <= '0;
      dec_v_r <= '0;
    end else if (issue && word.op == OP_TRACK) begin
      log_a_r <= {2'b00, log_a_sum[GAIN_FRAC-1:0]};
      log_v_r <= {2'b00, log_v_sum[GAIN_FRAC-1:0]};
      dec_a_r <= log_a_sum[GAIN_W-1:GAIN_FRAC];
      dec_v_r <= log_v_sum[GAIN_W-1:GAIN_FRAC];
    end
  end

  // Correction angle 1 - L in Q1.22, rounded
  localparam logic [GAIN_W-1:0] SCALE_BIAS = GAIN_W'((1 << GAIN_FRAC) + 8);

  assign scale_a_full = SCALE_BIAS - log_a_r;
  assign scale_v_full = SCALE_BIAS - log_v_r;

  // The correction angles are registered because they fan out to every PE.
  // They lag L_A and L_V by one cycle, and a SCALE issued right after TRACK
  // reaches the bus in the cycle that the new angle appears.
  logic [ANGLE_W-1:0] scale_a_r;
  logic [ANGLE_W-1:0] scale_v_r;

  always_ff @(posedge i_clk) begin
    scale_a_r <= scale_a_full[GAIN_W-1:GAIN_FRAC-ANGLE_FRAC];
    scale_v_r <= scale_v_full[GAIN_W-1:GAIN_FRAC-ANGLE_FRAC];
  end

  logic unused_scale_bits;

  assign unused_scale_bits = ^{scale_a_full[GAIN_FRAC-ANGLE_FRAC-1:0],
                               scale_v_full[GAIN_FRAC-ANGLE_FRAC-1:0]};
  assign o_dec_a = dec_a_r;
  assign o_dec_v = dec_v_r;
  assign o_scale_a = scale_a_r;
  assign o_scale_v = scale_v_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SEQ_IDLE);
  a_bus_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_r.valid |-> state_r != SEQ_IDLE);
  a_cordic_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cordic_issue && word.op != OP_ADDSUB |-> steps >= STEP_W'(4));
  a_known_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> word.op <= OP_TRACK);
  a_end_of_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && (pc_r == '1) && !branch |=> bank_end_r || state_r == SEQ_DRAIN);
  a_loop_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && word.op == OP_LOOP |-> loop_count_r == '0);
`endif

endmodule
