// ============================================================================
// kr_ingress_port.sv : sample port, idle timing and lane FIFO
// ============================================================================

module kr_ingress_port
  import kr_pkg::*;
  import kr_ingress_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // AXI4-Stream port
    input  logic                    i_tvalid,
    output logic                    o_tready,
    input  logic  [AXIS_DATA_W-1:0] i_tdata,
    input  logic  [AXIS_USER_W-1:0] i_tuser,
    // Timeout limit of the acquiring frame
    input  logic                    i_timing,
    input  logic  [  TIMEOUT_W-1:0] i_timeout,
    // FIFO head and timeout flag to the controller
    output logic                    o_head_valid,
    output beat_t                   o_head,
    input  logic                    i_head_pop,
    output logic                    o_empty,
    output logic                    o_timeout,
    input  logic                    i_timeout_take
);

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  // ==========================================================================
  // Idle count
  // ==========================================================================

  logic [TIMEOUT_W-1:0] idle_r;
  logic                 idle_max;
  logic                 fifo_ready;
  logic                 push;

  assign idle_max = &idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '1;
    end else if (i_tvalid) begin
      idle_r <= '0;
    end else if (!idle_max) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  // ==========================================================================
  // Timeout flag
  // ==========================================================================

  // The flag belongs after the last accepted beat. It is taken by the
  // controller once the FIFO is empty, or moves onto the next beat written.
  logic timeout_r;
  logic timeout_hit;
  logic armed_r;

  assign timeout_hit = i_timing && armed_r && !i_tvalid &&
                       ((TIMEOUT_W + 1)'(idle_r) + 1'b1 >= (TIMEOUT_W + 1)'(i_timeout));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r <= 1'b0;
      armed_r   <= 1'b0;
    end else begin
      if (push) begin
        timeout_r <= 1'b0;
        armed_r   <= 1'b1;
      end else if (timeout_hit) begin
        timeout_r <= 1'b1;
        armed_r   <= 1'b0;
      end else if (i_timeout_take) begin
        timeout_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Lane FIFO
  // ==========================================================================

  beat_t               beat_in;
  logic  [COUNT_W-1:0] count;

  // TREADY is gated by the reset input itself, because it must be low in
  // reset and high in the first cycle after it.
  assign o_tready = i_rst_n && fifo_ready;
  assign push     = i_tvalid && o_tready;

  always_comb begin
    beat_in                = '0;
    beat_in.data           = i_tdata;
    beat_in.soc            = i_tuser[TUSER_SOC];
    beat_in.tx             = i_tuser[TUSER_TX_LSB+:4];
    beat_in.group          = i_tuser[TUSER_GROUP];
    beat_in.timeout_before = timeout_r && !i_timeout_take;
    beat_in.idle           = (idle_r > TIMEOUT_W'({IDLE_W{1'b1}})) ? '1 : idle_r[IDLE_W-1:0];
  end

  logic  fifo_valid;
  logic  fifo_pop;
  beat_t fifo_head;

  kr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (beat_in),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      .o_count(count)
  );

  // Head register, so the controller's pop never reaches the FIFO pointers
  kr_skid #(
      .WIDTH($bits(beat_t))
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(fifo_pop),
      .i_data (fifo_head),
      .o_valid(o_head_valid),
      .i_ready(i_head_pop),
      .o_data (o_head)
  );

  assign o_empty   = (count == '0) && !o_head_valid;
  assign o_timeout = timeout_r;

  // Assertions
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);
  a_take_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout_take |-> timeout_r && o_empty);
  a_axis_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ));
`endif

endmodule
