// ============================================================================
// kr_axi_rob.sv : read ID pool and reorder buffer
// ============================================================================

module kr_axi_rob
  import kr_pkg::*;
#(
    parameter  int NUM_CLIENTS = 3,
    parameter  int OUT_DEPTH   = 8,
    parameter  int ID_W        = AXI_ID_W,
    parameter  int LEN_W       = BURST_LEN_W,
    parameter  int DATA_W      = AXI_DATA_W,
    localparam int CLIENT_W    = 2,
    localparam int SLOT_W      = ID_W + 1,
    localparam int NUM_IDS     = 1 << ID_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // ID allocation
    output logic                               o_free_valid,
    output logic [       ID_W-1:0]             o_free_id,
    input  logic                               i_alloc,
    input  logic [   CLIENT_W-1:0]             i_alloc_client,
    input  logic [      LEN_W-1:0]             i_alloc_len,
    output logic [NUM_CLIENTS-1:0][SLOT_W-1:0] o_client_slots,
    output logic                               o_reads_arrived,
    // Registered read data beat
    input  logic                               i_beat_valid,
    input  logic [       ID_W-1:0]             i_beat_id,
    input  logic [    NUM_IDS-1:0]             i_beat_sel,
    input  logic [     DATA_W-1:0]             i_beat_data,
    input  logic                               i_beat_err,
    input  logic                               i_beat_last,
    // ID release
    output logic                               o_release,
    output logic [       ID_W-1:0]             o_release_id,
    // Client read data
    output logic [NUM_CLIENTS-1:0]             o_rdata_valid,
    input  logic [NUM_CLIENTS-1:0]             i_rdata_ready,
    output logic [NUM_CLIENTS-1:0][DATA_W-1:0] o_rdata_data,
    output logic [NUM_CLIENTS-1:0]             o_rdata_last,
    output logic [NUM_CLIENTS-1:0]             o_rdata_err
);

  localparam int BEATS_MAX = 1 << LEN_W;
  localparam int ROB_DEPTH = NUM_IDS * BEATS_MAX;
  localparam int ROB_ADDR_W = ID_W + LEN_W;
  localparam int ROB_W = DATA_W + 1;
  localparam int BEAT_W = LEN_W + 1;
  localparam int QUEUE_PTR_W = ID_W + 1;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = DATA_W + 2;

  // ==========================================================================
  // ID table
  // ==========================================================================

  logic [    NUM_IDS-1:0]             free_r;
  logic [    NUM_IDS-1:0]             pending_r;
  logic [   CLIENT_W-1:0]             id_client_r[NUM_IDS];
  logic [      LEN_W-1:0]             id_len_r   [NUM_IDS];
  logic [     BEAT_W-1:0]             arrived_r  [NUM_IDS];
  logic [NUM_CLIENTS-1:0][SLOT_W-1:0] slots_r;

  // Lowest free ID
  always_comb begin
    o_free_valid = 1'b0;
    o_free_id    = '0;
    for (int id = NUM_IDS - 1; id >= 0; id--) begin
      if (free_r[id]) begin
        o_free_valid = 1'b1;
        o_free_id    = ID_W'(id);
      end
    end
  end

  // Every read burst has its last beat, though its data may wait for a client
  assign o_reads_arrived = (pending_r == '0);
  assign o_client_slots  = slots_r;

  // ==========================================================================
  // Reorder RAM write
  // ==========================================================================

  logic [ROB_ADDR_W-1:0] ram_wr_addr;
  logic [ROB_ADDR_W-1:0] ram_rd_addr;
  logic [     ROB_W-1:0] ram_rd_data;
  logic [     LEN_W-1:0] beat_index;
  logic                  launch;

  // The beat index is selected by the one-hot copy of the beat ID, because
  // the binary ID register is loaded by the RAM address pins.
  always_comb begin
    beat_index = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (i_beat_sel[id]) beat_index = beat_index | arrived_r[id][LEN_W-1:0];
    end
  end

  assign ram_wr_addr = {i_beat_id, beat_index};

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

  logic [       ID_W-1:0] queue_r         [NUM_CLIENTS] [NUM_IDS];
  logic [QUEUE_PTR_W-1:0] queue_wr_r      [NUM_CLIENTS];
  logic [QUEUE_PTR_W-1:0] queue_rd_r      [NUM_CLIENTS];
  logic [      LEN_W-1:0] beat_r          [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] inflight_r;
  logic                   inflight_last_r;
  logic [   CLIENT_W-1:0] rr_r;

  // Head of each queue, with its length, its arrived beats and the two
  // delivery flags, all kept one cycle ahead
  logic [       ID_W-1:0] head_id_r       [NUM_CLIENTS];
  logic [      LEN_W-1:0] head_len_r      [NUM_CLIENTS];
  logic [     BEAT_W-1:0] head_arrived_r  [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] head_ready_r;
  logic [NUM_CLIENTS-1:0] head_last_r;

  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] out_ready;
  logic [OUT_COUNT_W-1:0] out_count       [NUM_CLIENTS];
  logic [OUT_COUNT_W-1:0] used_r          [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] room_r;
  logic [   CLIENT_W-1:0] pick;
  logic                   pick_last;
  logic [       ID_W-1:0] pick_id;
  logic                   release_r;
  logic [       ID_W-1:0] release_id_r;

  // Output buffer room is a registered flag, kept from the beats launched and
  // taken, because the buffer's own count is too slow to feed the pick.
  assign eligible = head_ready_r & room_r;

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

  assign pick_id      = head_id_r[pick];
  assign pick_last    = head_last_r[pick];
  assign ram_rd_addr  = {pick_id, beat_r[pick]};
  assign o_release    = launch && pick_last;
  assign o_release_id = pick_id;

  // ==========================================================================
  // Head look-ahead
  // ==========================================================================

  // The next head's state is built from registers only: the second queue
  // entry and its table row, and the beat arriving in this cycle. Both
  // outcomes of a delivery are compared in advance, so the pick only selects
  // among prepared values.
  logic [       ID_W-1:0] head_id_nxt     [NUM_CLIENTS];
  logic [      LEN_W-1:0] head_len_nxt    [NUM_CLIENTS];
  logic [     BEAT_W-1:0] head_arrived_nxt[NUM_CLIENTS];
  logic [      LEN_W-1:0] beat_nxt        [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] head_ready_nxt;
  logic [NUM_CLIENTS-1:0] head_last_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      logic [QUEUE_PTR_W-1:0] held;
      logic [       ID_W-1:0] second_id;
      logic                   second_beat;
      logic                   head_beat;
      logic [     BEAT_W-1:0] arrived;
      logic                   ready_stay;
      logic                   ready_step;
      logic                   last_stay;
      logic                   last_step;
      logic                   push;
      logic                   deliver;
      logic                   pop;

      held        = queue_wr_r[c] - queue_rd_r[c];
      second_id   = queue_r[c][queue_rd_r[c][ID_W-1:0]+1'b1];
      second_beat = i_beat_valid && (i_beat_id == second_id);
      head_beat   = i_beat_valid && (i_beat_id == head_id_r[c]);
      arrived     = head_arrived_r[c] + BEAT_W'(head_beat);
      ready_stay  = (arrived > {1'b0, beat_r[c]});
      ready_step  = (arrived > {1'b0, beat_r[c]} + 1'b1);
      last_stay   = (beat_r[c] == head_len_r[c]);
      last_step   = (beat_r[c] + 1'b1 == head_len_r[c]);

      push        = i_alloc && (int'(i_alloc_client) == c);
      deliver     = launch && (int'(pick) == c);
      pop         = deliver && head_last_r[c];

      if (pop) beat_nxt[c] = '0;
      else if (deliver) beat_nxt[c] = beat_r[c] + 1'b1;
      else beat_nxt[c] = beat_r[c];

      if (pop && (held > QUEUE_PTR_W'(1))) begin
        head_id_nxt[c]      = second_id;
        head_len_nxt[c]     = id_len_r[second_id];
        head_arrived_nxt[c] = arrived_r[second_id] + BEAT_W'(second_beat);
        head_ready_nxt[c]   = (arrived_r[second_id] != '0) || second_beat;
        head_last_nxt[c]    = (id_len_r[second_id] == '0);
      end else if (push && (held == (pop ? QUEUE_PTR_W'(1) : '0))) begin
        head_id_nxt[c]      = o_free_id;
        head_len_nxt[c]     = i_alloc_len;
        head_arrived_nxt[c] = '0;
        head_ready_nxt[c]   = 1'b0;
        head_last_nxt[c]    = (i_alloc_len == '0);
      end else begin
        head_id_nxt[c]      = head_id_r[c];
        head_len_nxt[c]     = head_len_r[c];
        head_arrived_nxt[c] = arrived;
        head_ready_nxt[c]   = (held != '0) && !pop && (deliver ? ready_step : ready_stay);
        head_last_nxt[c]    = deliver ? last_step : last_stay;
      end
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r          <= '1;
      pending_r       <= '0;
      slots_r         <= '0;
      inflight_r      <= '0;
      inflight_last_r <= 1'b0;
      rr_r            <= '0;
      room_r          <= '1;
      release_r       <= 1'b0;
      head_ready_r    <= '0;
      head_last_r     <= '0;
      for (int id = 0; id < NUM_IDS; id++) begin
        arrived_r[id] <= '0;
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        queue_wr_r[c] <= '0;
        queue_rd_r[c] <= '0;
        beat_r[c]     <= '0;
        used_r[c]     <= '0;
      end
    end else begin
      // Beat arrival. Each ID steps its own count on its one-hot enable,
      // which keeps the 32-way count read off the path from the beat ID.
      for (int id = 0; id < NUM_IDS; id++) begin
        if (i_beat_valid && i_beat_sel[id]) arrived_r[id] <= arrived_r[id] + 1'b1;
        if (i_beat_valid && i_beat_last && i_beat_sel[id]) pending_r[id] <= 1'b0;
      end

      // The ID of a delivered burst is freed one cycle after its last launch,
      // which keeps the 32-way decode of the picked ID off the pick path. It
      // has no beat left to arrive, and no client queue holds it.
      release_r <= launch && pick_last;
      if (release_r) begin
        free_r[release_id_r]    <= 1'b1;
        arrived_r[release_id_r] <= '0;
      end

      // Allocation
      if (i_alloc) begin
        free_r[o_free_id]    <= 1'b0;
        pending_r[o_free_id] <= 1'b1;
        queue_wr_r[i_alloc_client] <= queue_wr_r[i_alloc_client] + 1'b1;
      end

      // Delivery launch
      inflight_r      <= '0;
      inflight_last_r <= pick_last;
      if (launch) begin
        inflight_r[pick] <= 1'b1;
        rr_r             <= (int'(pick) == NUM_CLIENTS - 1) ? '0 : pick + 1'b1;
        if (pick_last) queue_rd_r[pick] <= queue_rd_r[pick] + 1'b1;
      end

      // Heads one cycle ahead
      head_ready_r <= head_ready_nxt;
      head_last_r  <= head_last_nxt;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        beat_r[c] <= beat_nxt[c];
      end

      // Output buffer room
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        logic [OUT_COUNT_W-1:0] used;
        used = used_r[c] + OUT_COUNT_W'(launch && (int'(pick) == c)) -
               OUT_COUNT_W'(o_rdata_valid[c] && i_rdata_ready[c]);
        used_r[c] <= used;
        room_r[c] <= (used < OUT_COUNT_W'(OUT_DEPTH));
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
    release_id_r <= pick_id;
    if (i_alloc) begin
      id_client_r[o_free_id] <= i_alloc_client;
      id_len_r[o_free_id]    <= i_alloc_len;
      queue_r[i_alloc_client][queue_wr_r[i_alloc_client][ID_W-1:0]] <= o_free_id;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      head_id_r[c]      <= head_id_nxt[c];
      head_len_r[c]     <= head_len_nxt[c];
      head_arrived_r[c] <= head_arrived_nxt[c];
    end
  end

  // ==========================================================================
  // Client output buffers
  // ==========================================================================

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_out
    logic [OUT_W-1:0] out_beat;
    logic [OUT_W-1:0] out_head;

    assign out_beat = {inflight_last_r, ram_rd_data};

    // Each client's buffer is a register file rather than 2 kbit of flops
    kr_fifo #(
        .DEPTH        (OUT_DEPTH),
        .WIDTH        (OUT_W),
        .FLOP_MAX_BITS(0)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(inflight_r[c]),
        .o_ready(out_ready[c]),
        .i_data (out_beat),
        .o_valid(o_rdata_valid[c]),
        .i_ready(i_rdata_ready[c]),
        .o_data (out_head),
        .o_count(out_count[c])
    );

    assign o_rdata_data[c] = out_head[DATA_W-1:0];
    assign o_rdata_err[c]  = out_head[DATA_W];
    assign o_rdata_last[c] = out_head[DATA_W+1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid);
  a_beat_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat_valid |-> i_beat_sel == (NUM_IDS'(1) << i_beat_id));
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_r |-> !free_r[release_id_r]);
  a_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> !free_r[i_beat_id]);
  a_beat_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> pending_r[i_beat_id]);
  a_pending_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & free_r) == '0);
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

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_room_check
    a_used_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (OUT_COUNT_W + 1)'(used_r[c]) ==
                     (OUT_COUNT_W + 1)'(out_count[c]) + (OUT_COUNT_W + 1)'(inflight_r[c]));
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     room_r[c] == (used_r[c] < OUT_COUNT_W'(OUT_DEPTH)));
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_head_check
    logic held;

    assign held = (queue_wr_r[c] != queue_rd_r[c]);

    a_head_matches_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held |-> head_id_r[c] == queue_r[c][queue_rd_r[c][ID_W-1:0]]);
    a_head_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held |-> head_len_r[c] == id_len_r[head_id_r[c]]);
    a_head_arrived :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held |-> head_arrived_r[c] == arrived_r[head_id_r[c]]);
    a_head_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     head_ready_r[c] == (held && (arrived_r[head_id_r[c]] > {1'b0, beat_r[c]})));
    a_head_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held |-> head_last_r[c] == (beat_r[c] == id_len_r[head_id_r[c]]));
  end
`endif

endmodule
