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
  logic                               all_free;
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
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_free_valid  (free_valid),
      .o_free_id     (free_id),
      .i_alloc       (i_alloc),
      .i_alloc_client(i_alloc_client),
      .i_alloc_len   (i_alloc_len),
      .o_client_slots(client_slots),
      .o_all_free    (all_free),
      .i_beat_valid  (i_beat_valid),
      .i_beat_id     (i_beat_id),
      .i_beat_data   (i_beat_data),
      .i_beat_err    (i_beat_err),
      .i_beat_last   (beat_last),
      .o_release     (release_valid),
      .o_release_id  (release_id),
      .o_rdata_valid (rdata_valid),
      .i_rdata_ready (i_rdata_ready),
      .o_rdata_data  (rdata_data),
      .o_rdata_last  (rdata_last),
      .o_rdata_err   (rdata_err)
  );

  kr_axi_rob_props #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .ID_W       (ID_W),
      .LEN_W      (LEN_W),
      .DATA_W     (DATA_W)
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

  assign unused_outputs = ^{client_slots, all_free, release_valid, release_id};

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

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

`ifdef KR_FORMAL_IDS
  // Beats of every ID, counted from its allocation to its release
  logic [NUM_IDS-1:0] id_ok;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    assign id_ok[id] = u_rob.free_r[id] ?
        ((owed_r[id] == '0) && (u_rob.arrived_r[id] == '0)) :
        ((BEAT_W + 1)'(u_rob.arrived_r[id]) + (BEAT_W + 1)'(owed_r[id]) ==
         (BEAT_W + 1)'(u_rob.id_len_r[id]) + 1'b1);
  end

  // Every allocated ID sits in exactly one queue position, of its own client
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
      queued_ok[id] = (held_count == (u_rob.free_r[id] ? 0 : 1));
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
`endif

endmodule
