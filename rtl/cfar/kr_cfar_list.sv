// ============================================================================
// kr_cfar_list.sv : detection list RAM, counts and output stream
// ============================================================================

module kr_cfar_list
  import kr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic [  CTX_W-1:0] i_ctx,
    input  logic [  DET_W-1:0] i_limit,
    // Detections in list order
    input  logic               i_push,
    input  logic [POWER_W-1:0] i_power,
    input  logic [POWER_W-1:0] i_noise,
    input  logic [ RBIN_W-1:0] i_rbin,
    input  logic [ DBIN_W-1:0] i_dbin,
    input  logic               i_done,
    // List stream
    output logic               o_det_valid,
    input  logic               i_det_ready,
    output det_t               o_det,
    output logic [ STAT_W-1:0] o_total,
    output logic               o_overflow,
    output logic               o_finished
);

  localparam int ADDR_W = $clog2(DET_MAX);
  localparam int ENTRY_W = 2 * POWER_W + RBIN_W + DBIN_W;

  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [POWER_W-1:0] noise;
    logic [RBIN_W-1:0]  rbin;
    logic [DBIN_W-1:0]  dbin;
  } entry_t;

  // ==========================================================================
  // Write side and counts
  // ==========================================================================

  logic   [ DET_W-1:0] listed_r;
  logic   [STAT_W-1:0] total_r;
  logic                overflow_r;
  logic                done_r;
  logic                list_write;
  entry_t              write_entry;

  assign list_write  = i_push && (listed_r < i_limit);
  assign write_entry = '{power: i_power, noise: i_noise, rbin: i_rbin, dbin: i_dbin};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      listed_r   <= '0;
      total_r    <= '0;
      overflow_r <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      if (list_write) listed_r <= listed_r + DET_W'(1);
      if (i_push) total_r <= total_r + STAT_W'(1);
      if (i_push && !list_write) overflow_r <= 1'b1;
      if (i_done) done_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Read-ahead queue
  // ==========================================================================

  // Up to two entries are held or in flight, so a stalled consumer never loses
  // a RAM read. The eof entry takes the place of a read once the list is empty.
  logic [DET_W-1:0] read_index_r;
  logic             fetch;
  logic             fetch_eof;
  logic             fetch_r;
  logic             fetch_eof_r;
  logic [DET_W-1:0] fetch_index_r;
  logic             eof_issued_r;
  logic             head_valid_r;
  det_t             head_r;
  logic             spare_valid_r;
  det_t             spare_r;
  logic             pop;
  logic [      1:0] occupancy;
  logic             room;
  det_t             landing;

  assign pop = head_valid_r && i_det_ready;
  assign occupancy = 2'(head_valid_r) + 2'(spare_valid_r) + 2'(fetch_r || fetch_eof_r);
  assign room = (occupancy - 2'(pop)) < 2'd2;
  assign fetch = room && (read_index_r != listed_r);
  assign fetch_eof = room && !fetch && done_r && !eof_issued_r && !fetch_r;

  entry_t read_entry;

  kr_ram_1r1w #(
      .DEPTH(DET_MAX),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (list_write),
      .i_wr_addr(listed_r[ADDR_W-1:0]),
      .i_wr_data(write_entry),
      .i_rd_en  (fetch),
      .i_rd_addr(read_index_r[ADDR_W-1:0]),
      .o_rd_data(read_entry)
  );

  always_comb begin
    landing = '0;
    landing.ctx = i_ctx;
    landing.index = fetch_index_r;
    if (fetch_eof_r) begin
      landing.eof = 1'b1;
    end else begin
      landing.power = read_entry.power;
      landing.noise = read_entry.noise;
      landing.rbin  = read_entry.rbin;
      landing.dbin  = read_entry.dbin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_index_r  <= '0;
      fetch_r       <= 1'b0;
      fetch_eof_r   <= 1'b0;
      eof_issued_r  <= 1'b0;
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      fetch_r     <= fetch;
      fetch_eof_r <= fetch_eof;
      if (fetch) read_index_r <= read_index_r + DET_W'(1);
      if (fetch_eof) eof_issued_r <= 1'b1;

      // Queue order is head, spare, landing
      if (!head_valid_r || pop) begin
        head_valid_r  <= spare_valid_r || fetch_r || fetch_eof_r;
        spare_valid_r <= spare_valid_r && (fetch_r || fetch_eof_r);
      end else begin
        spare_valid_r <= spare_valid_r || fetch_r || fetch_eof_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) fetch_index_r <= read_index_r;
    else if (fetch_eof) fetch_index_r <= listed_r;
    if (!head_valid_r || pop) begin
      head_r <= spare_valid_r ? spare_r : landing;
      if (spare_valid_r) spare_r <= landing;
    end else if (!spare_valid_r) begin
      spare_r <= landing;
    end
  end

  assign o_det_valid = head_valid_r;
  assign o_det = head_r;
  assign o_total = total_r;
  assign o_overflow = overflow_r;
  assign o_finished = pop && head_r.eof;

  // Assertions
`ifndef SYNTHESIS
  a_det_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_det_valid && !i_det_ready |=> o_det_valid && $stable(
      o_det
  ));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) occupancy <= 2'd2);
  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   listed_r <= i_limit && read_index_r <= listed_r);
  a_one_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_finished |=> !o_det_valid);
  a_no_push_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) done_r |-> !i_push);
`endif

endmodule
