// ============================================================================
// kr_axi_mgr_props.sv : AXI manager channel properties
// ============================================================================

module kr_axi_mgr_props
  import kr_pkg::*;
#(
    parameter int STOP_BOUND = 2000,
    parameter int COUNT_W    = 12
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_track,
    input logic                 i_stop,
    input logic                 i_axi_idle,
    input logic                 i_arvalid,
    input logic                 i_arready,
    input logic [ AXI_ID_W-1:0] i_arid,
    input logic                 i_rvalid,
    input logic                 i_rready,
    input logic [ AXI_ID_W-1:0] i_rid,
    input logic [          1:0] i_rresp,
    input logic                 i_rlast,
    input logic                 i_bvalid,
    input logic                 i_bready,
    input logic [          1:0] i_bresp,
    input logic                 i_rd_err_valid,
    input logic                 i_wr_err_valid,
    input logic                 i_awvalid,
    input logic                 i_awready,
    input logic [AXI_LEN_W-1:0] i_awlen,
    input logic                 i_wvalid,
    input logic                 i_wready,
    input logic                 i_wlast
);

  localparam int BURSTS_W = $clog2(AXI_WR_MAX + 1) + 1;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = i_arvalid && i_arready;
  assign r_fire  = i_rvalid && i_rready;
  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign b_fire  = i_bvalid && i_bready;

  // ==========================================================================
  // Tracked read ID
  // ==========================================================================

  // The raw ID holds whatever value it starts with, so a proof tracks an ID
  // of the solver's choice and a simulation a random one.
  logic [AXI_ID_W-1:0] track_id_r;
  logic                id_busy_r;

  always_ff @(posedge i_clk) begin
    track_id_r <= track_id_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= 1'b0;
    end else if (ar_fire && (i_arid == track_id_r)) begin
      id_busy_r <= 1'b1;
    end else if (r_fire && i_rlast && (i_rid == track_id_r)) begin
      id_busy_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Tracked write burst
  // ==========================================================================

  // Bursts whose address is accepted and whose last beat is not
  logic [ BURSTS_W-1:0] open_r;
  logic                 armed_r;
  logic [ BURSTS_W-1:0] ahead_r;
  logic [AXI_LEN_W-1:0] len_r;
  logic [AXI_LEN_W-1:0] beat_r;
  logic                 own_beat;

  assign own_beat = armed_r && w_fire && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      armed_r <= 1'b0;
    end else begin
      open_r <= open_r + BURSTS_W'(aw_fire) - BURSTS_W'(w_fire && i_wlast);
      if (i_track && !armed_r && aw_fire) armed_r <= 1'b1;
      else if (own_beat && i_wlast) armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_track && !armed_r && aw_fire) begin
      ahead_r <= open_r - BURSTS_W'(w_fire && i_wlast);
      len_r   <= i_awlen;
      beat_r  <= '0;
    end else if (armed_r && w_fire) begin
      if (ahead_r != '0) begin
        if (i_wlast) ahead_r <= ahead_r - 1'b1;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stop
  // ==========================================================================

  logic [COUNT_W-1:0] stopped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_stop) begin
      stopped_r <= '0;
    end else if (stopped_r != COUNT_W'(STOP_BOUND)) begin
      stopped_r <= stopped_r + 1'b1;
    end
  end

  // ==========================================================================
  // Errors received
  // ==========================================================================

  logic rd_err_received_r;
  logic wr_err_received_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_received_r <= 1'b0;
      wr_err_received_r <= 1'b0;
    end else begin
      rd_err_received_r <= r_fire && i_rresp[1];
      wr_err_received_r <= b_fire && i_bresp[1];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic id_unique;
  logic w_after_aw;
  logic burst_length;
  logic stop_idle;
  logic rd_err_report;
  logic wr_err_report;

  // An ID is not presented again before the last beat of its burst
  assign id_unique = !(i_arvalid && (i_arid == track_id_r) && id_busy_r);

  // Write data never leads its address, and WLAST falls on beat AWLEN
  assign w_after_aw = !w_fire || (open_r != '0);
  assign burst_length = !own_beat || (i_wlast == (beat_r == len_r));

  assign stop_idle = (stopped_r != COUNT_W'(STOP_BOUND)) || i_axi_idle;

  // Each error is reported exactly in the cycle after the edge that received
  // it, so errors received in one edge are reported together
  assign rd_err_report = (i_rd_err_valid == rd_err_received_r);
  assign wr_err_report = (i_wr_err_valid == wr_err_received_r);

`ifdef FORMAL

  // Each proof task builds one group of properties
`ifdef KR_FORMAL_READ
  f_rready :
  assert property (@(posedge i_clk) !i_rst_n || i_rready);
  f_id_unique :
  assert property (@(posedge i_clk) !i_rst_n || id_unique);
  f_rd_err_report :
  assert property (@(posedge i_clk) !i_rst_n || rd_err_report);
`endif
`ifdef KR_FORMAL_WRITE
  f_w_after_aw :
  assert property (@(posedge i_clk) !i_rst_n || w_after_aw);
  f_burst_length :
  assert property (@(posedge i_clk) !i_rst_n || burst_length);
  f_wr_err_report :
  assert property (@(posedge i_clk) !i_rst_n || wr_err_report);
  f_burst_seen :
  cover property (@(posedge i_clk) i_rst_n && own_beat && i_wlast && (len_r != '0));
`endif
`ifdef KR_FORMAL_STOP
  f_stop_idle :
  assert property (@(posedge i_clk) !i_rst_n || stop_idle);
`endif

`elsif SYNTHESIS
`else

  a_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rready);
  a_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_arvalid && id_busy_r |-> i_arid != track_id_r);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> open_r != '0);
  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   own_beat |-> i_wlast == (beat_r == len_r));
  a_rd_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_err_report);
  a_wr_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_err_report);
  a_stop_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stopped_r == COUNT_W'(STOP_BOUND) |-> i_axi_idle);

  c_burst_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_beat && i_wlast);

`endif

endmodule
