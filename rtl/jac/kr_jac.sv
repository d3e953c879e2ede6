// ============================================================================
// kr_jac.sv : folded CORDIC Jacobi eigen-solver
// ============================================================================

module kr_jac
  import kr_pkg::*;
  import kr_jac_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Microcode load
    input  logic                       i_ram_wr_valid,
    input  cfg_ram_wr_t                i_ram_wr,
    // Per-matrix settings, sampled with the first element
    input  logic                       i_ucode_bank,
    input  logic        [  STEP_W-1:0] i_iter,
    input  logic        [SWEEPS_W-1:0] i_sweeps,
    // Matrix in
    input  logic                       i_mat_valid,
    output logic                       o_mat_ready,
    input  jac_in_t                    i_mat,
    // Eigenvalues and eigenvectors out
    output logic                       o_eig_valid,
    input  logic                       i_eig_ready,
    output jac_out_t                   o_eig
);

  localparam int IN_FLIGHT_W = 3;
  localparam int RESULT_W = $clog2(RESULT_BEATS);
  localparam int TAG_W = 16;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    BANK_EMPTY     = 3'd0,
    BANK_LOADING   = 3'd1,
    BANK_FULL      = 3'd2,
    BANK_SOLVING   = 3'd3,
    BANK_SOLVED    = 3'd4,
    BANK_UNLOADING = 3'd5
  } bank_state_e;

  typedef struct packed {
    logic                ucode_bank;
    logic [STEP_W-1:0]   iter;
    logic [SWEEPS_W-1:0] sweeps;
    logic [TAG_W-1:0]    tag;
  } bank_settings_t;

  // ==========================================================================
  // Bank state
  // ==========================================================================

  bank_state_e                 bank_state_r  [2];
  bank_settings_t              settings_r    [2];
  logic                        load_bank_r;
  logic                        solve_bank_r;
  logic                        unload_bank_r;
  logic           [ELEM_W-1:0] load_count_r;

  logic                        load_beat;
  logic                        load_last;
  logic                        solve_start;
  logic                        seq_busy;
  logic                        seq_done;
  logic                        unload_start;
  logic                        unload_finish;

  assign o_mat_ready = (bank_state_r[load_bank_r] == BANK_EMPTY) ||
                       (bank_state_r[load_bank_r] == BANK_LOADING);
  assign load_beat = i_mat_valid && o_mat_ready;
  assign load_last = load_beat && (load_count_r == ELEM_W'(ELEM_BEATS - 1));
  assign solve_start = (bank_state_r[solve_bank_r] == BANK_FULL) && !seq_busy;
  assign unload_start = (bank_state_r[unload_bank_r] == BANK_SOLVED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_state_r[0] <= BANK_EMPTY;
      bank_state_r[1] <= BANK_EMPTY;
      load_bank_r     <= 1'b0;
      solve_bank_r    <= 1'b0;
      unload_bank_r   <= 1'b0;
      load_count_r    <= '0;
    end else begin
      // Load
      if (load_beat) begin
        load_count_r <= load_count_r + 1'b1;
        if (load_last) begin
          bank_state_r[load_bank_r] <= BANK_FULL;
          load_bank_r               <= !load_bank_r;
        end else begin
          bank_state_r[load_bank_r] <= BANK_LOADING;
        end
      end

      // Solve
      if (solve_start) begin
        bank_state_r[solve_bank_r] <= BANK_SOLVING;
      end else if (seq_done) begin
        bank_state_r[solve_bank_r] <= BANK_SOLVED;
        solve_bank_r               <= !solve_bank_r;
      end

      // Unload
      if (unload_start) begin
        bank_state_r[unload_bank_r] <= BANK_UNLOADING;
      end else if (unload_finish) begin
        bank_state_r[unload_bank_r] <= BANK_EMPTY;
        unload_bank_r               <= !unload_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_beat && load_count_r == '0) begin
      settings_r[load_bank_r] <= '{
          ucode_bank: i_ucode_bank,
          iter: i_iter,
          sweeps: i_sweeps,
          tag: i_mat.tag
      };
    end
  end

  // ==========================================================================
  // Load broadcast
  // ==========================================================================

  // The PE enables are decoded before their register, so every PE input of
  // the load leaves the top from a flop.
  logic        [PE_SIDE-1:0][PE_SIDE-1:0] load_en_r;
  logic                                   load_bank_q_r;
  elem_index_t                            load_index_r;
  jfloat_t                                load_value_r;
  elem_index_t                            load_element;

  assign load_element = elem_index_t'(load_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_en_r <= '0;
    end else begin
      for (int row = 0; row < PE_SIDE; row++) begin
        for (int col = 0; col < PE_SIDE; col++) begin
          load_en_r[row][col] <= load_beat && (load_element.row.pe == PE_INDEX_W'(row)) &&
                                 (load_element.col.pe == PE_INDEX_W'(col));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    load_bank_q_r <= load_bank_r;
    load_index_r  <= load_element;
    load_value_r  <= jfloat_t'(i_mat.value);
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  jbus_t               bus;
  logic  [  DEC_W-1:0] dec_a;
  logic  [  DEC_W-1:0] dec_v;
  logic  [ANGLE_W-1:0] scale_a;
  logic  [ANGLE_W-1:0] scale_v;

  kr_jac_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ram_wr_valid(i_ram_wr_valid),
      .i_ram_wr      (i_ram_wr),
      .i_start       (solve_start),
      .i_bank        (solve_bank_r),
      .i_ucode_bank  (settings_r[solve_bank_r].ucode_bank),
      .i_iter        (settings_r[solve_bank_r].iter),
      .i_sweeps      (settings_r[solve_bank_r].sweeps),
      .o_busy        (seq_busy),
      .o_done        (seq_done),
      .o_bus         (bus),
      .o_dec_a       (dec_a),
      .o_dec_v       (dec_v),
      .o_scale_a     (scale_a),
      .o_scale_v     (scale_v)
  );

  // ==========================================================================
  // PE array
  // ==========================================================================

  jfloat_t [    PE_LOCAL-1:0]              row_first    [PE_SIDE][PE_SIDE];
  jfloat_t [    PE_LOCAL-1:0]              row_third    [PE_SIDE][PE_SIDE];
  jfloat_t [    PE_LOCAL-1:0]              row_last     [PE_SIDE][PE_SIDE];
  jfloat_t [  2*PE_LOCAL-1:0]              col_first    [PE_SIDE][PE_SIDE];
  jfloat_t [  2*PE_LOCAL-1:0]              col_third    [PE_SIDE][PE_SIDE];
  jfloat_t [  2*PE_LOCAL-1:0]              col_last     [PE_SIDE][PE_SIDE];
  jfloat_t [   QUAD_REGS-1:0]              block0       [PE_SIDE][PE_SIDE];
  jfloat_t [   QUAD_REGS-1:0]              block3       [PE_SIDE][PE_SIDE];
  logic    [     ANGLE_W-1:0]              theta        [PE_SIDE][PE_SIDE];
  logic    [     ANGLE_W-1:0]              phi          [PE_SIDE][PE_SIDE];
  jfloat_t                                 read_value   [PE_SIDE][PE_SIDE];
  logic    [     PE_SIDE-1:0][PE_SIDE-1:0] pe_busy;

  logic                                    read_valid_r;
  logic                                    read_bank_r;
  logic    [READ_INDEX_W-1:0]              read_index_r;

  for (genvar row = 0; row < PE_SIDE; row++) begin : g_row
    for (genvar col = 0; col < PE_SIDE; col++) begin : g_col
      localparam int UP = (row == 0) ? row : row - 1;
      localparam int DOWN = (row == PE_SIDE - 1) ? row : row + 1;
      localparam int LEFT = (col == 0) ? col : col - 1;
      localparam int RIGHT = (col == PE_SIDE - 1) ? col : col + 1;
      localparam int ROW_HELP = (row == PE_SIDE - 1) ? row - 1 : row + 1;
      localparam int COL_HELP = (col == PE_SIDE - 1) ? col - 1 : col + 1;

      jfloat_t [  PE_LOCAL-1:0] row_from_up;
      jfloat_t [  PE_LOCAL-1:0] row_from_down;
      jfloat_t [2*PE_LOCAL-1:0] col_from_left;
      jfloat_t [2*PE_LOCAL-1:0] col_from_right;
      jfloat_t [ QUAD_REGS-1:0] temp_block;

      // Edge PEs take their own third or last words in place of a neighbour's
      assign row_from_up = (row == 0) ? row_third[row][col] : row_last[UP][col];
      assign row_from_down = (row == PE_SIDE - 1) ? row_last[row][col] : row_first[DOWN][col];
      assign col_from_left = (col == 0) ? col_third[row][col] : col_last[row][LEFT];
      assign col_from_right = (col == PE_SIDE - 1) ? col_last[row][col] : col_first[row][RIGHT];
      assign temp_block = (row == col) ? block0[row][col] : block3[row][row];

      kr_jac_pe u_pe (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_row           (PE_INDEX_W'(row)),
          .i_col           (PE_INDEX_W'(col)),
          .i_bus           (bus),
          .i_dec_a         (dec_a),
          .i_dec_v         (dec_v),
          .i_scale_a       (scale_a),
          .i_scale_v       (scale_v),
          .i_load_en       (load_en_r[row][col]),
          .i_load_bank     (load_bank_q_r),
          .i_load_index    ({load_index_r.row.local_index, load_index_r.col.local_index}),
          .i_load_value    (load_value_r),
          .i_read_valid    (read_valid_r),
          .i_read_bank     (read_bank_r),
          .i_read_index    (read_index_r),
          .o_read_value    (read_value[row][col]),
          .o_row_first     (row_first[row][col]),
          .o_row_third     (row_third[row][col]),
          .o_row_last      (row_last[row][col]),
          .i_row_from_up   (row_from_up),
          .i_row_from_down (row_from_down),
          .o_col_first     (col_first[row][col]),
          .o_col_third     (col_third[row][col]),
          .o_col_last      (col_last[row][col]),
          .i_col_from_left (col_from_left),
          .i_col_from_right(col_from_right),
          .o_block0        (block0[row][col]),
          .o_block3        (block3[row][col]),
          .i_temp_block    (temp_block),
          .o_theta         (theta[row][col]),
          .o_phi           (phi[row][col]),
          .i_theta_lo      (theta[row][row]),
          .i_theta_hi      (theta[row][ROW_HELP]),
          .i_phi_lo        (phi[col][col]),
          .i_phi_hi        (phi[col][COL_HELP]),
          .o_busy          (pe_busy[row][col])
      );
    end
  end

  // ==========================================================================
  // Result unload
  // ==========================================================================

  // A read passes the request register, the PE input register, the PE result
  // register and the row select register before it reaches the FIFO input.
  localparam int STAGE_REQUEST = 0;
  localparam int STAGE_PE = 1;
  localparam int STAGE_VALUE = 2;
  localparam int STAGE_ROW = 3;
  localparam int READ_STAGES = 4;

  typedef struct packed {
    jac_out_t  out;
    pe_index_t pe_row;
    pe_index_t pe_col;
  } read_meta_t;

  logic                           issue_read;
  logic        [    RESULT_W-1:0] read_count_r;
  logic                           unloading;
  pe_index_t                      pe_row_next;
  pe_index_t                      pe_col_next;
  logic        [READ_INDEX_W-1:0] read_index_next;
  logic        [ MAT_INDEX_W-1:0] out_row_next;
  logic        [ MAT_INDEX_W-1:0] out_col_next;
  mat_index_t                     value_index;
  elem_index_t                    vector_index;

  logic        [ READ_STAGES-1:0] stage_valid_r;
  read_meta_t                     stage_meta_r    [READ_STAGES];
  jfloat_t                        row_value_r     [    PE_SIDE];

  logic                           fifo_valid_r;
  jac_out_t                       fifo_data_r;
  logic                           fifo_ready;
  logic        [ OUT_COUNT_W-1:0] fifo_count;
  logic        [ IN_FLIGHT_W-1:0] in_flight;

  assign unloading = (bank_state_r[unload_bank_r] == BANK_UNLOADING);
  assign read_valid_r = stage_valid_r[STAGE_REQUEST];

  always_comb begin
    in_flight = IN_FLIGHT_W'(fifo_valid_r);
    for (int stage = 0; stage < READ_STAGES; stage++) begin
      in_flight = in_flight + IN_FLIGHT_W'(stage_valid_r[stage]);
    end
  end

  assign issue_read   = unloading && (read_count_r != RESULT_W'(RESULT_BEATS)) &&
                        (32'(fifo_count) + 32'(in_flight) < OUT_DEPTH);
  assign value_index = mat_index_t'(read_count_r[MAT_INDEX_W-1:0]);
  assign vector_index = elem_index_t'(ELEM_W'(read_count_r - RESULT_W'(MAT_N)));

  // Eigenvalue j is diagonal element j, eigenvector element (r, c) is V(r, c)
  always_comb begin
    if (read_count_r < RESULT_W'(MAT_N)) begin
      pe_row_next     = value_index.pe;
      pe_col_next     = value_index.pe;
      read_index_next = {1'b0, value_index.local_index, value_index.local_index};
      out_row_next    = value_index;
      out_col_next    = value_index;
    end else begin
      pe_row_next     = vector_index.row.pe;
      pe_col_next     = vector_index.col.pe;
      read_index_next = {1'b1, vector_index.row.local_index, vector_index.col.local_index};
      out_row_next    = vector_index.row;
      out_col_next    = vector_index.col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_count_r  <= '0;
      stage_valid_r <= '0;
      fifo_valid_r  <= 1'b0;
    end else begin
      if (unload_finish) begin
        read_count_r <= '0;
      end else if (issue_read) begin
        read_count_r <= read_count_r + 1'b1;
      end
      stage_valid_r <= {stage_valid_r[READ_STAGES-2:0], issue_read};
      fifo_valid_r  <= stage_valid_r[STAGE_ROW];
    end
  end

  // Request
  always_ff @(posedge i_clk) begin
    if (issue_read) begin
      read_bank_r <= unload_bank_r;
      read_index_r <= read_index_next;
      stage_meta_r[STAGE_REQUEST] <= '{
          out: '{
              value: '0,
              is_vec: (read_count_r >= RESULT_W'(MAT_N)),
              row: out_row_next,
              col: out_col_next,
              last: (read_count_r == RESULT_W'(RESULT_BEATS - 1)),
              tag: settings_r[unload_bank_r].tag
          },
          pe_row: pe_row_next,
          pe_col: pe_col_next
      };
    end
  end

  // PE result, then one of four per row, then the row
  always_ff @(posedge i_clk) begin
    for (int stage = 1; stage < READ_STAGES; stage++) begin
      stage_meta_r[stage] <= stage_meta_r[stage-1];
    end
    for (int row = 0; row < PE_SIDE; row++) begin
      row_value_r[row] <= read_value[row][stage_meta_r[STAGE_VALUE].pe_col];
    end
    fifo_data_r       <= stage_meta_r[STAGE_ROW].out;
    fifo_data_r.value <= row_value_r[stage_meta_r[STAGE_ROW].pe_row];
  end

  // The bank is free once its last element has left the PE registers, which
  // is when its read has passed the PE input register
  assign unload_finish = unloading && (read_count_r == RESULT_W'(RESULT_BEATS)) &&
                         !stage_valid_r[STAGE_REQUEST] && !stage_valid_r[STAGE_PE];

  kr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(jac_out_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid_r),
      .o_ready(fifo_ready),
      .i_data (fifo_data_r),
      .o_valid(o_eig_valid),
      .i_ready(i_eig_ready),
      .o_data (o_eig),
      .o_count(fifo_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_valid_r |-> fifo_ready);
  a_input_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_beat |-> {i_mat.row, i_mat.col} == load_count_r);
  a_input_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_beat |-> i_mat.last == (load_count_r == ELEM_W'(ELEM_BEATS - 1)));
  a_load_not_solving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_beat |-> bank_state_r[load_bank_r] != BANK_SOLVING);
  a_done_solving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   seq_done |-> bank_state_r[solve_bank_r] == BANK_SOLVING);
  a_out_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_eig_valid && !i_eig_ready |=> o_eig_valid);
  // verilog_format: off
  a_out_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_eig_valid && !i_eig_ready |=> $stable(o_eig));
  // verilog_format: on
  a_idle_after_solve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_done |-> ##1 pe_busy == '0);
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_read |-> ##(READ_STAGES+1)
                   fifo_valid_r);
`endif

endmodule
