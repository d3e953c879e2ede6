// ============================================================================
// tb_ctl.sv : register file, ring and frame scheduler testbench
// ============================================================================

module tb_ctl #(
    parameter int NR_MAX = kr_pkg::NR_MAX,
    parameter int ND_MAX = kr_pkg::ND_MAX
);
  import kr_pkg::*;

  localparam int CLK_HALF_PS = 938;
  localparam int NUM_FRAMES = 34;

  // Register offsets
  localparam logic [15:0] R_ID = 16'h000;
  localparam logic [15:0] R_VERSION = 16'h004;
  localparam logic [15:0] R_CTRL = 16'h008;
  localparam logic [15:0] R_STATUS = 16'h00C;
  localparam logic [15:0] R_RING_BASE_LO = 16'h010;
  localparam logic [15:0] R_RING_BASE_HI = 16'h014;
  localparam logic [15:0] R_RING_SIZE = 16'h018;
  localparam logic [15:0] R_RING_TAIL = 16'h01C;
  localparam logic [15:0] R_RING_HEAD = 16'h020;
  localparam logic [15:0] R_IRQ_STATUS = 16'h030;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h034;
  localparam logic [15:0] R_SHADOW_COMMIT = 16'h040;
  localparam logic [15:0] R_DC_SHIFT = 16'h044;
  localparam logic [15:0] R_FRAME_GAP = 16'h048;
  localparam logic [15:0] R_CHIRP_TIMEOUT = 16'h04C;
  localparam logic [15:0] R_INTF_THRESH = 16'h050;
  localparam logic [15:0] R_CFAR_SCALE_D = 16'h058;
  localparam logic [15:0] R_CFAR_SCALE_R = 16'h05C;
  localparam logic [15:0] R_JAC_CTRL = 16'h06C;
  localparam logic [15:0] R_ERR_STATUS = 16'h080;
  localparam logic [15:0] R_ERR_ADDR_LO = 16'h084;
  localparam logic [15:0] R_ERR_ADDR_HI = 16'h088;
  localparam logic [15:0] R_ERR_RING_INDEX = 16'h08C;
  localparam logic [15:0] R_ERR_FRAME_ID = 16'h090;
  localparam logic [15:0] R_DISCARD_COUNT = 16'h094;
  localparam logic [15:0] R_FRAME_COUNT = 16'h098;
  localparam logic [15:0] R_RAM_CTRL = 16'h100;
  localparam logic [15:0] R_RAM_DATA = 16'h104;

  localparam logic [27:0] RING_PAGE = 28'h00050;

  // Doppler read and write-back whose error responses meet
  localparam logic [39:0] MEET_RD_ADDR = 40'h7A_0092_4600;
  localparam logic [39:0] MEET_WR_ADDR = 40'h7A_0091_6000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #(CLK_HALF_PS) i_clk = !i_clk;

  longint cycle_count = 0;
  always @(posedge i_clk) cycle_count++;

  int errors = 0;

  task automatic fail(input string msg);
    $display("ERROR: %s", msg);
    errors++;
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '1;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  kr_tb_axi_if axi (
      .clk  (i_clk),
      .rst_n(i_rst_n)
  );

  logic                    irq_done;
  logic                    irq_overflow;
  logic                    irq_error;
  frame_cfg_t  [ NCTX-1:0] ctx_cfg;
  logic                    ram_wr_valid;
  cfg_ram_wr_t             ram_wr;
  logic                    arm_valid;
  logic        [CTX_W-1:0] arm_ctx;
  logic                    frame_start = 1'b0;
  logic        [CTX_W-1:0] frame_start_ctx = '0;
  logic                    acq_abort;
  logic        [CTX_W-1:0] acq_abort_ctx;
  logic                    acq_end_valid = 1'b0;
  logic        [CTX_W-1:0] acq_end_ctx = '0;
  input_err_e              acq_end_err = IERR_NONE;
  logic        [     12:0] acq_end_chirp = '0;
  logic        [     31:0] acq_end_sat = '0;
  logic        [     31:0] acq_end_blank = '0;
  logic                    discard_chirp = 1'b0;
  logic                    acq_done_valid = 1'b0;
  logic        [CTX_W-1:0] acq_done_ctx = '0;
  logic        [     15:0] acq_done_corr = '0;
  logic        [     15:0] acq_done_uncorr = '0;
  logic                    proc_start;
  logic        [CTX_W-1:0] proc_ctx;
  logic                    proc_abort;
  logic                    proc_idle = 1'b1;
  logic        [     31:0] det_total = '0;
  logic                    det_overflow = 1'b0;
  logic                    det_eof = 1'b0;
  logic                    pc_valid = 1'b0;
  logic                    pc_ready;
  pc_item_t                pc_item = '0;
  logic                    cube_wreq_valid = 1'b0;
  logic                    cube_wreq_ready;
  mem_req_t                cube_wreq = '0;
  logic                    cube_wdata_valid = 1'b0;
  logic                    cube_wdata_ready;
  mem_wdata_t              cube_wdata = '0;
  logic                    cube_bresp_valid;
  mem_bresp_t              cube_bresp;
  logic                    dfft_rreq_valid = 1'b0;
  logic                    dfft_rreq_ready;
  mem_req_t                dfft_rreq = '0;
  logic                    dfft_rdata_valid;
  mem_rdata_t              dfft_rdata;
  logic                    dfft_wreq_valid = 1'b0;
  logic                    dfft_wreq_ready;
  mem_req_t                dfft_wreq = '0;
  logic                    dfft_wdata_valid = 1'b0;
  logic                    dfft_wdata_ready;
  mem_wdata_t              dfft_wdata = '0;
  logic                    dfft_bresp_valid;
  mem_bresp_t              dfft_bresp;
  logic                    snap_rreq_ready;
  logic                    snap_rdata_valid;
  mem_rdata_t              snap_rdata;

  kr_ctl dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (psel),
      .i_apb_penable        (penable),
      .i_apb_pwrite         (pwrite),
      .i_apb_paddr          (paddr),
      .i_apb_pwdata         (pwdata),
      .i_apb_pstrb          (pstrb),
      .i_apb_pprot          (3'b000),
      .o_apb_prdata         (prdata),
      .o_apb_pready         (pready),
      .o_apb_pslverr        (pslverr),
      .o_axi_awvalid        (axi.awvalid),
      .i_axi_awready        (axi.awready),
      .o_axi_awid           (axi.awid),
      .o_axi_awaddr         (axi.awaddr),
      .o_axi_awlen          (axi.awlen),
      .o_axi_awsize         (axi.awsize),
      .o_axi_awburst        (axi.awburst),
      .o_axi_awcache        (axi.awcache),
      .o_axi_awprot         (axi.awprot),
      .o_axi_wvalid         (axi.wvalid),
      .i_axi_wready         (axi.wready),
      .o_axi_wdata          (axi.wdata),
      .o_axi_wstrb          (axi.wstrb),
      .o_axi_wlast          (axi.wlast),
      .i_axi_bvalid         (axi.bvalid),
      .o_axi_bready         (axi.bready),
      .i_axi_bid            (axi.bid),
      .i_axi_bresp          (axi.bresp),
      .o_axi_arvalid        (axi.arvalid),
      .i_axi_arready        (axi.arready),
      .o_axi_arid           (axi.arid),
      .o_axi_araddr         (axi.araddr),
      .o_axi_arlen          (axi.arlen),
      .o_axi_arsize         (axi.arsize),
      .o_axi_arburst        (axi.arburst),
      .o_axi_arcache        (axi.arcache),
      .o_axi_arprot         (axi.arprot),
      .i_axi_rvalid         (axi.rvalid),
      .o_axi_rready         (axi.rready),
      .i_axi_rid            (axi.rid),
      .i_axi_rdata          (axi.rdata),
      .i_axi_rresp          (axi.rresp),
      .i_axi_rlast          (axi.rlast),
      .o_irq_done           (irq_done),
      .o_irq_overflow       (irq_overflow),
      .o_irq_error          (irq_error),
      .o_ctx_cfg            (ctx_cfg),
      .o_ram_wr_valid       (ram_wr_valid),
      .o_ram_wr             (ram_wr),
      .o_arm_valid          (arm_valid),
      .o_arm_ctx            (arm_ctx),
      .i_frame_start        (frame_start),
      .i_frame_start_ctx    (frame_start_ctx),
      .o_acq_abort          (acq_abort),
      .o_acq_abort_ctx      (acq_abort_ctx),
      .i_acq_end_valid      (acq_end_valid),
      .i_acq_end_ctx        (acq_end_ctx),
      .i_acq_end_err        (acq_end_err),
      .i_acq_end_chirp      (acq_end_chirp),
      .i_acq_end_sat_count  (acq_end_sat),
      .i_acq_end_blank_count(acq_end_blank),
      .i_discard_chirp      (discard_chirp),
      .i_acq_done_valid     (acq_done_valid),
      .i_acq_done_ctx       (acq_done_ctx),
      .i_acq_done_ecc_corr  (acq_done_corr),
      .i_acq_done_ecc_uncorr(acq_done_uncorr),
      .o_proc_start         (proc_start),
      .o_proc_ctx           (proc_ctx),
      .o_proc_abort         (proc_abort),
      .i_proc_idle          (proc_idle),
      .i_det_total          (det_total),
      .i_det_overflow       (det_overflow),
      .i_det_eof            (det_eof),
      .i_pc_valid           (pc_valid),
      .o_pc_ready           (pc_ready),
      .i_pc                 (pc_item),
      .i_cube_wreq_valid    (cube_wreq_valid),
      .o_cube_wreq_ready    (cube_wreq_ready),
      .i_cube_wreq          (cube_wreq),
      .i_cube_wdata_valid   (cube_wdata_valid),
      .o_cube_wdata_ready   (cube_wdata_ready),
      .i_cube_wdata         (cube_wdata),
      .o_cube_bresp_valid   (cube_bresp_valid),
      .o_cube_bresp         (cube_bresp),
      .i_dfft_rreq_valid    (dfft_rreq_valid),
      .o_dfft_rreq_ready    (dfft_rreq_ready),
      .i_dfft_rreq          (dfft_rreq),
      .o_dfft_rdata_valid   (dfft_rdata_valid),
      .i_dfft_rdata_ready   (1'b1),
      .o_dfft_rdata         (dfft_rdata),
      .i_dfft_wreq_valid    (dfft_wreq_valid),
      .o_dfft_wreq_ready    (dfft_wreq_ready),
      .i_dfft_wreq          (dfft_wreq),
      .i_dfft_wdata_valid   (dfft_wdata_valid),
      .o_dfft_wdata_ready   (dfft_wdata_ready),
      .i_dfft_wdata         (dfft_wdata),
      .o_dfft_bresp_valid   (dfft_bresp_valid),
      .o_dfft_bresp         (dfft_bresp),
      .i_snap_rreq_valid    (1'b0),
      .o_snap_rreq_ready    (snap_rreq_ready),
      .i_snap_rreq          ('0),
      .o_snap_rdata_valid   (snap_rdata_valid),
      .i_snap_rdata_ready   (1'b1),
      .o_snap_rdata         (snap_rdata)
  );

  // Build size, left out of a gate-level run because the netlist has no
  // parameters
`ifndef KR_GLS
  defparam dut.NR_MAX = NR_MAX, dut.ND_MAX = ND_MAX;
`endif

  kr_tb_axi_mem #(
      .READ_LATENCY (40),
      .WRITE_LATENCY(30)
  ) mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .axi    (axi)
  );

  // ==========================================================================
  // APB tasks
  // ==========================================================================

  task automatic cycles(input int n);
    repeat (n) @(posedge i_clk);
    @(negedge i_clk);
  endtask

  // Starts at a falling edge and ends at the falling edge after completion
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    @(negedge i_clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      @(negedge i_clk);
      #1;
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge i_clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] unused_data;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hF, unused_data, err, waits);
    if (err != expect_err)
      fail($sformatf("write %h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    int waits;
    apb(1'b0, addr, '0, 4'hF, data, err, waits);
    if (err != expect_err)
      fail($sformatf("read %h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf("register %h reads %h, expected %h", addr, data & mask, value & mask));
    end
  endtask

  // ==========================================================================
  // Frame plans and descriptors
  // ==========================================================================

  typedef struct {
    bit         cfg_error;
    int         cfg_fault;
    input_err_e input_err;
    int         err_chirp;
    bit         cube_err;
    bit         read_err;
    bit         meet_err;
    int         meet_skew;
    logic [1:0] meet_rresp;
    logic [1:0] meet_bresp;
    bit         status_err;
    int         ecc_uncorr;
    int         records;
    int         record_limit;
    int         proc_delay;
    int         idle_tail;
    int         detections;
    bit         det_overflow;
    cube_mant_e cube_mant;
    int         log2_nr;
    int         log2_nd;
  } plan_t;

  plan_t   plan                [NUM_FRAMES];
  pc_rec_t sent                [NUM_FRAMES] [$];
  int      retired_ids         [         $];
  bit      auto_units = 0;
  longint  done_cycle          [NUM_FRAMES];
  longint  idle_cycle          [NUM_FRAMES];
  longint  start_cycle         [NUM_FRAMES];
  int      back_end_frames = 0;
  int      start_pulses = 0;
  int      aborts_acq = 0;
  int      aborts_proc = 0;

  function automatic logic [27:0] cube_page(input int f);
    return 28'h01000 + 28'(f) * 28'h10;
  endfunction

  function automatic logic [27:0] pc_page(input int f);
    return 28'h02000 + 28'(f) * 28'h10;
  endfunction

  function automatic logic [27:0] status_page(input int f);
    return 28'h03000 + 28'(f);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] read_err_addr(input int f);
    return {28'h04000 + 28'(f), 12'h000};
  endfunction

  function automatic void plan_default(input int f);
    plan[f].cfg_error    = 0;
    plan[f].cfg_fault    = 0;
    plan[f].input_err    = IERR_NONE;
    plan[f].err_chirp    = 0;
    plan[f].cube_err     = 0;
    plan[f].read_err     = 0;
    plan[f].meet_err     = 0;
    plan[f].meet_skew    = 0;
    plan[f].meet_rresp   = RESP_SLVERR;
    plan[f].meet_bresp   = RESP_SLVERR;
    plan[f].status_err   = 0;
    plan[f].ecc_uncorr   = 0;
    plan[f].records      = 5;
    plan[f].record_limit = 64;
    plan[f].proc_delay   = 20;
    plan[f].idle_tail    = 8;
    plan[f].detections   = 5;
    plan[f].det_overflow = 0;
    plan[f].cube_mant    = cube_mant_e'(f % 3);
    plan[f].log2_nr      = 7;
    plan[f].log2_nd      = 5;
  endfunction

  // Builds the descriptor of frame f in ring slot s
  task automatic put_descriptor(input int slot, input int f, input bit rwin_bank = 0,
                                input bit steer_bank = 0);
    logic [31:0] word[16];
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_DATA_W-1:0] beat;
    for (int w = 0; w < 16; w++) word[w] = '0;
    word[0] = {
      1'b0, 1'b0, 1'b0, 1'b0, 4'd2, 4'(plan[f].log2_nd), 4'(plan[f].log2_nr), 16'(f + 16'h100)
    };
    word[1] = {1'b0, 5'd3, 6'd3, 3'd2, 4'd4, 4'd2, 5'd4, 2'd0, 2'd0};
    word[2] = {10'd0, 11'd4, 11'd64};
    word[3] = {8'd0, plan[f].cube_mant, 4'd0, rwin_bank, 3'd0, 3'd3, 11'(plan[f].record_limit)};
    word[3][20] = steer_bank;
    word[4] = {4'd0, cube_page(f)};
    word[5] = {4'd0, 28'h05000};
    word[6] = {4'd0, 28'h06000};
    word[7] = {4'd0, 28'h07000};
    word[8] = {4'd0, pc_page(f)};
    word[9] = {4'd0, status_page(f)};
    // Field faults; 6 is the largest Doppler window that fits Nd = 32, and
    // 9 is the CUBE_MANT code that no mode has
    case (plan[f].cfg_fault)
      1: word[0][19:16] = 4'd6;
      2: word[12] = 32'h0000_0100;
      3: word[1][12:4] = {4'd2, 5'd16};
      4: word[2][21:11] = 11'd65;
      5: word[1][25:20] = 6'd8;
      6: word[1][12:4] = {4'd0, 5'd15};
      7: word[0][27:24] = 4'd13;
      8: word[4][28] = 1'b1;
      9: word[3][23:22] = 2'd3;
      10: word[3][24] = 1'b1;
      11: word[3][31] = 1'b1;
      default: ;
    endcase
    base = {RING_PAGE, 12'h000} + AXI_ADDR_W'(slot) * 64;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < 8; w++) beat[32*w+:32] = word[8*b+w];
      mem.poke(base + 32 * b, beat);
    end
  endtask

  // Address handshakes
  int address_count = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && ((axi.awvalid && axi.awready) || (axi.arvalid && axi.arready))) address_count++;
  end

  // Status writes in the order they are issued
  always @(posedge i_clk) begin
    if (i_rst_n && axi.awvalid && axi.awready && axi.awaddr[39:12] >= 28'h03000 &&
        axi.awaddr[39:12] < 28'h03000 + NUM_FRAMES) begin
      retired_ids.push_back(int'(axi.awaddr[39:12] - 28'h03000));
    end
  end

  // ==========================================================================
  // Unit models
  // ==========================================================================

  bit acq_abort_seen[NCTX];
  bit proc_abort_seen;
  int cube_outstanding = 0;
  int dfft_beats = 0;
  int dfft_beat_errs = 0;
  int dfft_bresps = 0;
  int dfft_bresp_errs = 0;

  // Doppler client traffic
  always @(posedge i_clk) begin
    if (i_rst_n && dfft_rdata_valid) begin
      dfft_beats++;
      if (dfft_rdata.err) dfft_beat_errs++;
    end
    if (i_rst_n && dfft_bresp_valid) begin
      dfft_bresps++;
      if (dfft_bresp.err) dfft_bresp_errs++;
    end
  end

  // Edges that receive the first errored read beat and write response, and
  // the first edge that sees the error interrupt
  longint rd_err_cycle = -1;
  longint wr_err_cycle = -1;
  longint irq_err_cycle = -1;

  always @(posedge i_clk) begin
    if (i_rst_n && axi.rvalid && axi.rready && axi.rresp[1] && rd_err_cycle < 0) begin
      rd_err_cycle = cycle_count;
    end
    if (i_rst_n && axi.bvalid && axi.bready && axi.bresp[1] && wr_err_cycle < 0) begin
      wr_err_cycle = cycle_count;
    end
    if (i_rst_n && irq_error && irq_err_cycle < 0) irq_err_cycle = cycle_count;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      proc_abort_seen  = 0;
      cube_outstanding = 0;
      for (int x = 0; x < NCTX; x++) acq_abort_seen[x] = 0;
    end else begin
      if (acq_abort) begin
        acq_abort_seen[acq_abort_ctx] = 1;
        aborts_acq++;
      end
      if (proc_abort) begin
        proc_abort_seen = 1;
        aborts_proc++;
      end
      if (proc_start) begin
        start_pulses++;
        start_cycle[frame_of(proc_ctx)] = cycle_count;
      end
      if (acq_done_valid) done_cycle[frame_of(acq_done_ctx)] = cycle_count;
      if (cube_bresp_valid) cube_outstanding--;
    end
  end

  function automatic int frame_of(input logic [CTX_W-1:0] ctx);
    return int'(ctx_cfg[ctx].frame_id) - 16'h100;
  endfunction

  // Front end: start, cube writes, end of input and acquisition done
  task automatic front_end();
    forever begin
      logic [CTX_W-1:0] ctx;
      int f;
      @(negedge i_clk);
      if (!auto_units || !arm_valid) continue;
      ctx = arm_ctx;
      f   = frame_of(ctx);
      if (ctx_cfg[ctx].cube_mant != plan[f].cube_mant) begin
        fail($sformatf(
             "frame %0d: cube_mant %0d, expected %0d", f, ctx_cfg[ctx].cube_mant, plan[f].cube_mant
             ));
      end
      cycles(5);
      frame_start     = 1'b1;
      frame_start_ctx = ctx;
      @(negedge i_clk);
      frame_start = 1'b0;
      acq_abort_seen[ctx] = 0;

      // Two cube rows of two beats
      for (int k = 0; k < 2; k++) begin
        cube_wreq_valid = 1'b1;
        cube_wreq.addr  = {cube_page(f), 12'h000} + AXI_ADDR_W'(k * 64);
        cube_wreq.len   = 4'd1;
        cube_wreq.ctx   = ctx;
        @(negedge i_clk);
        while (!cube_wreq_ready) @(negedge i_clk);
        cube_wreq_valid = 1'b0;
        cube_outstanding++;
        for (int b = 0; b < 2; b++) begin
          cube_wdata_valid = 1'b1;
          cube_wdata.data  = {8{32'(f * 256 + k * 2 + b)}};
          cube_wdata.strb  = '1;
          cube_wdata.last  = (b == 1);
          @(negedge i_clk);
          while (!cube_wdata_ready) @(negedge i_clk);
          cube_wdata_valid = 1'b0;
        end
      end
      for (int t = 0; t < 60 && !acq_abort_seen[ctx]; t++) @(negedge i_clk);

      acq_end_valid = 1'b1;
      acq_end_ctx   = ctx;
      acq_end_err   = plan[f].input_err;
      acq_end_chirp = 13'(plan[f].err_chirp);
      acq_end_sat   = 32'(1000 + f);
      acq_end_blank = 32'(2000 + f);
      @(negedge i_clk);
      acq_end_valid = 1'b0;
      while (cube_outstanding != 0) @(negedge i_clk);
      cycles(10);
      acq_done_valid  = 1'b1;
      acq_done_ctx    = ctx;
      acq_done_corr   = 16'(3000 + f);
      acq_done_uncorr = 16'(plan[f].ecc_uncorr);
      @(negedge i_clk);
      acq_done_valid = 1'b0;
    end
  endtask

  // Back end: one optional read, then records, detection count and eof
  task automatic back_end();
    forever begin
      logic [CTX_W-1:0] ctx;
      int f;
      @(negedge i_clk);
      if (!auto_units || !proc_start) continue;
      ctx = proc_ctx;
      f = frame_of(ctx);
      proc_idle = 1'b0;
      proc_abort_seen = 0;

      if (plan[f].read_err) begin
        int beats;
        dfft_rreq_valid = 1'b1;
        dfft_rreq.addr  = read_err_addr(f);
        dfft_rreq.len   = 4'd3;
        dfft_rreq.ctx   = ctx;
        @(negedge i_clk);
        while (!dfft_rreq_ready) @(negedge i_clk);
        dfft_rreq_valid = 1'b0;
        beats = 0;
        while (beats < 4) begin
          if (dfft_rdata_valid) begin
            if (!dfft_rdata.err) fail("read data of an errored burst not flagged");
            beats++;
          end
          @(negedge i_clk);
        end
        for (int t = 0; t < 20 && !proc_abort_seen; t++) @(negedge i_clk);
        if (!proc_abort_seen) fail($sformatf("frame %0d: no processing abort", f));
      end

      // Errored Doppler read and write-back, answered together
      if (plan[f].meet_err) begin
        dfft_beats      = 0;
        dfft_beat_errs  = 0;
        dfft_bresps     = 0;
        dfft_bresp_errs = 0;
        mem.meet_skew   = plan[f].meet_skew;
        mem.meet_armed  = 1;
        fork
          begin
            dfft_rreq_valid = 1'b1;
            dfft_rreq.addr  = MEET_RD_ADDR;
            dfft_rreq.len   = 4'd3;
            dfft_rreq.ctx   = ctx;
            @(negedge i_clk);
            while (!dfft_rreq_ready) @(negedge i_clk);
            dfft_rreq_valid = 1'b0;
          end
          begin
            dfft_wreq_valid = 1'b1;
            dfft_wreq.addr  = MEET_WR_ADDR;
            dfft_wreq.len   = 4'd1;
            dfft_wreq.ctx   = ctx;
            @(negedge i_clk);
            while (!dfft_wreq_ready) @(negedge i_clk);
            dfft_wreq_valid = 1'b0;
            for (int b = 0; b < 2; b++) begin
              dfft_wdata_valid = 1'b1;
              dfft_wdata.data  = {8{32'(f * 256 + 128 + b)}};
              dfft_wdata.strb  = '1;
              dfft_wdata.last  = (b == 1);
              @(negedge i_clk);
              while (!dfft_wdata_ready) @(negedge i_clk);
              dfft_wdata_valid = 1'b0;
            end
          end
        join
        for (int t = 0; t < 2000 && (dfft_beats < 4 || dfft_bresps < 1); t++) @(negedge i_clk);
        if (dfft_beats != 4 || dfft_beat_errs != 4) begin
          fail($sformatf("frame %0d: %0d read beats, %0d flagged", f, dfft_beats, dfft_beat_errs));
        end
        if (dfft_bresps != 1 || dfft_bresp_errs != 1) begin
          fail($sformatf("frame %0d: %0d write responses, %0d flagged", f, dfft_bresps,
                         dfft_bresp_errs));
        end
        for (int t = 0; t < 20 && !proc_abort_seen; t++) @(negedge i_clk);
        if (!proc_abort_seen) fail($sformatf("frame %0d: no processing abort", f));
      end

      sent[f].delete();
      for (int j = 0; j < plan[f].records && !proc_abort_seen; j++) begin
        pc_rec_t r;
        r           = '0;
        r.range     = 16'($urandom_range(127));
        r.doppler   = 16'($urandom);
        r.azimuth   = 16'($urandom);
        r.elevation = 16'($urandom);
        r.snr       = 16'($urandom);
        r.flags     = 8'(j % 3 == 0 ? 8'h01 : 8'h04);
        r.det_index = 10'(j);
        r.src_index = 2'(j % 2);
        r.num_src   = 4'd2;
        cycles($urandom_range(plan[f].proc_delay));
        pc_valid    = 1'b1;
        pc_item.rec = r;
        pc_item.eof = 1'b0;
        pc_item.ctx = ctx;
        @(negedge i_clk);
        while (!pc_ready) @(negedge i_clk);
        pc_valid = 1'b0;
        sent[f].push_back(r);
      end

      if (!proc_abort_seen) begin
        det_eof      = 1'b1;
        det_total    = 32'(plan[f].detections);
        det_overflow = plan[f].det_overflow;
        @(negedge i_clk);
        det_eof     = 1'b0;
        pc_valid    = 1'b1;
        pc_item     = '0;
        pc_item.eof = 1'b1;
        pc_item.ctx = ctx;
        @(negedge i_clk);
        while (!pc_ready) @(negedge i_clk);
        pc_valid = 1'b0;
      end
      cycles(plan[f].idle_tail);
      proc_idle = 1'b1;
      idle_cycle[f] = cycle_count;
      back_end_frames++;
    end
  endtask

  // ==========================================================================
  // Checks of memory contents
  // ==========================================================================

  function automatic logic [31:0] mem_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] beat;
    beat = mem.peek(addr);
    return beat[32*addr[4:2]+:32];
  endfunction

  task automatic check_frame(input int f, input logic [AXI_ADDR_W-1:0] expect_err_addr = '0);
    logic [AXI_ADDR_W-1:0] base;
    logic [7:0] code;
    int records;
    int dropped;
    int refined;
    bit processed;
    bit proc_failed;
    logic [31:0] w0;

    processed = !plan[f].cfg_error && plan[f].input_err == IERR_NONE && !plan[f].cube_err &&
                plan[f].ecc_uncorr == 0;
    proc_failed = plan[f].read_err || plan[f].meet_err;
    code = ST_OK;
    if (plan[f].cfg_error) code = ST_CFG_ERROR;
    else if (plan[f].cube_err) code = ST_WR_SLVERR;
    else if (plan[f].input_err == IERR_TX_SEQ) code = ST_TX_SEQ;
    else if (plan[f].input_err == IERR_MISSING) code = ST_MISSING;
    else if (plan[f].ecc_uncorr != 0) code = ST_ECC_UNCORR;
    else if (plan[f].meet_err && plan[f].meet_skew < 0)
      code = (plan[f].meet_bresp == RESP_DECERR) ? ST_WR_DECERR : ST_WR_SLVERR;
    else if (plan[f].meet_err) code = (plan[f].meet_rresp == RESP_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
    else if (plan[f].read_err) code = ST_RD_SLVERR;

    records = 0;
    dropped = 0;
    refined = 0;
    if (processed) begin
      foreach (sent[f][j]) begin
        if (j < plan[f].record_limit) records++;
        else dropped++;
        if (sent[f][j].src_index == 0 &&
            (sent[f][j].flags[PC_FLAG_REFINED] ||
             (sent[f][j].flags[PC_FLAG_REFINE_REQ] && !sent[f][j].flags[PC_FLAG_REFINE_SKIP])))
          refined++;
      end
    end

    base = {status_page(f), 12'h000};
    w0   = mem_word(base);
    $display("frame %0d: status %h, records %0d of %0d sent, dropped %0d, proc cycles %0d", f,
             w0[23:16], mem_word(base + 4), sent[f].size(), mem_word(base + 20), mem_word(base + 52
             ));
    if (w0[15:0] != 16'(f + 16'h100) || w0[23:16] != code) begin
      fail($sformatf("frame %0d: status word 0 %h, expected id %h code %h", f, w0, f + 16'h100, code
           ));
    end
    if (w0[24] != (processed && plan[f].det_overflow) || w0[25] != (dropped != 0)) begin
      fail($sformatf("frame %0d: overflow flags %b", f, w0[25:24]));
    end
    if (mem_word(base + 4) != 32'(records)) fail($sformatf("frame %0d: RECORDS", f));
    if (mem_word(base + 8) != (processed && !proc_failed ? 32'(plan[f].detections) : 0)) begin
      fail($sformatf("frame %0d: DETECTIONS", f));
    end
    if (processed && !proc_failed) begin
      if (mem_word(base + 12) != (plan[f].det_overflow ? 32'd64 : 32'(plan[f].detections))) begin
        fail($sformatf("frame %0d: LISTED", f));
      end
    end
    if (mem_word(base + 16) != 32'(refined)) fail($sformatf("frame %0d: REFINED", f));
    if (mem_word(base + 20) != 32'(dropped)) fail($sformatf("frame %0d: DROPPED", f));
    if (!plan[f].cfg_error) begin
      if (mem_word(base + 24) != 32'(1000 + f) || mem_word(base + 28) != 32'(2000 + f)) begin
        fail($sformatf("frame %0d: SATURATED or BLANKED", f));
      end
      if (mem_word(base + 32) != 32'(3000 + f) || mem_word(base + 36) != 32'(plan[f].ecc_uncorr))
        fail($sformatf("frame %0d: ECC counts", f));
    end
    if (mem_word(
            base + 40
        ) != expect_err_addr[31:0] || mem_word(
            base + 44
        ) != {24'd0, expect_err_addr[39:32]}) begin
      fail($sformatf("frame %0d: ERR_ADDR %h", f, mem_word(base + 40)));
    end
    if (mem_word(base + 48) != (plan[f].input_err != IERR_NONE ? 32'(plan[f].err_chirp) : 0)) begin
      fail($sformatf("frame %0d: ERR_CHIRP", f));
    end
    if ((mem_word(base + 52) != 0) != processed) fail($sformatf("frame %0d: PROC_CYCLES", f));
    if (mem_word(base + 56) != 0 || mem_word(base + 60) != 0) fail("status words 14 and 15");

    // Point records
    for (int j = 0; j < records; j++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_DATA_W-1:0] beat;
      addr = {pc_page(f), 12'h000} + AXI_ADDR_W'(16 * j);
      beat = mem.peek(addr);
      if (beat[128*(j%2)+:128] != sent[f][j]) fail($sformatf("frame %0d: record %0d", f, j));
    end
    if (records % 2 == 1) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = {pc_page(f), 12'h000} + AXI_ADDR_W'(16 * records);
      if (mem.peek(addr) [255:128] != mem.fill({addr[AXI_ADDR_W-1:5], 5'd0}) [255:128]) begin
        fail($sformatf("frame %0d: bytes past the last record were written", f));
      end
    end
  endtask

  task automatic setup_ring(input int log2_entries);
    wr(R_RING_BASE_LO, {RING_PAGE[19:0], 12'h000});
    wr(R_RING_BASE_HI, {24'd0, RING_PAGE[27:20]});
    wr(R_RING_SIZE, 32'(log2_entries));
  endtask

  task automatic wait_frames(input int count, input int limit);
    logic [31:0] data;
    int waited = 0;
    do begin
      cycles(200);
      waited += 200;
      rd(R_FRAME_COUNT, data);
    end while (data < 32'(count) && waited < limit);
    if (data != 32'(count)) fail($sformatf("FRAME_COUNT %0d, expected %0d", data, count));
  endtask

`ifdef TB_CTL_RING
  // ==========================================================================
  // Ring test
  // ==========================================================================

  task automatic run_ring();
    logic [31:0] data;
    int addresses;
    int order_ok;

    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    plan[0].records       = 9;
    plan[0].proc_delay    = 200;
    plan[1].cfg_error     = 1;
    plan[1].cfg_fault     = 1;
    plan[2].records       = 7;
    plan[2].record_limit  = 4;
    plan[10].det_overflow = 1;
    plan[10].detections   = 80;
    plan[3].input_err     = IERR_TX_SEQ;
    plan[3].err_chirp     = 5;
    plan[4].cube_err      = 1;
    plan[5].read_err      = 1;
    plan[6].ecc_uncorr    = 2;
    plan[7].records       = 300;
    plan[7].record_limit  = 1000;
    plan[7].proc_delay    = 2;
    plan[9].status_err    = 1;

    mem.clear_errors();
    mem.rd_err_lo.push_back(read_err_addr(5));
    mem.rd_err_hi.push_back(read_err_addr(5) + 4096);
    mem.rd_err_resp.push_back(RESP_SLVERR);
    mem.wr_err_lo.push_back({cube_page(4), 12'h000});
    mem.wr_err_hi.push_back({cube_page(4), 12'h000} + 4096);
    mem.wr_err_resp.push_back(RESP_SLVERR);
    mem.jitter = 20;
    mem.stall_pct = 10;

    auto_units = 1;
    setup_ring(3);
    for (int f = 0; f < 8; f++) put_descriptor(f, f);
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd8);

    // Stop in mid-traffic: addresses cease, AXI_IDLE rises, frames resume
    cycles(600);
    wr(R_CTRL, 32'h3);
    cycles(300);
    expect_reg(R_STATUS, 32'h1, 32'h1);
    addresses = address_count;
    cycles(300);
    if (address_count != addresses) fail("address issued while stopped");
    wr(R_CTRL, 32'h1);
    wait_frames(8, 60000);

    // Retire order and frame contents
    order_ok = (retired_ids.size() == 8);
    foreach (retired_ids[k]) if (retired_ids[k] != k) order_ok = 0;
    if (!order_ok) fail($sformatf("status records out of ring order: %p", retired_ids));
    for (int f = 0; f < 8; f++) begin
      logic [AXI_ADDR_W-1:0] err_addr;
      err_addr = '0;
      if (plan[f].cube_err) err_addr = {cube_page(f), 12'h000};
      if (plan[f].read_err) err_addr = read_err_addr(f);
      check_frame(f, err_addr);
    end
    if (aborts_acq != 1 || aborts_proc != 1) begin
      fail($sformatf("aborts: %0d acquisition, %0d processing", aborts_acq, aborts_proc));
    end
    expect_reg(R_RING_HEAD, 32'd8);
    expect_reg(R_IRQ_STATUS, 32'h7);
    if (!irq_done || !irq_overflow || !irq_error) fail("interrupt outputs");
    expect_reg(R_ERR_STATUS, 32'h0, 32'h8000_0000);
    wr(R_IRQ_STATUS, 32'h7);
    expect_reg(R_IRQ_STATUS, 32'h0);

    // Status write error of frame 9, then a fetch error on index 10
    put_descriptor(0, 8);
    put_descriptor(1, 9);
    mem.wr_err_lo.push_back({status_page(9), 12'h000});
    mem.wr_err_hi.push_back({status_page(9), 12'h000} + 4096);
    mem.wr_err_resp.push_back(RESP_SLVERR);
    wr(R_RING_TAIL, 32'd10);
    wait_frames(10, 20000);
    expect_reg(R_ERR_STATUS, 32'h8000_0122, 32'h8000_03FF);
    expect_reg(R_ERR_ADDR_LO, {status_page(9) [19:0], 12'h000});
    expect_reg(R_ERR_ADDR_HI, 32'h0);
    expect_reg(R_ERR_RING_INDEX, 32'd9);
    expect_reg(R_ERR_FRAME_ID, 32'h8000_0109);
    expect_reg(R_RING_HEAD, 32'd10);
    expect_reg(R_IRQ_STATUS, 32'h5);
    wr(R_ERR_STATUS, 32'h8000_0000);
    expect_reg(R_ERR_STATUS, 32'h0, 32'h8000_0000);

    mem.rd_err_lo.push_back({RING_PAGE, 12'h000} + 2 * 64);
    mem.rd_err_hi.push_back({RING_PAGE, 12'h000} + 3 * 64);
    mem.rd_err_resp.push_back(RESP_DECERR);
    put_descriptor(2, 10);
    wr(R_RING_TAIL, 32'd11);
    cycles(400);
    expect_reg(R_STATUS, 32'h2, 32'h2);
    expect_reg(R_ERR_STATUS, 32'h8000_0021, 32'h8000_03FF);
    expect_reg(R_ERR_ADDR_LO, {RING_PAGE[19:0], 12'h080});
    expect_reg(R_ERR_RING_INDEX, 32'd10);
    expect_reg(R_ERR_FRAME_ID, 32'h0);
    expect_reg(R_FRAME_COUNT, 32'd10);

    // Restart over the halted entry
    mem.clear_errors();
    wr(R_CTRL, 32'h0);
    wr(R_RING_HEAD, 32'd10);
    expect_reg(R_STATUS, 32'h0, 32'h2);
    wr(R_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7);
    wait_frames(11, 20000);
    check_frame(10);
    expect_reg(R_IRQ_STATUS, 32'h3);
    check_frame(8);

    // Descriptor checks, one fault a frame, and one that passes at its limit
    for (int f = 14; f < 22; f++) begin
      plan[f].cfg_fault = f - 13;
      plan[f].cfg_error = (f != 19);
      put_descriptor((f - 3) % 8, f);
    end
    wr(R_RING_TAIL, 32'd3);
    wait_frames(19, 20000);
    for (int f = 14; f < 22; f++) check_frame(f);

    // Word 3: CUBE_MANT code 3 and reserved bits 24 and 31 fail, code 2 passes
    plan[25].cube_mant = MANT_8;
    for (int f = 22; f < 26; f++) begin
      plan[f].cfg_fault = (f < 25) ? f - 13 : 0;
      plan[f].cfg_error = (f < 25);
      put_descriptor((f - 3) % 8, f);
    end
    wr(R_RING_TAIL, 32'd7);
    wait_frames(23, 20000);
    for (int f = 22; f < 26; f++) check_frame(f);

    // Reset in mid-traffic, then one frame again
    mem.clear_errors();
    put_descriptor(7, 11);
    put_descriptor(0, 12);
    plan[11].records    = 30;
    plan[11].proc_delay = 50;
    wr(R_RING_TAIL, 32'd9);
    wr(R_CTRL, 32'h1);
    cycles(700);
    do_reset();
    retired_ids.delete();
    expect_reg(R_FRAME_COUNT, 32'd0);
    expect_reg(R_STATUS, 32'h1, 32'hFFF);
    setup_ring(3);
    put_descriptor(0, 13);
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd1);
    wait_frames(1, 20000);
    check_frame(13);

    run_sizes();
  endtask

  // ==========================================================================
  // Frame sizes against the build
  // ==========================================================================

  localparam int LOG2_NR_BUILD = $clog2(NR_MAX);
  localparam int LOG2_ND_BUILD = $clog2(ND_MAX);

  logic [27:0] write_pages[         $];
  bit          armed      [NUM_FRAMES];

  always @(posedge i_clk) begin
    if (i_rst_n && axi.awvalid && axi.awready) write_pages.push_back(axi.awaddr[39:12]);
    if (i_rst_n && arm_valid && frame_of(arm_ctx) >= 0 && frame_of(arm_ctx) < NUM_FRAMES) begin
      armed[frame_of(arm_ctx)] = 1;
    end
  end

  // Frames 26 to 33 at sizes up to the full build, with two at the size of
  // the build under test
  task automatic run_sizes();
    int sizes[8][2] = '{
        '{10, 5},
        '{11, 5},
        '{LOG2_NR_BUILD, LOG2_ND_BUILD},
        '{7, 7},
        '{7, 8},
        '{7, 9},
        '{11, 9},
        '{LOG2_NR_BUILD, LOG2_ND_BUILD}
    };
    int order_ok;

    write_pages.delete();
    for (int f = 26; f < 34; f++) begin
      plan_default(f);
      plan[f].log2_nr   = sizes[f-26][0];
      plan[f].log2_nd   = sizes[f-26][1];
      plan[f].cfg_error = (plan[f].log2_nr > LOG2_NR_BUILD) || (plan[f].log2_nd > LOG2_ND_BUILD);
      armed[f]          = 0;
      put_descriptor((f - 25) % 8, f);
    end
    wr(R_RING_TAIL, 32'd9);
    wait_frames(9, 40000);

    // Ring order, and no write but the status record for a failing frame
    order_ok = (retired_ids.size() == 9) && (retired_ids[0] == 13);
    for (int k = 1; k < retired_ids.size(); k++) if (retired_ids[k] != 25 + k) order_ok = 0;
    if (!order_ok) fail($sformatf("status records out of ring order: %p", retired_ids));
    for (int f = 26; f < 34; f++) begin
      $display("frame %0d: LOG2_NR %0d, LOG2_ND %0d, NR_MAX %0d, ND_MAX %0d, %0s expected", f,
               plan[f].log2_nr, plan[f].log2_nd, NR_MAX, ND_MAX,
               plan[f].cfg_error ? "CFG_ERROR" : "OK");
      check_frame(f);
      if (armed[f] == plan[f].cfg_error) begin
        fail($sformatf("frame %0d: armed %0d, CFG_ERROR %0d", f, armed[f], plan[f].cfg_error));
      end
    end
    foreach (write_pages[k]) begin
      bit known = 0;
      for (int f = 26; f < 34; f++) begin
        if (write_pages[k] == status_page(f)) known = 1;
        if (!plan[f].cfg_error && (write_pages[k] == cube_page(f) || write_pages[k] == pc_page(f)))
          known = 1;
      end
      if (!known) fail($sformatf("write to page %h", write_pages[k]));
    end
    expect_reg(R_RING_HEAD, 32'd9);
    expect_reg(R_ERR_STATUS, 32'h0, 32'h8000_0000);
  endtask

`endif

`ifdef TB_CTL_OVERLAP
  // ==========================================================================
  // Overlap test
  // ==========================================================================

  task automatic run_overlap();
    int idle_tails[6] = '{0, 40, 0, 20, 1, 8};
    int waited;
    int order_ok;

    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    for (int f = 0; f < 6; f++) begin
      plan[f].records    = 9;
      plan[f].proc_delay = 150;
      plan[f].idle_tail  = idle_tails[f];
      done_cycle[f]      = 0;
      idle_cycle[f]      = 0;
      start_cycle[f]     = 0;
    end
    mem.clear_errors();
    mem.jitter    = 20;
    mem.stall_pct = 10;

    auto_units = 1;
    setup_ring(3);
    for (int f = 0; f < 6; f++) put_descriptor(f, f);
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd6);

    // Frame 1 waits for the back end while frame 0 processes
    waited = 0;
    while (done_cycle[1] == 0 && waited < 20000) begin
      cycles(1);
      waited++;
    end
    if (start_cycle[1] != 0 || idle_cycle[0] != 0) fail("frame 1 did not wait for frame 0");
    expect_reg(R_STATUS, 32'h38, 32'h38);
    wait_frames(6, 40000);

    // Every waiting frame starts soon after the frame before it leaves the back end
    waited = 0;
    for (int f = 1; f < 6; f++) begin
      if (done_cycle[f] < idle_cycle[f-1]) begin
        waited++;
        if (start_cycle[f] < idle_cycle[f-1] || start_cycle[f] > idle_cycle[f-1] + 200) begin
          fail($sformatf(
               "frame %0d started at %0d, back end idle at %0d", f, start_cycle[f], idle_cycle[f-1]
               ));
        end
      end
    end
    if (waited < 3) fail($sformatf("only %0d frames waited for the back end", waited));
    if (start_pulses != 6 || back_end_frames != 6) begin
      fail($sformatf("%0d start pulses, %0d frames processed", start_pulses, back_end_frames));
    end

    order_ok = (retired_ids.size() == 6);
    foreach (retired_ids[k]) if (retired_ids[k] != k) order_ok = 0;
    if (!order_ok) fail($sformatf("status records out of ring order: %p", retired_ids));
    for (int f = 0; f < 6; f++) check_frame(f);
    expect_reg(R_STATUS, 32'h1, 32'hFF);
  endtask

`endif

`ifdef TB_CTL_HALT
  // ==========================================================================
  // Descriptor fetch error test
  // ==========================================================================

  int ring_fetches = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && axi.arvalid && axi.arready && axi.araddr[39:12] == RING_PAGE) ring_fetches++;
  end

  // The error answers one fetch only, so a refetch would succeed
  task automatic fetch_error_once(input int slot, input logic [1:0] resp, input int fetches);
    mem.rd_err_lo.push_back({RING_PAGE, 12'h000} + AXI_ADDR_W'(slot * 64));
    mem.rd_err_hi.push_back({RING_PAGE, 12'h000} + AXI_ADDR_W'(slot * 64 + 64));
    mem.rd_err_resp.push_back(resp);
    while (ring_fetches < fetches) cycles(1);
    mem.clear_errors();
  endtask

  task automatic run_halt();
    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    mem.clear_errors();
    mem.jitter    = 20;
    mem.stall_pct = 10;

    auto_units = 1;
    setup_ring(2);
    for (int f = 0; f < 4; f++) put_descriptor(f, f);

    // SLVERR on the first descriptor with no frame in flight
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd1);
    fetch_error_once(0, RESP_SLVERR, 1);
    cycles(1000);
    if (ring_fetches != 1) fail($sformatf("%0d fetches after the error, expected 1", ring_fetches));
    expect_reg(R_STATUS, 32'h3, 32'hFFF);
    expect_reg(R_ERR_STATUS, 32'h8000_0020, 32'h8000_03FF);
    expect_reg(R_ERR_ADDR_LO, {RING_PAGE[19:0], 12'h000});
    expect_reg(R_ERR_RING_INDEX, 32'd0);
    expect_reg(R_ERR_FRAME_ID, 32'h0);
    expect_reg(R_IRQ_STATUS, 32'h4);

    // A tail advance while halted fetches nothing
    wr(R_RING_TAIL, 32'd2);
    cycles(500);
    if (ring_fetches != 1) fail("fetch while the ring is halted");
    expect_reg(R_STATUS, 32'h3, 32'hFFF);

    // Restart at the failed entry
    wr(R_CTRL, 32'h0);
    wr(R_RING_HEAD, 32'd0);
    expect_reg(R_STATUS, 32'h1, 32'hFFF);
    wr(R_ERR_STATUS, 32'h8000_0000);
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, 32'h1);
    wait_frames(2, 20000);
    check_frame(0);
    check_frame(1);
    if (ring_fetches != 3)
      fail($sformatf("%0d fetches after the restart, expected 3", ring_fetches));

    // DECERR on the descriptor behind a frame in flight
    wr(R_RING_TAIL, 32'd4);
    fetch_error_once(3, RESP_DECERR, 5);
    wait_frames(3, 20000);
    cycles(500);
    if (ring_fetches != 5) fail($sformatf("%0d fetches after the error, expected 5", ring_fetches));
    check_frame(2);
    expect_reg(R_STATUS, 32'h3, 32'hFFF);
    expect_reg(R_RING_HEAD, 32'd3);
    expect_reg(R_ERR_STATUS, 32'h8000_0021, 32'h8000_03FF);
    expect_reg(R_ERR_ADDR_LO, {RING_PAGE[19:0], 12'h0C0});
    expect_reg(R_ERR_RING_INDEX, 32'd3);
    wr(R_CTRL, 32'h0);
    wr(R_RING_HEAD, 32'd3);
    wr(R_CTRL, 32'h1);
    wait_frames(4, 20000);
    check_frame(3);
    expect_reg(R_STATUS, 32'h1, 32'hFFF);
  endtask

`endif

`ifdef TB_CTL_STEER
  // ==========================================================================
  // Steering-vector RAM loads
  // ==========================================================================

  localparam int STEER_LAST = 8191;

  // One RAM_DATA write with the store it causes, if any
  task automatic steer_write(input bit bank, input int addr, input logic [31:0] value,
                             input bit expect_err);
    logic [31:0] data;
    bit err;
    int waits;
    bit seen;
    seen = 0;
    fork
      apb(1'b1, R_RAM_DATA, value, 4'hF, data, err, waits);
      begin
        repeat (4) begin
          @(posedge i_clk);
          if (ram_wr_valid) begin
            seen = 1;
            if (ram_wr.ram != RAM_STEER || ram_wr.bank != bank ||
                ram_wr.addr != CFG_RAM_ADDR_W'(addr) || ram_wr.data != value)
              fail($sformatf("STEER bank %0d word %0d: wrong store payload", bank, addr));
          end
        end
      end
    join
    if (err != expect_err || seen == expect_err) begin
      fail($sformatf("STEER bank %0d word %0d: PSLVERR %0b, stored %0b", bank, addr, err, seen));
    end
  endtask

  function automatic logic [31:0] steer_ctrl(input bit bank, input int addr);
    return {2'd0, CFG_RAM_ADDR_W'(addr), 12'd0, bank, 3'(RAM_STEER)};
  endfunction

  task automatic run_steer();
    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);

    // First word and the last two of each bank, then one past the end
    for (int bank = 0; bank < 2; bank++) begin
      wr(R_RAM_CTRL, steer_ctrl(bank[0], 0));
      steer_write(bank[0], 0, 32'h0001_0000 + 32'(bank), 1'b0);
      expect_reg(R_RAM_CTRL, steer_ctrl(bank[0], 1));
      wr(R_RAM_CTRL, steer_ctrl(bank[0], STEER_LAST - 1));
      for (int k = 0; k < 3; k++) begin
        steer_write(bank[0], STEER_LAST - 1 + k, 32'h0003_FF00 + 32'(16 * bank + k), k == 2);
      end
      expect_reg(R_RAM_CTRL, steer_ctrl(bank[0], STEER_LAST + 1));
      steer_write(bank[0], STEER_LAST + 1, 32'h1, 1'b1);
      expect_reg(R_RAM_CTRL, steer_ctrl(bank[0], STEER_LAST + 1));
    end

    // Armed frame latches STEER bank 1, the other banks are bank 0
    setup_ring(2);
    put_descriptor(0, 0, 1'b0, 1'b1);
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd1);
    while (!arm_valid) cycles(1);
    if (ctx_cfg[arm_ctx].steer_bank != 1'b1) fail("armed frame does not carry STEER bank 1");
    cycles(2);
    wr(R_RAM_CTRL, steer_ctrl(1'b1, 100));
    steer_write(1'b1, 100, 32'h123, 1'b1);
    expect_reg(R_RAM_CTRL, steer_ctrl(1'b1, 100));
    wr(R_RAM_CTRL, steer_ctrl(1'b0, 100));
    steer_write(1'b0, 100, 32'h124, 1'b0);
    expect_reg(R_RAM_CTRL, steer_ctrl(1'b0, 101));

    // The latch is released when the frame retires
    auto_units = 1;
    wait_frames(1, 20000);
    check_frame(0);
    wr(R_RAM_CTRL, steer_ctrl(1'b1, 100));
    steer_write(1'b1, 100, 32'h125, 1'b0);
    expect_reg(R_RAM_CTRL, steer_ctrl(1'b1, 101));
  endtask

`endif

`ifdef TB_CTL_REGS
  // ==========================================================================
  // Register test
  // ==========================================================================

  // Setup phase of a write, after which the caller drives the access phase
  task automatic write_setup(input logic [15:0] addr, input logic [31:0] value);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = value;
    @(negedge i_clk);
    penable = 1'b1;
  endtask

  // Write whose access phase is the cycle in which the armed frame starts
  task automatic write_at_frame_start(input logic [15:0] addr, input logic [31:0] value,
                                      output logic [CTX_W-1:0] ctx);
    write_setup(addr, value);
    frame_start     = 1'b1;
    frame_start_ctx = arm_ctx;
    ctx             = arm_ctx;
    @(negedge i_clk);
    frame_start = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
  endtask

  // Write whose access phase is a discarded chirp
  task automatic write_at_discard(input logic [15:0] addr, input logic [31:0] value);
    write_setup(addr, value);
    discard_chirp = 1'b1;
    @(negedge i_clk);
    psel          = 1'b0;
    penable       = 1'b0;
    discard_chirp = 1'b0;
  endtask

  // Read whose setup phase is a discarded chirp
  task automatic read_at_discard(input logic [15:0] addr, output logic [31:0] data);
    psel          = 1'b1;
    pwrite        = 1'b0;
    paddr         = addr;
    discard_chirp = 1'b1;
    @(negedge i_clk);
    discard_chirp = 1'b0;
    penable       = 1'b1;
    #1;
    data = prdata;
    @(negedge i_clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Waits for the cycle before a RING_HEAD step
  task automatic wait_retire(input int limit);
    int waited = 0;
    while (!dut.u_sched.retire_now && waited < limit) begin
      @(negedge i_clk);
      waited++;
    end
    if (!dut.u_sched.retire_now) fail("no frame retired");
  endtask

  task automatic run_regs();
    logic [31:0] data;
    logic [31:0] count;
    logic [CTX_W-1:0] ctx;
    bit err;
    int waits;

    // Reset values
    expect_reg(R_ID, 32'h4B52_5350);
    expect_reg(R_VERSION, 32'h0001_0100);
    expect_reg(R_CTRL, 32'h0);
    expect_reg(R_STATUS, 32'h1);
    expect_reg(R_RING_SIZE, 32'h1);
    expect_reg(R_IRQ_ENABLE, 32'h7);
    expect_reg(R_DC_SHIFT, 32'd8);
    expect_reg(R_FRAME_GAP, 32'd256);
    expect_reg(R_CHIRP_TIMEOUT, 32'd65536);
    expect_reg(R_CFAR_SCALE_D, 32'h3000);
    expect_reg(R_CFAR_SCALE_R, 32'h3000);
    expect_reg(R_JAC_CTRL, 32'h0616);

    // Error cases
    apb(1'b1, R_DC_SHIFT, 32'h3, 4'h3, data, err, waits);
    if (!err) fail("partial PSTRB accepted");
    expect_reg(R_DC_SHIFT, 32'd8);
    rd(16'h024, data, 1);
    if (data != 0) fail("undefined address read data");
    wr(16'h0FC, 32'h1, 1);
    wr(R_RING_SIZE, 32'd0, 1);
    wr(R_RING_SIZE, 32'd13, 1);
    expect_reg(R_RING_SIZE, 32'h1);
    wr(R_RING_SIZE, 32'd2);
    wr(R_RING_TAIL, 32'd4);
    wr(R_RING_TAIL, 32'd5, 1);
    expect_reg(R_RING_TAIL, 32'd4);
    wr(R_RING_TAIL, 32'd0);

    // Ring indices outside 2^(LOG2_ENTRIES+1), head writes that overfill,
    // and a tail moved back while the ring is stopped
    wr(R_RING_TAIL, 32'd8, 1);
    wr(R_RING_TAIL, 32'd11, 1);
    expect_reg(R_RING_TAIL, 32'd0);
    wr(R_RING_TAIL, 32'h0000_2004);
    expect_reg(R_RING_TAIL, 32'd4);
    wr(R_RING_HEAD, 32'd7, 1);
    wr(R_RING_HEAD, 32'd9, 1);
    expect_reg(R_RING_HEAD, 32'd0);
    wr(R_RING_HEAD, 32'd4);
    expect_reg(R_RING_HEAD, 32'd4);
    wr(R_RING_TAIL, 32'd3, 1);
    wr(R_RING_TAIL, 32'd0);
    expect_reg(R_RING_TAIL, 32'd0);
    wr(R_RING_TAIL, 32'd4);
    expect_reg(R_RING_TAIL, 32'd4);
    wr(R_ID, 32'h0);
    expect_reg(R_ID, 32'h4B52_5350);
    rd(R_RAM_DATA, data);
    if (data != 0) fail("RAM_DATA read");

    // RAM loads: one wait state, address steps, range checked
    wr(R_RAM_CTRL, {2'd0, 14'd382, 12'd0, 1'b1, 3'd2});
    for (int k = 0; k < 3; k++) begin
      bit seen;
      seen = 0;
      fork
        begin
          apb(1'b1, R_RAM_DATA, 32'hCAFE_0000 + k, 4'hF, data, err, waits);
        end
        begin
          repeat (4) begin
            @(posedge i_clk);
            if (ram_wr_valid) begin
              seen = 1;
              if (ram_wr.ram != RAM_CAL || !ram_wr.bank || ram_wr.addr != 14'(382 + k) ||
                  ram_wr.data != 32'hCAFE_0000 + k)
                fail("RAM write payload");
            end
          end
        end
      join
      if (waits != 1) fail($sformatf("RAM_DATA write took %0d wait states", waits));
      if (err != (k == 2) || seen != (k != 2)) fail($sformatf("RAM_DATA word %0d", k));
    end
    expect_reg(R_RAM_CTRL, {2'd0, 14'd384, 12'd0, 1'b1, 3'd2});
    wr(R_RAM_CTRL, 32'h5);
    wr(R_RAM_DATA, 32'h1, 1);

    // Shadow bank: commit, then the copy at frame start
    wr(R_FRAME_GAP, 32'd300);
    wr(R_DC_SHIFT, 32'd5);
    expect_reg(R_FRAME_GAP, 32'd300);
    wr(R_SHADOW_COMMIT, 32'h1);
    expect_reg(R_SHADOW_COMMIT, 32'h1);
    expect_reg(R_STATUS, 32'h100, 32'h100);
    wr(R_SHADOW_COMMIT, 32'h0);
    expect_reg(R_SHADOW_COMMIT, 32'h1);

    // One armed frame with RWIN bank 1
    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    setup_ring(2);
    put_descriptor(0, 0, 1'b1);
    put_descriptor(1, 1, 1'b0);
    wr(R_RAM_CTRL, {2'd0, 14'd20, 12'd0, 1'b1, 3'd0});
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd2);

    // RAM_DATA write whose first access cycle is the arm cycle; the
    // descriptor result is watched only to time the transfer
    while (!dut.u_ring.desc_valid_r) @(negedge i_clk);
    @(negedge i_clk);
    fork
      apb(1'b1, R_RAM_DATA, 32'h55, 4'hF, data, err, waits);
      begin
        @(negedge i_clk);
        #1;
        if (!arm_valid || !ram_wr_valid) fail("RAM_DATA write in the arm cycle did not store");
      end
    join
    if (err) fail("RAM_DATA write in the arm cycle refused");
    expect_reg(R_RAM_CTRL, {2'd0, 14'd21, 12'd0, 1'b1, 3'd0});
    while (!arm_valid) cycles(1);
    if (ctx_cfg[arm_ctx].frame_gap != 16'd256) fail("armed frame does not follow the active bank");
    cycles(2);
    wr(R_RAM_CTRL, {2'd0, 14'd10, 12'd0, 1'b1, 3'd0});
    wr(R_RAM_DATA, 32'h1, 1);
    expect_reg(R_RAM_CTRL, {2'd0, 14'd10, 12'd0, 1'b1, 3'd0});
    wr(R_RAM_CTRL, {2'd0, 14'd10, 12'd0, 1'b0, 3'd0});
    wr(R_RAM_DATA, 32'h1);
    wr(R_CTRL, 32'h0);
    wr(R_RING_HEAD, 32'd0, 1);
    wr(R_RING_BASE_LO, 32'h0, 1);
    wr(R_RING_TAIL, 32'd1, 1);
    expect_reg(R_RING_TAIL, 32'd2);

    // Shadow write and commit in the frame-start cycle
    write_at_frame_start(R_DC_SHIFT, 32'd9, ctx);
    if (ctx_cfg[ctx].frame_gap != 16'd300 || ctx_cfg[ctx].dc_shift != 4'd5) begin
      fail("starting frame did not take the committed bank");
    end
    expect_reg(R_STATUS, 32'h0, 32'h100);
    expect_reg(R_DC_SHIFT, 32'd9);
    wr(R_SHADOW_COMMIT, 32'h1);

    // Second frame: commit written in its start cycle waits for the next start
    while (!arm_valid) cycles(1);
    write_at_frame_start(R_SHADOW_COMMIT, 32'h1, ctx);
    if (ctx_cfg[ctx].dc_shift != 4'd9) fail("second frame did not take the pending bank");
    expect_reg(R_STATUS, 32'h100, 32'h100);
    if (ctx_cfg[0].dc_shift != 4'd5) fail("first frame changed its captured bank");

    // Third frame takes the pending commit and not the shadow write of its
    // start cycle. The fourth frame starts with no commit pending, so a commit
    // written in its start cycle is left for the next start.
    put_descriptor(2, 2);
    put_descriptor(3, 3);
    wr(R_RING_TAIL, 32'd4);
    wr(R_CTRL, 32'h1);
    wr(R_DC_SHIFT, 32'd11);
    while (!arm_valid) cycles(1);
    write_at_frame_start(R_DC_SHIFT, 32'd12, ctx);
    if (ctx_cfg[ctx].dc_shift != 4'd11) fail("third frame did not take the pending bank");
    expect_reg(R_STATUS, 32'h0, 32'h100);
    while (!arm_valid) cycles(1);
    write_at_frame_start(R_SHADOW_COMMIT, 32'h1, ctx);
    if (ctx_cfg[ctx].dc_shift != 4'd11) fail("fourth frame took a commit of its start cycle");
    expect_reg(R_STATUS, 32'h100, 32'h100);
    expect_reg(R_DC_SHIFT, 32'd12);
    wr(R_CTRL, 32'h0);

    // Interrupt set wins over its W1C clear; discard counter clear and count meet
    discard_chirp = 1'b1;
    @(negedge i_clk);
    discard_chirp = 1'b0;
    expect_reg(R_IRQ_STATUS, 32'h4);
    expect_reg(R_DISCARD_COUNT, 32'd1);
    expect_reg(R_ERR_STATUS, 32'h8000_0200, 32'h8000_03FF);
    if (!irq_error) fail("error interrupt output");
    write_at_discard(R_IRQ_STATUS, 32'h4);
    expect_reg(R_IRQ_STATUS, 32'h4);
    write_at_discard(R_DISCARD_COUNT, 32'h0);
    expect_reg(R_DISCARD_COUNT, 32'd1);
    wr(R_IRQ_STATUS, 32'h4);
    expect_reg(R_IRQ_STATUS, 32'h0);

    // CODE and CLASS are read-only, and a VALID clear leaves them
    expect_reg(R_ERR_STATUS, 32'h8000_0200, 32'h8000_03FF);
    wr(R_ERR_STATUS, 32'h0000_03FF);
    expect_reg(R_ERR_STATUS, 32'h8000_0200, 32'h8000_03FF);
    wr(R_ERR_STATUS, 32'hFFFF_FFFF);
    expect_reg(R_ERR_STATUS, 32'h0000_0200, 32'h8000_03FF);
    wr(R_IRQ_ENABLE, 32'h0);
    expect_reg(R_IRQ_ENABLE, 32'h0);

    // VALID clear in the edge of a new capture leaves VALID set
    discard_chirp = 1'b1;
    @(negedge i_clk);
    discard_chirp = 1'b0;
    expect_reg(R_ERR_STATUS, 32'h8000_0200, 32'h8000_03FF);
    write_at_discard(R_ERR_STATUS, 32'h8000_0000);
    expect_reg(R_ERR_STATUS, 32'h8000_0200, 32'h8000_03FF);

    // A read whose setup phase meets a discard returns the count before it
    rd(R_DISCARD_COUNT, data);
    read_at_discard(R_DISCARD_COUNT, count);
    if (count != data) fail($sformatf("DISCARD_COUNT read %0d, expected %0d", count, data));
    expect_reg(R_DISCARD_COUNT, data + 32'd1);

    // Access phase in the first cycle after reset
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = R_ID;
    i_rst_n = 1'b0;
    cycles(3);
    i_rst_n = 1'b1;
    penable = 1'b1;
    #1;
    if (!pready || prdata != 32'h4B52_5350 || pslverr)
      fail("access in the first cycle after reset");
    @(negedge i_clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(R_CTRL, 32'h0);
    expect_reg(R_IRQ_ENABLE, 32'h7);
    expect_reg(R_DC_SHIFT, 32'd8);
    expect_reg(R_DISCARD_COUNT, 32'd0);

    // Write in the first cycle after reset
    i_rst_n = 1'b0;
    cycles(3);
    i_rst_n = 1'b1;
    wr(R_FRAME_GAP, 32'd77);
    expect_reg(R_FRAME_GAP, 32'd77);

    // A fetch started before ENABLE cleared keeps the ring registers locked
    setup_ring(2);
    put_descriptor(0, 2);
    wr(R_RING_TAIL, 32'd1);
    wr(R_CTRL, 32'h1);
    wr(R_CTRL, 32'h0);
    expect_reg(R_STATUS, 32'h0, 32'hF0);
    wr(R_RING_HEAD, 32'd1, 1);
    wr(R_RING_SIZE, 32'd3, 1);
    wr(R_RING_BASE_HI, {24'd0, ~RING_PAGE[27:20]}, 1);
    for (int k = 0; k < 100; k++) begin
      rd(R_STATUS, data);
      if (data[4]) break;
    end
    expect_reg(R_STATUS, 32'h10, 32'hF2);
    expect_reg(R_RING_HEAD, 32'd0);
    expect_reg(R_RING_SIZE, 32'd2);
    expect_reg(R_RING_BASE_HI, {24'd0, RING_PAGE[27:20]});

    // Races with the fetch start and the RING_HEAD step, frames run by the
    // unit models
    do_reset();
    setup_ring(2);
    for (int k = 0; k < 3; k++) put_descriptor(k, 3 + k);
    wr(R_CTRL, 32'h1);
    wr(R_RING_TAIL, 32'd3);

    // ENABLE cleared in the edge that starts the second fetch
    while (!dut.u_ring.desc_valid_r) @(negedge i_clk);
    wr(R_CTRL, 32'h0);
    if (!dut.u_ring.o_fetch_busy) fail("fetch not started in the edge that cleared ENABLE");

    // Tail 5 is legal only against the head after the first retire, so the
    // write whose setup phase ends in that step is refused
    wait_retire(20000);
    @(negedge i_clk);
    wr(R_RING_TAIL, 32'd5, 1);
    expect_reg(R_RING_HEAD, 32'd1);
    expect_reg(R_RING_TAIL, 32'd3);

    // The same write whose access phase ends in the second retire is taken
    wait_retire(20000);
    wr(R_RING_TAIL, 32'd5);
    expect_reg(R_RING_HEAD, 32'd2);
    expect_reg(R_RING_TAIL, 32'd5);
    expect_reg(R_FRAME_COUNT, 32'd2);
    expect_reg(R_STATUS, 32'h0, 32'hF2);
  endtask

`endif

`ifdef TB_CTL_ERR
  // ==========================================================================
  // Read and write errors of one frame that meet
  // ==========================================================================

  // Write response minus read beat, in cycles, and the two responses
  localparam int MEET_CASES = 5;
  localparam int MEET_SKEW[MEET_CASES] = '{0, 0, 1, -1, -1};
  localparam logic [1:0] MEET_RRESP[MEET_CASES] = '{
      RESP_SLVERR, RESP_DECERR, RESP_SLVERR, RESP_SLVERR, RESP_DECERR
  };
  localparam logic [1:0] MEET_BRESP[MEET_CASES] = '{
      RESP_DECERR, RESP_SLVERR, RESP_SLVERR, RESP_DECERR, RESP_SLVERR
  };

  task automatic run_err();
    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    mem.clear_errors();
    auto_units = 1;
    setup_ring(3);
    wr(R_CTRL, 32'h1);

    // One frame at a time, alone in the block
    for (int f = 0; f < MEET_CASES; f++) begin
      logic [AXI_ADDR_W-1:0] err_addr;
      plan[f].meet_err   = 1;
      plan[f].meet_skew  = MEET_SKEW[f];
      plan[f].meet_rresp = MEET_RRESP[f];
      plan[f].meet_bresp = MEET_BRESP[f];
      plan[f].cube_mant  = MANT_16;
      mem.clear_errors();
      mem.rd_err_lo.push_back(MEET_RD_ADDR);
      mem.rd_err_hi.push_back(MEET_RD_ADDR + 128);
      mem.rd_err_resp.push_back(MEET_RRESP[f]);
      mem.wr_err_lo.push_back(MEET_WR_ADDR);
      mem.wr_err_hi.push_back(MEET_WR_ADDR + 64);
      mem.wr_err_resp.push_back(MEET_BRESP[f]);
      rd_err_cycle = -1;
      wr_err_cycle = -1;
      put_descriptor(f, f);
      wr(R_RING_TAIL, 32'(f + 1));
      wait_frames(f + 1, 20000);

      $display("frame %0d: read error received at cycle %0d, write error at %0d", f, rd_err_cycle,
               wr_err_cycle);
      if (rd_err_cycle < 0 || wr_err_cycle < 0) fail($sformatf("frame %0d: errors not sent", f));
      else if (wr_err_cycle - rd_err_cycle != longint'(MEET_SKEW[f])) begin
        fail($sformatf("frame %0d: write error %0d cycles after the read error, expected %0d", f,
                       wr_err_cycle - rd_err_cycle, MEET_SKEW[f]));
      end
      err_addr = (MEET_SKEW[f] < 0) ? MEET_WR_ADDR : MEET_RD_ADDR;
      check_frame(f, err_addr);
    end

    if (aborts_acq != 0 || aborts_proc != MEET_CASES) begin
      fail($sformatf("aborts: %0d acquisition, %0d processing", aborts_acq, aborts_proc));
    end
    expect_reg(R_IRQ_STATUS, 32'h5);
    expect_reg(R_ERR_STATUS, 32'h0, 32'h8000_0000);
    expect_reg(R_STATUS, 32'h1, 32'hFF);
  endtask

`endif

`ifdef TB_CTL_ERR_CLASS
  // ==========================================================================
  // Descriptor fetch error against a status record write error
  // ==========================================================================

  // Status write response minus fetch beat, in cycles, and the two responses
  localparam int CLASS_CASES = 5;
  localparam int CLASS_SKEW[CLASS_CASES] = '{0, 0, 1, -1, -1};
  localparam logic [1:0] CLASS_RRESP[CLASS_CASES] = '{
      RESP_SLVERR, RESP_DECERR, RESP_SLVERR, RESP_SLVERR, RESP_DECERR
  };
  localparam logic [1:0] CLASS_BRESP[CLASS_CASES] = '{
      RESP_DECERR, RESP_SLVERR, RESP_SLVERR, RESP_DECERR, RESP_SLVERR
  };

  int desc_fetches = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && axi.arvalid && axi.arready && axi.araddr[39:12] == RING_PAGE) desc_fetches++;
  end

  // Frame c runs while the fetch of index c + 1 is held, then the fetch beat
  // and the status write response of frame c are sent CLASS_SKEW[c] apart
  task automatic run_err_class();
    logic [31:0] data;

    for (int f = 0; f < NUM_FRAMES; f++) plan_default(f);
    mem.clear_errors();
    auto_units = 1;
    setup_ring(3);
    for (int f = 0; f < CLASS_CASES + 2; f++) put_descriptor(f, f);

    for (int c = 0; c < CLASS_CASES; c++) begin
      logic [AXI_ADDR_W-1:0] desc_addr;
      logic [AXI_ADDR_W-1:0] status_addr;
      logic [7:0] code;
      int waited;

      desc_addr   = {RING_PAGE, 12'h000} + AXI_ADDR_W'(64 * (c + 1));
      status_addr = {status_page(c), 12'h000};
      mem.clear_errors();
      mem.rd_err_lo.push_back(desc_addr);
      mem.rd_err_hi.push_back(desc_addr + 64);
      mem.rd_err_resp.push_back(CLASS_RRESP[c]);
      mem.wr_err_lo.push_back(status_addr);
      mem.wr_err_hi.push_back(status_addr + 64);
      mem.wr_err_resp.push_back(CLASS_BRESP[c]);
      mem.meet_rd_lo = desc_addr;
      mem.meet_rd_hi = desc_addr + 63;
      mem.meet_wr_lo = status_addr;
      mem.meet_wr_hi = status_addr + 63;
      mem.meet_skew  = CLASS_SKEW[c];
      mem.meet_armed = 1;
      rd_err_cycle   = -1;
      wr_err_cycle   = -1;
      irq_err_cycle  = -1;

      // Restart over the entry that halted the ring
      if (c != 0) begin
        wr(R_CTRL, 32'h0);
        wr(R_RING_HEAD, 32'(c));
      end
      wr(R_RING_TAIL, 32'(c + 3));
      wr(R_CTRL, 32'h1);
      wait_frames(c + 1, 20000);
      waited = 0;
      do begin
        rd(R_STATUS, data);
        waited++;
      end while (!data[1] && waited < 200);
      cycles(300);

      $display("case %0d: fetch error received at cycle %0d, status write error at %0d", c,
               rd_err_cycle, wr_err_cycle);
      if (rd_err_cycle < 0 || wr_err_cycle < 0) fail($sformatf("case %0d: errors not sent", c));
      else if (wr_err_cycle - rd_err_cycle != longint'(CLASS_SKEW[c])) begin
        fail($sformatf("case %0d: status error %0d cycles after the fetch error, expected %0d", c,
                       wr_err_cycle - rd_err_cycle, CLASS_SKEW[c]));
      end

      // Captured with IRQ_STATUS.ERROR in the second edge after the first
      // receive edge, so the interrupt is first seen in the third
      if (irq_err_cycle != ((CLASS_SKEW[c] < 0) ? wr_err_cycle : rd_err_cycle) + 3) begin
        fail($sformatf("case %0d: error interrupt first seen at cycle %0d", c, irq_err_cycle));
      end

      // The error received first, or the fetch error in a tie, is captured
      if (CLASS_SKEW[c] >= 0) begin
        code = (CLASS_RRESP[c] == RESP_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
        expect_reg(R_ERR_STATUS, {1'b1, 21'd0, 2'd0, code}, 32'h8000_03FF);
        expect_reg(R_ERR_ADDR_LO, desc_addr[31:0]);
        expect_reg(R_ERR_ADDR_HI, {24'd0, desc_addr[39:32]});
        expect_reg(R_ERR_RING_INDEX, 32'(c + 1));
        expect_reg(R_ERR_FRAME_ID, 32'h0);
      end else begin
        code = (CLASS_BRESP[c] == RESP_DECERR) ? ST_WR_DECERR : ST_WR_SLVERR;
        expect_reg(R_ERR_STATUS, {1'b1, 21'd0, 2'd1, code}, 32'h8000_03FF);
        expect_reg(R_ERR_ADDR_LO, status_addr[31:0]);
        expect_reg(R_ERR_ADDR_HI, {24'd0, status_addr[39:32]});
        expect_reg(R_ERR_RING_INDEX, 32'(c));
        expect_reg(R_ERR_FRAME_ID, 32'h8000_0000 | 32'(c + 16'h100));
      end

      // Frame c retired, and the ring halted on index c + 1 without fetching
      // index c + 2
      expect_reg(R_STATUS, 32'h2, 32'hF2);
      expect_reg(R_RING_HEAD, 32'(c + 1));
      expect_reg(R_FRAME_COUNT, 32'(c + 1));
      expect_reg(R_IRQ_STATUS, 32'h5);
      if (desc_fetches != 2 * (c + 1)) begin
        fail($sformatf("case %0d: %0d descriptor fetches, expected %0d", c, desc_fetches,
                       2 * (c + 1)));
      end
      check_frame(c);
      wr(R_ERR_STATUS, 32'h8000_0000);
      wr(R_IRQ_STATUS, 32'h7);
    end

    // The last held entry and the one after it run after a restart
    mem.clear_errors();
    mem.meet_rd_lo = '0;
    mem.meet_rd_hi = '1;
    mem.meet_wr_lo = '0;
    mem.meet_wr_hi = '1;
    wr(R_CTRL, 32'h0);
    wr(R_RING_HEAD, 32'(CLASS_CASES));
    wr(R_CTRL, 32'h1);
    wait_frames(CLASS_CASES + 2, 20000);
    check_frame(CLASS_CASES);
    check_frame(CLASS_CASES + 1);
    expect_reg(R_ERR_STATUS, 32'h0, 32'h8000_0000);
    expect_reg(R_STATUS, 32'h1, 32'hFF);
    expect_reg(R_IRQ_STATUS, 32'h1);
  endtask

`endif

  // ==========================================================================
  // Main
  // ==========================================================================

  process unit_proc[2];

  task automatic start_units();
    fork
      begin
        unit_proc[0] = process::self();
        front_end();
      end
      begin
        unit_proc[1] = process::self();
        back_end();
      end
    join_none
  endtask

  task automatic do_reset();
    i_rst_n = 1'b0;
    auto_units = 0;
    if (unit_proc[0] != null) unit_proc[0].kill();
    if (unit_proc[1] != null) unit_proc[1].kill();
    cycles(4);
    frame_start      = 1'b0;
    acq_end_valid    = 1'b0;
    acq_done_valid   = 1'b0;
    pc_valid         = 1'b0;
    det_eof          = 1'b0;
    proc_idle        = 1'b1;
    cube_wreq_valid  = 1'b0;
    cube_wdata_valid = 1'b0;
    dfft_rreq_valid  = 1'b0;
    dfft_wreq_valid  = 1'b0;
    dfft_wdata_valid = 1'b0;
    i_rst_n          = 1'b1;
    if (axi.arvalid || axi.awvalid || axi.wvalid || arm_valid)
      fail("valid in the first cycle after reset");
    auto_units = 1;
    start_units();
  endtask

  initial begin
    string test;
    cycles(4);
    i_rst_n = 1'b1;
    start_units();
`ifdef TB_CTL_REGS
    test = "regs";
    run_regs();
`elsif TB_CTL_OVERLAP
    test = "overlap";
    run_overlap();
`elsif TB_CTL_HALT
    test = "halt";
    run_halt();
`elsif TB_CTL_STEER
    test = "steer";
    run_steer();
`elsif TB_CTL_ERR
    test = "err_same_cycle";
    run_err();
`elsif TB_CTL_ERR_CLASS
    test = "err_class";
    run_err_class();
`else
    test = "ring";
    run_ring();
`endif
    if (errors == 0 && mem.errors == 0) $display("PASS tb_ctl %s", test);
    else $fatal(1, "FAIL tb_ctl %s: %0d errors, %0d memory model errors", test, errors, mem.errors);
    $display("%0d cycles", cycle_count);
    $finish;
  end

  initial begin
    #(64'd1_000_000_000);
    $fatal(1, "FAIL tb_ctl: timeout");
  end

endmodule
