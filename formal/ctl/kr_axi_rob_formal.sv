// ============================================================================
// kr_axi_rob_formal.sv : read reorder buffer proof harness
// ============================================================================

module kr_axi_rob_formal
  import kr_pkg::*;
#(
    parameter  int NUM_CLIENTS = 3,
    parameter  int OUT_DEPTH   = 2,
    parameter  int ID_W        = 2,
    parameter  int LEN_W       = 2,
    parameter  int DATA_W      = 1,
    parameter  int READY_STALL = 2,
    parameter  int PROGRESS    = READY_STALL + 6,
    localparam int CLIENT_W    = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_track,
    input logic                   i_alloc,
    input logic [   CLIENT_W-1:0] i_alloc_client,
    input logic [      LEN_W-1:0] i_alloc_len,
    input logic                   i_beat_valid,
    input logic [       ID_W-1:0] i_beat_id,
    input logic [     DATA_W-1:0] i_beat_data,
    input logic                   i_beat_err,
    input logic [NUM_CLIENTS-1:0] i_rdata_ready
);

  localparam int NUM_IDS = 1 << ID_W;
  localparam int BEAT_W = LEN_W + 1;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                               free_valid;
  logic [       ID_W-1:0]             free_id;
  logic [NUM_CLIENTS-1:0][    ID_W:0] client_slots;
  logic                               reads_arrived;
  logic                               release_valid;
  logic [       ID_W-1:0]             release_id;
  logic [NUM_CLIENTS-1:0]             rdata_valid;
  logic [NUM_CLIENTS-1:0][DATA_W-1:0] rdata_data;
  logic [NUM_CLIENTS-1:0]             rdata_last;
  logic [NUM_CLIENTS-1:0]             rdata_err;
  logic                               beat_last;
  logic [    NUM_IDS-1:0][BEAT_W-1:0] owed_r;

  assign beat_last = (owed_r[i_beat_id] == BEAT_W'(1));

  kr_axi_rob #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .OUT_DEPTH  (OUT_DEPTH),
      .ID_W       (ID_W),
      .LEN_W      (LEN_W),
      .DATA_W     (DATA_W)
  ) u_rob (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_valid   (free_valid),
      .o_free_id      (free_id),
      .i_alloc        (i_alloc),
      .i_alloc_client (i_alloc_client),
      .i_alloc_len    (i_alloc_len),
      .o_client_slots (client_slots),
      .o_reads_arrived(reads_arrived),
      .i_beat_valid   (i_beat_valid),
      .i_beat_id      (i_beat_id),
      .i_beat_sel     (NUM_IDS'(1) << i_beat_id),
      .i_beat_data    (i_beat_data),
      .i_beat_err     (i_beat_err),
      .i_beat_last    (beat_last),
      .o_release      (release_valid),
      .o_release_id   (release_id),
      .o_rdata_valid  (rdata_valid),
      .i_rdata_ready  (i_rdata_ready),
      .o_rdata_data   (rdata_data),
      .o_rdata_last   (rdata_last),
      .o_rdata_err    (rdata_err)
  );

  kr_axi_rob_props #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .ID_W       (ID_W),
      .LEN_W      (LEN_W),
      .DATA_W     (DATA_W),
      .OUT_DEPTH  (OUT_DEPTH),
      .READY_STALL(READY_STALL),
      .PROGRESS   (PROGRESS)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_track       (i_track),
      .i_free_valid  (free_valid),
      .i_free_id     (free_id),
      .i_alloc       (i_alloc),
      .i_alloc_client(i_alloc_client),
      .i_alloc_len   (i_alloc_len),
      .i_beat_valid  (i_beat_valid),
      .i_beat_id     (i_beat_id),
      .i_beat_data   (i_beat_data),
      .i_beat_err    (i_beat_err),
      .i_rdata_valid (rdata_valid),
      .i_rdata_ready (i_rdata_ready),
      .i_rdata_data  (rdata_data),
      .i_rdata_last  (rdata_last),
      .i_rdata_err   (rdata_err)
  );

  // Outputs outside the proved properties
  logic unused_outputs;

  assign unused_outputs = ^{client_slots, reads_arrived, release_valid, release_id};

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Beats still to come for each ID, as the subordinate sees them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      if (i_beat_valid) owed_r[i_beat_id] <= owed_r[i_beat_id] - 1'b1;
      if (i_alloc) owed_r[free_id] <= BEAT_W'(i_alloc_len) + 1'b1;
    end
  end

  // Reset in the first cycle, free afterwards
  e_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Allocation only of an offered ID, by a client that exists
  e_alloc :
  assume property (@(posedge i_clk) !i_alloc ||
                   (free_valid && (int'(i_alloc_client) < NUM_CLIENTS)));

  // Beats only for IDs with beats to come, RLAST on the last
  e_beat :
  assume property (@(posedge i_clk) !i_beat_valid || (owed_r[i_beat_id] != '0));

`ifdef KR_FORMAL_DELIVERY_TIME
  // A valid beat at the tracked client waits at most READY_STALL cycles
  e_ready_stall :
  assume property (@(posedge i_clk) !i_rst_n || (u_props.low_r < READY_STALL) ||
                   !rdata_valid[u_props.track_client] || i_rdata_ready[u_props.track_client]);
`endif

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

`ifdef KR_FORMAL_DELIVERY
  `define KR_FORMAL_ROB_LEMMAS
`endif
`ifdef KR_FORMAL_IDS
  `define KR_FORMAL_ROB_LEMMAS
`endif

`ifdef KR_FORMAL_ROB_LEMMAS
  // Beats of every ID, counted from its allocation to its release, and
  // every beat arrived for an ID that waits to be freed
  logic [NUM_IDS-1:0] id_ok;
  logic [NUM_IDS-1:0] releasing;

  assign releasing = u_rob.release_r ? (NUM_IDS'(1) << u_rob.release_id_r) : '0;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    assign id_ok[id] = (u_rob.free_r[id] ?
        ((owed_r[id] == '0) && (u_rob.arrived_r[id] == '0)) :
        ((BEAT_W + 1)'(u_rob.arrived_r[id]) + (BEAT_W + 1)'(owed_r[id]) ==
         (BEAT_W + 1)'(u_rob.id_len_r[id]) + 1'b1)) &&
        (!releasing[id] || (!u_rob.free_r[id] && (owed_r[id] == '0)));
  end

  // Every allocated ID sits in exactly one queue position, of its own client,
  // until its last beat is launched and it waits a cycle to be freed
  localparam int PTR_W = ID_W + 1;

  logic [NUM_IDS-1:0] queued_ok;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_queued
    always_comb begin
      int held_count;
      held_count = 0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        for (int k = 0; k < NUM_IDS; k++) begin
          logic [PTR_W-1:0] held;
          logic [ ID_W-1:0] slot;
          held = u_rob.queue_wr_r[c] - u_rob.queue_rd_r[c];
          slot = u_rob.queue_rd_r[c][ID_W-1:0] + ID_W'(k);
          if ((PTR_W'(k) < held) && (int'(u_rob.queue_r[c][slot]) == id)) begin
            held_count = held_count + 1;
            if (int'(u_rob.id_client_r[id]) != c) held_count = held_count + 2;
          end
        end
      end
      queued_ok[id] = (held_count == ((u_rob.free_r[id] || releasing[id]) ? 0 : 1));
    end
  end

  // Heads of the client queues, against the ID table
  logic [NUM_CLIENTS-1:0] head_ok;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_head
    logic            held;
    logic [ID_W-1:0] head;

    assign held = (u_rob.queue_wr_r[c] != u_rob.queue_rd_r[c]);
    assign head = u_rob.head_id_r[c];
    assign head_ok[c] = (PTR_W'(u_rob.queue_wr_r[c] - u_rob.queue_rd_r[c]) <= PTR_W'(NUM_IDS)) &&
        (u_rob.head_ready_r[c] ==
                         (held && (u_rob.arrived_r[head] > {1'b0, u_rob.beat_r[c]}))) &&
        (held ? (u_rob.beat_r[c] <= u_rob.id_len_r[head]) : (u_rob.beat_r[c] == '0)) &&
        (!held || (!u_rob.free_r[head] && (head == u_rob.queue_r[c][u_rob.queue_rd_r[c][ID_W-1:0]]) &&
                   (u_rob.head_last_r[c] == (u_rob.beat_r[c] == u_rob.id_len_r[head])) &&
                   (u_rob.head_arrived_r[c] == u_rob.arrived_r[head]) &&
                   (u_rob.head_len_r[c] == u_rob.id_len_r[head])));
  end

  // The tracked request while beats of it are still to come
  logic tracked_ok;

  assign tracked_ok = !u_props.outstanding ||
      (!u_rob.free_r[u_props.id_r] && (u_rob.id_len_r[u_props.id_r] == u_props.len_r) &&
       (u_rob.arrived_r[u_props.id_r] == u_props.arrived_r));

  f_id_accounting :
  assert property (@(posedge i_clk) !i_rst_n || (id_ok == '1));
  f_queued :
  assert property (@(posedge i_clk) !i_rst_n || (queued_ok == '1));
  f_heads :
  assert property (@(posedge i_clk) !i_rst_n || (head_ok == '1));
  f_tracked :
  assert property (@(posedge i_clk) !i_rst_n || tracked_ok);
  f_round_robin :
  assert property (@(posedge i_clk) !i_rst_n || (int'(u_rob.rr_r) < NUM_CLIENTS));
`endif

`ifdef KR_FORMAL_DELIVERY
  localparam int PEND_W = ID_W + LEN_W + 2;
  localparam int OUT_W = DATA_W + 2;
  localparam int FIFO_ADDR_W = $clog2(OUT_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ENTRIES = OUT_DEPTH + 3;
  localparam int AHEAD_MAX = NUM_IDS * (1 << LEN_W) + OUT_DEPTH - 1;

  // Beats launched to each client and not yet delivered, oldest first: the
  // buffer's output, spare and fetch registers, its RAM from the read
  // pointer, then the beat in flight from the reorder RAM
  logic [NUM_CLIENTS-1:0]                         fifo_ok;
  logic [NUM_CLIENTS-1:0][ PEND_W-1:0]            launched;
  logic [NUM_CLIENTS-1:0][ENTRIES-1:0][OUT_W-1:0] entry;
  logic [NUM_CLIENTS-1:0]                         buffer_out;
  logic [NUM_CLIENTS-1:0]                         buffer_fetch;
  logic [NUM_CLIENTS-1:0]                         buffer_ram;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_buffer
    logic                    out_valid;
    logic                    spare_valid;
    logic                    fetch;
    logic [ FIFO_ADDR_W-1:0] wr_ptr;
    logic [ FIFO_ADDR_W-1:0] rd_ptr;
    logic [FIFO_COUNT_W-1:0] ram_count;

    assign out_valid = u_rob.g_out[c].u_out.out_valid_r;
    assign spare_valid = u_rob.g_out[c].u_out.spare_valid_r;
    assign fetch = u_rob.g_out[c].u_out.fetch_r;
    assign wr_ptr = u_rob.g_out[c].u_out.wr_ptr_r;
    assign rd_ptr = u_rob.g_out[c].u_out.rd_ptr_r;
    assign ram_count = u_rob.g_out[c].u_out.ram_count_r;

    assign buffer_out[c] = out_valid;
    assign buffer_fetch[c] = fetch;
    assign buffer_ram[c] = (ram_count != '0);
    assign launched[c] = PEND_W'(out_valid) + PEND_W'(spare_valid) + PEND_W'(fetch) +
                         PEND_W'(ram_count) + PEND_W'(u_rob.inflight_r[c]);
    assign fifo_ok[c] = (ram_count <= FIFO_COUNT_W'(OUT_DEPTH)) &&
        (wr_ptr == rd_ptr + FIFO_ADDR_W'(ram_count)) && (out_valid || !spare_valid) &&
        (launched[c] <= PEND_W'(OUT_DEPTH)) &&
        (PEND_W'(u_rob.used_r[c]) == launched[c]) &&
        (u_rob.room_r[c] == (launched[c] < PEND_W'(OUT_DEPTH)));

    always_comb begin
      logic [FIFO_COUNT_W+1:0] n;
      n = '0;
      entry[c] = '0;
      if (out_valid) begin
        entry[c][n] = u_rob.g_out[c].u_out.out_data_r;
        n = n + 1'b1;
      end
      if (spare_valid) begin
        entry[c][n] = u_rob.g_out[c].u_out.spare_data_r;
        n = n + 1'b1;
      end
      if (fetch) begin
        entry[c][n] = u_rob.g_out[c].u_out.u_ram.o_rd_data;
        n = n + 1'b1;
      end
      for (int k = 0; k < OUT_DEPTH; k++) begin
        if (FIFO_COUNT_W'(k) < ram_count) begin
          entry[c][n] = u_rob.g_out[c].u_out.u_ram.mem[rd_ptr+FIFO_ADDR_W'(k)];
          n = n + 1'b1;
        end
      end
      if (u_rob.inflight_r[c]) entry[c][n] = {u_rob.inflight_last_r, u_rob.u_ram.o_rd_data};
    end
  end

  // Beats owed to each client against the launched and queued beats
  logic [NUM_CLIENTS-1:0] account_ok;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_account
    always_comb begin
      logic [PEND_W-1:0] queued;
      logic [ PTR_W-1:0] held;
      held   = u_rob.queue_wr_r[c] - u_rob.queue_rd_r[c];
      queued = '0;
      for (int k = 0; k < NUM_IDS; k++) begin
        logic [ID_W-1:0] id;
        id = u_rob.queue_r[c][u_rob.queue_rd_r[c][ID_W-1:0]+ID_W'(k)];
        if (PTR_W'(k) < held) queued = queued + PEND_W'(u_rob.id_len_r[id]) + 1'b1;
      end
      account_ok[c] = (u_props.owed_r[c] == launched[c] + queued - PEND_W'(u_rob.beat_r[c]));
    end
  end

  // Queue position of every ID in the tracked client's queue, and the beats
  // of the requests ahead of each
  logic [CLIENT_W-1:0]             track_client;
  logic [ NUM_IDS-1:0]             in_queue;
  logic [ NUM_IDS-1:0][  ID_W-1:0] queue_pos;
  logic [ NUM_IDS-1:0][PEND_W-1:0] beats_before;

  assign track_client = u_props.track_client;

  always_comb begin
    logic [ PTR_W-1:0] held;
    logic [PEND_W-1:0] sum;
    held         = u_rob.queue_wr_r[track_client] - u_rob.queue_rd_r[track_client];
    sum          = '0;
    in_queue     = '0;
    queue_pos    = '0;
    beats_before = '0;
    for (int k = 0; k < NUM_IDS; k++) begin
      logic [ID_W-1:0] id;
      id = u_rob.queue_r[track_client][u_rob.queue_rd_r[track_client][ID_W-1:0]+ID_W'(k)];
      if (PTR_W'(k) < held) begin
        in_queue[id]     = 1'b1;
        queue_pos[id]    = ID_W'(k);
        beats_before[id] = sum;
        sum              = sum + PEND_W'(u_rob.id_len_r[id]) + 1'b1;
      end
    end
  end

  // The tracked beat, launched or still in the reorder RAM
  logic               tracked_launched;
  logic [   ID_W-1:0] track_id;
  logic [  LEN_W-1:0] track_beat;
  logic               track_last;
  logic [  OUT_W-1:0] track_entry;
  logic               position_ok;
  logic [NUM_IDS-1:0] before_ok;

  assign track_id = u_props.id_r;
  assign track_beat = u_props.track_beat_r;
  assign track_last = (track_beat == u_props.len_r);
  assign track_entry = {track_last, u_props.err_r, u_props.data_r};
  assign tracked_launched = (u_props.ahead_r < launched[track_client]);

  assign position_ok = !u_props.armed_r ||
      ((track_beat <= u_props.len_r) && (u_props.arrived_r <= {1'b0, u_props.len_r} + 1'b1) &&
       (u_props.got_r == (u_props.arrived_r > {1'b0, track_beat})) &&
       (tracked_launched ?
       (u_props.got_r &&
        (entry[track_client][u_props.ahead_r] == track_entry) &&
        (!u_props.outstanding ||
         (in_queue[track_id] && (queue_pos[track_id] == '0) &&
          (u_rob.beat_r[track_client] > track_beat)))) :
      (in_queue[track_id] && !u_rob.free_r[track_id] &&
       (u_rob.id_client_r[track_id] == track_client) &&
       (u_rob.id_len_r[track_id] == u_props.len_r) &&
       ((queue_pos[track_id] != '0) || (u_rob.beat_r[track_client] <= track_beat)) &&
       (u_props.ahead_r == launched[track_client] + beats_before[track_id] -
                           PEND_W'(u_rob.beat_r[track_client]) + PEND_W'(track_beat)) &&
       (u_props.got_r == (u_rob.arrived_r[track_id] > {1'b0, track_beat})) &&
       (u_props.arrived_r == u_rob.arrived_r[track_id]) &&
       (!u_props.got_r || (u_rob.u_ram.mem[{track_id, track_beat}] ==
                           {u_props.err_r, u_props.data_r})))));

  // Requests ahead of the tracked one that still wait for beats
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_before
    logic ahead;
    logic complete;

    assign ahead = in_queue[id] && (queue_pos[id] < queue_pos[track_id]);
    assign complete = (u_rob.arrived_r[id] == (BEAT_W)'(u_rob.id_len_r[id]) + 1'b1);
    assign before_ok[id] = (u_props.due_r[id] == owed_r[id]) &&
        (u_rob.free_r[id] || (u_props.id_client_r[id] == u_rob.id_client_r[id])) &&
        (!u_props.armed_r ||
         (u_props.before_r[id] == (!tracked_launched && ahead && !complete)));
  end

  // Cycles to the next delivery to the tracked client at most, from the
  // stage of its oldest launched beat, or from the round robin when none is
  // launched
  logic [31:0] next_delivery;

  always_comb begin
    if (buffer_out[track_client]) begin
      next_delivery = READY_STALL - 32'(u_props.low_r);
    end else if (buffer_fetch[track_client]) begin
      next_delivery = READY_STALL + 1;
    end else if (buffer_ram[track_client]) begin
      next_delivery = READY_STALL + 2;
    end else if (u_rob.inflight_r[track_client]) begin
      next_delivery = READY_STALL + 3;
    end else if (u_rob.rr_r == track_client) begin
      next_delivery = READY_STALL + 4;
    end else begin
      next_delivery = READY_STALL + 5;
    end
  end

  // Delivery clock against the beats still ahead
  logic timing_ok;

  assign timing_ok = u_props.fair_r && (u_props.low_r <= READY_STALL) &&
      (buffer_out[track_client] || (u_props.low_r == '0)) &&
      (u_props.go ?
       ((32'(u_props.since_r) + next_delivery < PROGRESS) &&
        (u_props.ahead_r <= PEND_W'(AHEAD_MAX)) &&
        (32'(u_props.wait_r) <= PROGRESS * (AHEAD_MAX - 32'(u_props.ahead_r)) +
                                32'(u_props.since_r))) :
       ((u_props.wait_r == '0) && (u_props.since_r == '0)));

  f_buffers :
  assert property (@(posedge i_clk) !i_rst_n || (fifo_ok == '1));
  f_account :
  assert property (@(posedge i_clk) !i_rst_n || (account_ok == '1));
  f_position :
  assert property (@(posedge i_clk) !i_rst_n || position_ok);
`ifdef KR_FORMAL_DELIVERY_TIME
  f_before :
  assert property (@(posedge i_clk) !i_rst_n || (before_ok == '1));
  f_timing :
  assert property (@(posedge i_clk) !i_rst_n || timing_ok);
`else
  logic unused_timing;

  assign unused_timing = ^{before_ok, timing_ok};
`endif
`endif

endmodule
