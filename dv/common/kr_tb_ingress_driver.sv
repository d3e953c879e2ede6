// ============================================================================
// kr_tb_ingress_driver.sv : chirp sources, arming and window load
// ============================================================================

module kr_tb_ingress_driver
  import kr_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_rearm,
    output logic        [NPORT-1:0]                  o_tvalid,
    input  logic        [NPORT-1:0]                  i_tready,
    output logic        [NPORT-1:0][AXIS_DATA_W-1:0] o_tdata,
    output logic        [NPORT-1:0][AXIS_USER_W-1:0] o_tuser,
    output logic                                     o_arm_valid,
    output logic        [CTX_W-1:0]                  o_arm_ctx,
    input  logic                                     i_frame_start,
    input  logic        [CTX_W-1:0]                  i_frame_start_ctx,
    output logic                                     o_ram_wr_valid,
    output cfg_ram_wr_t                              o_ram_wr
);

  int rearm_wait;

  for (genvar port = 0; port < NPORT; port++) begin : g_src
    kr_axis_src u_src (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .o_tvalid(o_tvalid[port]),
        .i_tready(i_tready[port]),
        .o_tdata (o_tdata[port]),
        .o_tuser (o_tuser[port])
    );
  end

  // ==========================================================================
  // Script steps
  // ==========================================================================

  // Reads the rest of a "B port gap user data" line and queues the beat
  task automatic push_beat(input int file);
    int                     port;
    int                     gap;
    logic [AXIS_USER_W-1:0] user;
    logic [AXIS_DATA_W-1:0] data;

    void'($fscanf(file, "%d %d %h %h\n", port, gap, user, data));
    if (port == 0) g_src[0].u_src.push(gap, user, data);
    else g_src[1].u_src.push(gap, user, data);
  endtask

  task automatic arm(input int ctx);
    o_arm_valid <= 1'b1;
    o_arm_ctx   <= CTX_W'(ctx);
  endtask

  task automatic disarm();
    o_arm_valid <= 1'b0;
    rearm_wait = 0;
  endtask

  // Writes every "bank address value" line of a file into the range window
  task automatic load_window(input string path);
    int file;
    int bank;
    int addr;
    int value;

    file = $fopen(path, "r");
    while ($fscanf(
        file, "%d %d %d\n", bank, addr, value
    ) == 3) begin
      o_ram_wr_valid <= 1'b1;
      o_ram_wr.ram   <= RAM_RWIN;
      o_ram_wr.bank  <= bank[0];
      o_ram_wr.addr  <= CFG_RAM_ADDR_W'(addr);
      o_ram_wr.data  <= 32'(value);
      @(posedge i_clk);
    end
    o_ram_wr_valid <= 1'b0;
    $fclose(file);
  endtask

  function automatic bit idle();
    return g_src[0].u_src.idle() && g_src[1].u_src.idle();
  endfunction

  // ==========================================================================
  // Arming
  // ==========================================================================

  // The armed context is taken at frame start, and the next one is armed two
  // cycles later when i_rearm is set
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_frame_start) begin
        o_arm_valid <= 1'b0;
        if (i_rearm) begin
          rearm_wait = 2;
          o_arm_ctx <= i_frame_start_ctx + 1'b1;
        end
      end else if (rearm_wait > 0) begin
        rearm_wait--;
        if (rearm_wait == 0) o_arm_valid <= 1'b1;
      end
    end
  end

  initial begin
    rearm_wait     = 0;
    o_arm_valid    = 1'b0;
    o_arm_ctx      = '0;
    o_ram_wr_valid = 1'b0;
    o_ram_wr       = '0;
  end

endmodule
