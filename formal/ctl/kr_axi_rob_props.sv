// ============================================================================
// kr_axi_rob_props.sv : read reorder ordering and ID properties
// ============================================================================

module kr_axi_rob_props
  import kr_pkg::*;
#(
    parameter  int NUM_CLIENTS = 3,
    parameter  int ID_W        = AXI_ID_W,
    parameter  int LEN_W       = BURST_LEN_W,
    parameter  int DATA_W      = AXI_DATA_W,
    parameter  int OUT_DEPTH   = 8,
    parameter  int READY_STALL = 2,
    parameter  int PROGRESS    = READY_STALL + NUM_CLIENTS + 4,
    parameter  bit TRACK_ANY   = 1'b0,
    localparam int CLIENT_W    = 2
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_track,
    input logic                               i_free_valid,
    input logic [       ID_W-1:0]             i_free_id,
    input logic                               i_alloc,
    input logic [   CLIENT_W-1:0]             i_alloc_client,
    input logic [      LEN_W-1:0]             i_alloc_len,
    input logic                               i_beat_valid,
    input logic [       ID_W-1:0]             i_beat_id,
    input logic [     DATA_W-1:0]             i_beat_data,
    input logic                               i_beat_err,
    input logic [NUM_CLIENTS-1:0]             i_rdata_valid,
    input logic [NUM_CLIENTS-1:0]             i_rdata_ready,
    input logic [NUM_CLIENTS-1:0][DATA_W-1:0] i_rdata_data,
    input logic [NUM_CLIENTS-1:0]             i_rdata_last,
    input logic [NUM_CLIENTS-1:0]             i_rdata_err
);

  localparam int NUM_IDS = 1 << ID_W;
  localparam int BEAT_W = LEN_W + 1;
  localparam int PEND_W = ID_W + LEN_W + 2;
  localparam int AHEAD_MAX = NUM_IDS * (1 << LEN_W) + OUT_DEPTH - 1;
  localparam int DELIVERY = PROGRESS * (AHEAD_MAX + 1);
  localparam int WAIT_W = $clog2(DELIVERY + 2);
  localparam int STALL_W = $clog2(READY_STALL + 2);

  // ==========================================================================
  // Tracked client and beat
  // ==========================================================================

  // The raw values hold whatever they start with, so a proof tracks a client
  // and beat of the solver's choice. i_track picks the request, a free input
  // in a proof.
  // A simulation sets TRACK_ANY and ties i_track high. It then tracks the
  // next request of whichever client allocates once the last tracked beat is
  // delivered, and steps the beat index on each, because a client drawn at
  // random may never issue a read in a given test.
  logic [CLIENT_W-1:0] track_client_raw_r;
  logic [   LEN_W-1:0] track_beat_r;
  logic [   LEN_W-1:0] next_beat_r;
  logic [CLIENT_W-1:0] arm_client;
  logic [   LEN_W-1:0] arm_beat;
  logic                arm;

  assign arm_beat = (next_beat_r <= i_alloc_len) ? next_beat_r : i_alloc_len;

  always_ff @(posedge i_clk) begin
    if (TRACK_ANY && arm) begin
      track_client_raw_r <= i_alloc_client;
      track_beat_r       <= arm_beat;
      next_beat_r        <= next_beat_r + 1'b1;
    end else begin
      track_client_raw_r <= track_client_raw_r;
      track_beat_r       <= track_beat_r;
      next_beat_r        <= next_beat_r;
    end
  end

  logic [CLIENT_W-1:0] track_client;

  assign track_client = (int'(track_client_raw_r) < NUM_CLIENTS) ? track_client_raw_r : '0;
  assign arm_client   = TRACK_ANY ? i_alloc_client : track_client;

  // ==========================================================================
  // Beats owed to each client
  // ==========================================================================

  logic [NUM_CLIENTS-1:0]             deliver;
  logic [NUM_CLIENTS-1:0][PEND_W-1:0] owed_r;

  assign deliver = i_rdata_valid & i_rdata_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        owed_r[c] <= owed_r[c] +
                     ((i_alloc && (int'(i_alloc_client) == c)) ? PEND_W'(i_alloc_len) + 1'b1 : '0) -
                     PEND_W'(deliver[c]);
      end
    end
  end

  // ==========================================================================
  // Tracked request
  // ==========================================================================

  logic              armed_r;
  logic [  ID_W-1:0] id_r;
  logic [ LEN_W-1:0] len_r;
  logic [BEAT_W-1:0] arrived_r;
  logic [PEND_W-1:0] ahead_r;
  logic              got_r;
  logic [DATA_W-1:0] data_r;
  logic              err_r;
  logic              tracked_beat_out;
  logic              outstanding;

  assign arm = i_track && !armed_r && i_alloc &&
               (TRACK_ANY || ((i_alloc_client == track_client) && (track_beat_r <= i_alloc_len)));
  assign tracked_beat_out = armed_r && deliver[track_client] && (ahead_r == '0);
  assign outstanding = armed_r && (arrived_r <= {1'b0, len_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      got_r   <= 1'b0;
    end else if (arm) begin
      armed_r <= 1'b1;
      got_r   <= 1'b0;
    end else if (tracked_beat_out) begin
      armed_r <= 1'b0;
    end else if (armed_r && i_beat_valid && (i_beat_id == id_r) &&
                 (arrived_r == {1'b0, track_beat_r})) begin
      got_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      id_r      <= i_free_id;
      len_r     <= i_alloc_len;
      arrived_r <= '0;
      ahead_r   <= owed_r[arm_client] - PEND_W'(deliver[arm_client]) +
                   PEND_W'(TRACK_ANY ? arm_beat : track_beat_r);
    end else begin
      if (i_beat_valid && (i_beat_id == id_r) && outstanding) begin
        arrived_r <= arrived_r + 1'b1;
        if (arrived_r == {1'b0, track_beat_r}) begin
          data_r <= i_beat_data;
          err_r  <= i_beat_err;
        end
      end
      if (armed_r && deliver[track_client] && (ahead_r != '0)) ahead_r <= ahead_r - 1'b1;
    end
  end

  // ==========================================================================
  // Delivery time
  // ==========================================================================

  // Beats still to arrive and the client of every ID, seen at the ports
  logic [NUM_IDS-1:0][  BEAT_W-1:0] due_r;
  logic [NUM_IDS-1:0][  BEAT_W-1:0] due_nxt;
  logic [NUM_IDS-1:0][CLIENT_W-1:0] id_client_r;

  always_comb begin
    due_nxt = due_r;
    if (i_beat_valid) due_nxt[i_beat_id] = due_r[i_beat_id] - 1'b1;
    if (i_alloc) due_nxt[i_free_id] = BEAT_W'(i_alloc_len) + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      due_r <= due_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) id_client_r[i_free_id] <= i_alloc_client;
  end

  // Requests of the tracked client ahead of the tracked one, with beats to come
  logic [NUM_IDS-1:0] before_r;

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (arm) begin
        before_r[id] <= (due_nxt[id] != '0) && (id_client_r[id] == arm_client) &&
                        (ID_W'(id) != i_free_id);
      end else begin
        before_r[id] <= before_r[id] && (due_nxt[id] != '0);
      end
    end
  end

  // Cycles in a row that the tracked client holds off a valid beat
  logic [STALL_W-1:0] low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_rdata_valid[track_client] || i_rdata_ready[track_client]) begin
      low_r <= '0;
    end else if (low_r <= STALL_W'(READY_STALL)) begin
      low_r <= low_r + 1'b1;
    end
  end

  // The clock starts once the tracked beat and every beat ahead of it have
  // arrived. A client stall past READY_STALL cycles in that time stops the
  // check of that beat, which only a simulation can show.
  logic              go;
  logic              fair_r;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] since_r;

  assign go = armed_r && got_r && (before_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !go || tracked_beat_out) begin
      wait_r  <= '0;
      since_r <= '0;
    end else begin
      if (wait_r <= WAIT_W'(DELIVERY)) wait_r <= wait_r + 1'b1;
      if (deliver[track_client]) since_r <= '0;
      else if (since_r <= WAIT_W'(DELIVERY)) since_r <= since_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !go) begin
      fair_r <= 1'b1;
    end else if (low_r > STALL_W'(READY_STALL)) begin
      fair_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic in_order;
  logic none_extra;
  logic id_kept;

  // The beat delivered at the tracked position is the tracked beat
  assign in_order = !tracked_beat_out ||
      (got_r && (i_rdata_data[track_client] == data_r) && (i_rdata_err[track_client] == err_r) &&
       (i_rdata_last[track_client] == (track_beat_r == len_r)));

  // No client receives more beats than it asked for
  always_comb begin
    none_extra = 1'b1;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (deliver[c] && (owed_r[c] == '0)) none_extra = 1'b0;
    end
  end

  // A delivery to the tracked client at least every PROGRESS cycles, and the
  // tracked beat within DELIVERY cycles of its start
  logic progress;
  logic delivered_in_time;

  logic fair;

  assign fair = fair_r && (low_r <= STALL_W'(READY_STALL));
  assign progress = !(go && fair) || (since_r < WAIT_W'(PROGRESS));
  assign delivered_in_time = !(go && fair) || (wait_r < WAIT_W'(DELIVERY));

  // An ID is not offered again before its last beat has arrived
  assign id_kept = !(i_free_valid && outstanding && (i_free_id == id_r));

`ifdef FORMAL

  // Each proof task builds one group of properties
`ifdef KR_FORMAL_DELIVERY_ORDER
  f_in_order :
  assert property (@(posedge i_clk) !i_rst_n || in_order);
  f_none_extra :
  assert property (@(posedge i_clk) !i_rst_n || none_extra);
`endif
`ifdef KR_FORMAL_DELIVERY_TIME
  f_progress :
  assert property (@(posedge i_clk) !i_rst_n || progress);
  f_delivered_in_time :
  assert property (@(posedge i_clk) !i_rst_n || delivered_in_time);
`endif
`ifdef KR_FORMAL_ORDER
  f_in_order :
  assert property (@(posedge i_clk) !i_rst_n || in_order);
  f_none_extra :
  assert property (@(posedge i_clk) !i_rst_n || none_extra);
  f_tracked_delivered :
  cover property (@(posedge i_clk) i_rst_n && tracked_beat_out && (track_beat_r != '0));
`endif
`ifdef KR_FORMAL_IDS
  f_id_kept :
  assert property (@(posedge i_clk) !i_rst_n || id_kept);
`endif

`elsif SYNTHESIS
`else

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tracked_beat_out |-> got_r && i_rdata_data[track_client] == data_r &&
                   i_rdata_err[track_client] == err_r &&
                   i_rdata_last[track_client] == (track_beat_r == len_r));
  a_none_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) none_extra);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && fair |-> since_r < WAIT_W'(PROGRESS));
  a_delivered_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && fair |-> wait_r < WAIT_W'(DELIVERY));
  a_id_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_free_valid && outstanding |-> i_free_id != id_r);

  c_tracked_delivered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tracked_beat_out);
  c_delivery_timed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tracked_beat_out && go && fair);

  // Tracked deliveries
  // A test that tracks any request fails when none is delivered, because the
  // order and time checks would then pass unexercised.
  int unsigned delivered_count;
  int unsigned timed_count;

  initial begin
    delivered_count = 0;
    timed_count     = 0;
    forever begin
      @(posedge i_clk);
      if (i_rst_n && tracked_beat_out) begin
        delivered_count++;
        if (go && fair) timed_count++;
      end
    end
  end

  final begin
    $display("%m: %0d tracked beats delivered, %0d of them timed", delivered_count, timed_count);
    if (TRACK_ANY && (delivered_count == 0)) $error("no tracked beat delivered");
  end

`endif

endmodule
