// ============================================================================
// kr_axi_rob.sv : read ID pool and reorder buffer
// ============================================================================

module kr_axi_rob
  import kr_pkg::*;
#(
    parameter  int NUM_CLIENTS = 3,
    parameter  int OUT_DEPTH   = 8,
    localparam int CLIENT_W    = 2,
    localparam int SLOT_W      = AXI_ID_W + 1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // ID allocation
    output logic                                     o_free_valid,
    output logic       [   AXI_ID_W-1:0]             o_free_id,
    input  logic                                     i_alloc,
    input  logic       [   CLIENT_W-1:0]             i_alloc_client,
    input  logic       [BURST_LEN_W-1:0]             i_alloc_len,
    output logic       [NUM_CLIENTS-1:0][SLOT_W-1:0] o_client_slots,
    output logic                                     o_all_free,
    // Registered read data beat
    input  logic                                     i_beat_valid,
    input  logic       [   AXI_ID_W-1:0]             i_beat_id,
    input  logic       [ AXI_DATA_W-1:0]             i_beat_data,
    input  logic                                     i_beat_err,
    input  logic                                     i_beat_last,
    // ID release
    output logic                                     o_release,
    output logic       [   AXI_ID_W-1:0]             o_release_id,
    // Client read data
    output logic       [NUM_CLIENTS-1:0]             o_rdata_valid,
    input  logic       [NUM_CLIENTS-1:0]             i_rdata_ready,
    output mem_rdata_t [NUM_CLIENTS-1:0]             o_rdata
);

  localparam int NUM_IDS = AXI_RD_MAX;
  localparam int ROB_DEPTH = NUM_IDS * BURST_MAX;
  localparam int ROB_ADDR_W = $clog2(ROB_DEPTH);
  localparam int ROB_W = AXI_DATA_W + 1;
  localparam int BEAT_W = BURST_LEN_W + 1;
  localparam int QUEUE_PTR_W = AXI_ID_W + 1;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = $bits(mem_rdata_t);

  // ==========================================================================
  // ID table
  // ==========================================================================

  logic [    NUM_IDS-1:0]             free_r;
  logic [   CLIENT_W-1:0]             id_client_r[NUM_IDS];
  logic [BURST_LEN_W-1:0]             id_len_r   [NUM_IDS];
  logic [     BEAT_W-1:0]             arrived_r  [NUM_IDS];
  logic [NUM_CLIENTS-1:0][SLOT_W-1:0] slots_r;

  // Lowest free ID
  always_comb begin
    o_free_valid = 1'b0;
    o_free_id    = '0;
    for (int id = NUM_IDS - 1; id >= 0; id--) begin
      if (free_r[id]) begin
        o_free_valid = 1'b1;
        o_free_id    = AXI_ID_W'(id);
      end
    end
  end

  assign o_all_free     = &free_r;
  assign o_client_slots = slots_r;

  // ==========================================================================
  // Reorder RAM write
  // ==========================================================================

  logic [ROB_ADDR_W-1:0] ram_wr_addr;
  logic [ROB_ADDR_W-1:0] ram_rd_addr;
  logic [     ROB_W-1:0] ram_rd_data;
  logic                  launch;

  assign ram_wr_addr = {i_beat_id, arrived_r[i_beat_id][BURST_LEN_W-1:0]};

  kr_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(ROB_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_beat_valid),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data({i_beat_err, i_beat_data}),
      .i_rd_en  (launch),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Per-client request order
  // ==========================================================================

  logic [   AXI_ID_W-1:0] queue_r         [NUM_CLIENTS] [NUM_IDS];
  logic [QUEUE_PTR_W-1:0] queue_wr_r      [NUM_CLIENTS];
  logic [QUEUE_PTR_W-1:0] queue_rd_r      [NUM_CLIENTS];
  logic [BURST_LEN_W-1:0] beat_r          [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] inflight_r;
  logic                   inflight_last_r;
  logic [   CLIENT_W-1:0] rr_r;

  logic [   AXI_ID_W-1:0] head_id         [NUM_CLIENTS];
  logic [   AXI_ID_W-1:0] head_id_r       [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] out_ready;
  logic [OUT_COUNT_W-1:0] out_count       [NUM_CLIENTS];
  logic [   CLIENT_W-1:0] pick;
  logic                   pick_last;
  logic [   AXI_ID_W-1:0] pick_id;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      head_id[c] = head_id_r[c];
      eligible[c] = (queue_wr_r[c] != queue_rd_r[c]) &&
                    (arrived_r[head_id[c]] > {1'b0, beat_r[c]}) &&
                    ((OUT_COUNT_W + 1)'(out_count[c]) + (OUT_COUNT_W + 1)'(inflight_r[c]) <
                     (OUT_COUNT_W + 1)'(OUT_DEPTH));
    end
  end

  // Round robin over clients with a beat ready
  always_comb begin
    launch = 1'b0;
    pick   = '0;
    for (int k = NUM_CLIENTS - 1; k >= 0; k--) begin
      int c;
      c = int'(rr_r) + k;
      if (c >= NUM_CLIENTS) c = c - NUM_CLIENTS;
      if (eligible[c]) begin
        launch = 1'b1;
        pick   = CLIENT_W'(c);
      end
    end
  end

  assign pick_id      = head_id[pick];
  assign pick_last    = (beat_r[pick] == id_len_r[pick_id]);
  assign ram_rd_addr  = {pick_id, beat_r[pick]};
  assign o_release    = launch && pick_last;
  assign o_release_id = pick_id;

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r          <= '1;
      slots_r         <= '0;
      inflight_r      <= '0;
      inflight_last_r <= 1'b0;
      rr_r            <= '0;
      for (int id = 0; id < NUM_IDS; id++) begin
        arrived_r[id] <= '0;
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        queue_wr_r[c] <= '0;
        queue_rd_r[c] <= '0;
        beat_r[c]     <= '0;
      end
    end else begin
      // Beat arrival
      if (i_beat_valid) begin
        arrived_r[i_beat_id] <= arrived_r[i_beat_id] + 1'b1;
      end

      // Allocation
      if (i_alloc) begin
        free_r[o_free_id] <= 1'b0;
        queue_wr_r[i_alloc_client] <= queue_wr_r[i_alloc_client] + 1'b1;
      end

      // Delivery launch
      inflight_r      <= '0;
      inflight_last_r <= pick_last;
      if (launch) begin
        inflight_r[pick] <= 1'b1;
        rr_r             <= (int'(pick) == NUM_CLIENTS - 1) ? '0 : pick + 1'b1;
        if (pick_last) begin
          beat_r[pick]       <= '0;
          queue_rd_r[pick]   <= queue_rd_r[pick] + 1'b1;
          free_r[pick_id]    <= 1'b1;
          arrived_r[pick_id] <= '0;
        end else begin
          beat_r[pick] <= beat_r[pick] + 1'b1;
        end
      end

      // Slots per client
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        slots_r[c] <= slots_r[c] + SLOT_W'(i_alloc && (int'(i_alloc_client) == c)) -
                      SLOT_W'(o_release && (int'(pick) == c));
      end
    end
  end

  // ID table payload
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      id_client_r[o_free_id] <= i_alloc_client;
      id_len_r[o_free_id]    <= i_alloc_len;
      queue_r[i_alloc_client][queue_wr_r[i_alloc_client][AXI_ID_W-1:0]] <= o_free_id;
    end
  end

  // The head of each queue is kept in a register, so that delivery does not
  // index the queue and the ID table in one cycle.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      logic [QUEUE_PTR_W-1:0] held;
      logic                   push;
      logic                   pop;
      held = queue_wr_r[c] - queue_rd_r[c];
      push = i_alloc && (int'(i_alloc_client) == c);
      pop  = launch && pick_last && (int'(pick) == c);
      if (pop && (held > QUEUE_PTR_W'(1))) begin
        head_id_r[c] <= queue_r[c][queue_rd_r[c][AXI_ID_W-1:0]+1'b1];
      end else if (push && (held == (pop ? QUEUE_PTR_W'(1) : '0))) begin
        head_id_r[c] <= o_free_id;
      end
    end
  end

  // ==========================================================================
  // Client output buffers
  // ==========================================================================

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_out
    mem_rdata_t out_beat;

    assign out_beat.data = ram_rd_data[AXI_DATA_W-1:0];
    assign out_beat.err  = ram_rd_data[AXI_DATA_W];
    assign out_beat.last = inflight_last_r;

    kr_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH(OUT_W)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(inflight_r[c]),
        .o_ready(out_ready[c]),
        .i_data (out_beat),
        .o_valid(o_rdata_valid[c]),
        .i_ready(i_rdata_ready[c]),
        .o_data (o_rdata[c]),
        .o_count(out_count[c])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid);
  a_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> !free_r[i_beat_id]);
  a_beat_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat_valid |-> arrived_r[i_beat_id] <= {1'b0, id_len_r[i_beat_id]});
  a_rlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat_valid |-> i_beat_last == (arrived_r[i_beat_id] == {1'b0, id_len_r[i_beat_id]}));
  a_out_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inflight_r & ~out_ready) == '0);
  a_client_of_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> id_client_r[pick_id] == pick);
  a_one_hot_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inflight_r));

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_head_check
    a_head_matches_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (queue_wr_r[c] != queue_rd_r[c]) |->
                     head_id_r[c] == queue_r[c][queue_rd_r[c][AXI_ID_W-1:0]]);
  end
`endif

endmodule
