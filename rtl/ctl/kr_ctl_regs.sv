// ============================================================================
// kr_ctl_regs.sv : APB4 register file and tuning banks
// ============================================================================

module kr_ctl_regs
  import kr_pkg::*, kr_ctl_pkg::*;
#(
    localparam int INDEX_W = RING_INDEX_W
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // APB4 subordinate
    input  logic                                        i_apb_psel,
    input  logic                                        i_apb_penable,
    input  logic                                        i_apb_pwrite,
    input  logic        [    APB_ADDR_W-1:0]            i_apb_paddr,
    input  logic        [    APB_DATA_W-1:0]            i_apb_pwdata,
    input  logic        [  APB_DATA_W/8-1:0]            i_apb_pstrb,
    output logic        [    APB_DATA_W-1:0]            o_apb_prdata,
    output logic                                        o_apb_pready,
    output logic                                        o_apb_pslverr,
    // Control
    output logic                                        o_enable,
    output logic                                        o_stop,
    output logic        [        PAGE_W-1:0]            o_ring_page,
    output logic        [LOG2_ENTRIES_W-1:0]            o_log2_entries,
    output logic        [       INDEX_W-1:0]            o_ring_tail,
    output logic        [       INDEX_W-1:0]            o_ring_head,
    output logic                                        o_ring_restart,
    output logic                                        o_ring_halted,
    input  logic                                        i_ring_halt,
    input  logic                                        i_fetch_busy,
    // Status
    input  logic                                        i_axi_idle,
    input  logic                                        i_acquiring,
    input  logic                                        i_processing,
    input  logic        [          NCTX-1:0]            i_ctx_busy,
    // Tuning banks
    input  logic                                        i_frame_start,
    input  logic        [         CTX_W-1:0]            i_frame_start_ctx,
    input  logic        [          NCTX-1:0]            i_ctx_started,
    output frame_cfg_t  [          NCTX-1:0]            o_ctx_tuning,
    // Configuration RAM loads
    input  logic        [      NCFG_RAM-1:0][NBANK-1:0] i_bank_latched_next,
    output logic                                        o_ram_wr_valid,
    output cfg_ram_wr_t                                 o_ram_wr,
    // Frame retire
    input  logic                                        i_retire,
    input  logic                                        i_retire_overflow,
    input  logic                                        i_retire_error,
    // Error capture
    input  logic                                        i_fetch_err,
    input  logic        [      STATUS_W-1:0]            i_fetch_err_code,
    input  logic        [    AXI_ADDR_W-1:0]            i_fetch_err_addr,
    input  logic        [       INDEX_W-1:0]            i_fetch_err_index,
    input  logic                                        i_status_err,
    input  logic        [      STATUS_W-1:0]            i_status_err_code,
    input  logic        [    AXI_ADDR_W-1:0]            i_status_err_addr,
    input  logic        [       INDEX_W-1:0]            i_status_err_index,
    input  logic        [    FRAME_ID_W-1:0]            i_status_err_frame_id,
    input  logic                                        i_discard_chirp,
    // Interrupts
    output logic                                        o_irq_done,
    output logic                                        o_irq_overflow,
    output logic                                        o_irq_error
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 16'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 16'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 16'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 16'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 16'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 16'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_COMMIT = 16'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_DC_SHIFT = 16'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_GAP = 16'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CHIRP_TIMEOUT = 16'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INTF_THRESH = 16'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_INTF_TAPER = 16'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFAR_SCALE_D = 16'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFAR_SCALE_R = 16'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_REFINE_THRESH = 16'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ORDER_THRESH = 16'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_MUSIC_STEP = 16'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_JAC_CTRL = 16'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_STATUS = 16'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 16'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 16'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_RING_INDEX = 16'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_FRAME_ID = 16'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_DISCARD_COUNT = 16'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_COUNT = 16'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_RAM_CTRL = 16'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RAM_DATA = 16'h104;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B52_5350;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0100;
  localparam int JAC_ITER_MIN = 4;
  localparam int JAC_ITER_MAX = 27;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_ERROR = 2;
  localparam int NUM_IRQ = 3;
  localparam int ERR_CLASS_W = 2;
  localparam int NUM_ERR_CLASS = 3;
  localparam logic [ERR_CLASS_W-1:0] CLASS_FETCH = 2'd0;
  localparam logic [ERR_CLASS_W-1:0] CLASS_STATUS = 2'd1;
  localparam logic [ERR_CLASS_W-1:0] CLASS_DISCARD = 2'd2;
  localparam int RAM_SEL_W = $bits(cfg_ram_e);
  localparam int PAGE_LSB = AXI_ADDR_W - PAGE_W;
  localparam int PAGE_LO_W = APB_DATA_W - PAGE_LSB;
  localparam int PAGE_HI_W = PAGE_W - PAGE_LO_W;
  localparam int ERR_ADDR_HI_W = AXI_ADDR_W - APB_DATA_W;

  // Field positions of the register map
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_STOP = 1;
  localparam int STATUS_AXI_IDLE = 0;
  localparam int STATUS_RING_HALTED = 1;
  localparam int STATUS_ACQUIRING = 2;
  localparam int STATUS_PROCESSING = 3;
  localparam int STATUS_CONTEXTS_LSB = 4;
  localparam int STATUS_COMMIT_PENDING = 8;
  localparam int COMMIT_BIT = 0;
  localparam int JAC_SWEEPS_LSB = 8;
  localparam int ERR_CLASS_LSB = 8;
  localparam int ERR_VALID_BIT = 31;
  localparam int ERR_KNOWN_BIT = 31;
  localparam int RAM_BANK_BIT = 3;
  localparam int RAM_ADDR_LSB = 16;

  localparam int RWIN_WORDS = 2048;
  localparam int DWIN_WORDS = 512;
  localparam int CAL_WORDS = 384;
  localparam int STEER_WORDS = 8192;
  localparam int UCODE_WORDS = 512;

  localparam tuning_t TUNING_RESET = '{
      dc_shift: DC_SHIFT_W'(8),
      frame_gap: FRAME_GAP_W'(256),
      chirp_timeout: CHIRP_TIMEOUT_W'(65536),
      intf_thresh: '0,
      intf_taper: '0,
      cfar_scale_d: CFAR_SCALE_W'('h3000),
      cfar_scale_r: CFAR_SCALE_W'('h3000),
      refine_thresh: '0,
      order_thresh: '0,
      music_step: '0,
      jac_iter: JAC_ITER_W'(22),
      jac_sweeps: JAC_SWEEPS_W'(6)
  };

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                         enable_r;
  logic                         stop_r;
  logic    [        PAGE_W-1:0] ring_page_r;
  logic    [LOG2_ENTRIES_W-1:0] log2_entries_r;
  logic    [       INDEX_W-1:0] tail_r;
  logic    [       INDEX_W-1:0] head_r;
  logic                         halted_r;
  logic    [       NUM_IRQ-1:0] irq_status_r;
  logic    [       NUM_IRQ-1:0] irq_enable_r;
  logic                         commit_pending_r;
  tuning_t                      shadow_r;
  tuning_t                      active_r;
  tuning_t                      ctx_tuning_r     [NCTX];
  logic                         err_valid_r;
  logic    [      STATUS_W-1:0] err_code_r;
  logic    [   ERR_CLASS_W-1:0] err_class_r;
  logic    [    AXI_ADDR_W-1:0] err_addr_r;
  logic    [       INDEX_W-1:0] err_index_r;
  logic    [    FRAME_ID_W-1:0] err_frame_id_r;
  logic                         err_known_r;
  logic    [     RAM_SEL_W-1:0] ram_sel_r;
  logic                         ram_bank_r;
  logic    [CFG_RAM_ADDR_W-1:0] ram_addr_r;
  logic    [       COUNT_W-1:0] discard_count;
  logic    [       COUNT_W-1:0] frame_count;
  logic                         discard_clear;

  // ==========================================================================
  // Setup-phase decode
  // ==========================================================================

  logic                         setup;
  logic                         access;
  logic    [       INDEX_W-1:0] index_mask;
  logic    [       INDEX_W-1:0] ring_entries;
  logic    [       INDEX_W-1:0] written_index;
  logic                         index_outside;
  logic    [       INDEX_W-1:0] occupancy;
  logic    [       INDEX_W-1:0] tail_occupancy;
  logic    [       INDEX_W-1:0] head_occupancy;
  logic                         ring_locked;
  logic    [    APB_DATA_W-1:0] read_data;
  logic                         read_known;
  logic                         write_refused;
  logic    [    APB_DATA_W-1:0] prdata_r;
  logic                         slverr_r;
  logic                         ram_data_wr_r;
  logic    [  CFG_RAM_ADDR_W:0] ram_words;
  logic                         ram_data_wr;
  logic                         ram_refused;
  logic                         ram_first_r;
  logic                         ram_store_r;
  logic    [    APB_DATA_W-1:0] ram_data_r;

  assign setup          = i_apb_psel && !i_apb_penable;
  assign access         = i_apb_psel && i_apb_penable;
  assign index_mask     = INDEX_W'(((INDEX_W + 1)'(2) << log2_entries_r) - 1'b1);
  assign ring_entries   = INDEX_W'(1) << log2_entries_r;
  assign written_index  = i_apb_pwdata[INDEX_W-1:0];
  assign index_outside  = (written_index & ~index_mask) != '0;

  // Ring occupancy now, after a tail write and after a head write
  assign occupancy      = (tail_r - head_r) & index_mask;
  assign tail_occupancy = (written_index - head_r) & index_mask;
  assign head_occupancy = (tail_r - written_index) & index_mask;

  // A fetch that started before ENABLE cleared still takes a context, so the
  // ring stays locked until it has done so or halted the ring.
  assign ring_locked    = enable_r || (i_ctx_busy != '0) || i_fetch_busy;

  // Read mux
  always_comb begin
    read_data  = '0;
    read_known = 1'b1;
    case (i_apb_paddr)
      ADDR_ID:             read_data = ID_VALUE;
      ADDR_VERSION:        read_data = VERSION_VALUE;
      ADDR_CTRL: begin
        read_data[CTRL_ENABLE] = enable_r;
        read_data[CTRL_STOP]   = stop_r;
      end
      ADDR_STATUS: begin
        read_data[STATUS_AXI_IDLE]           = i_axi_idle;
        read_data[STATUS_RING_HALTED]        = halted_r;
        read_data[STATUS_ACQUIRING]          = i_acquiring;
        read_data[STATUS_PROCESSING]         = i_processing;
        read_data[STATUS_CONTEXTS_LSB+:NCTX] = i_ctx_busy;
        read_data[STATUS_COMMIT_PENDING]     = commit_pending_r;
      end
      ADDR_RING_BASE_LO:   read_data[PAGE_LSB+:PAGE_LO_W] = ring_page_r[PAGE_LO_W-1:0];
      ADDR_RING_BASE_HI:   read_data[PAGE_HI_W-1:0] = ring_page_r[PAGE_W-1:PAGE_LO_W];
      ADDR_RING_SIZE:      read_data[LOG2_ENTRIES_W-1:0] = log2_entries_r;
      ADDR_RING_TAIL:      read_data[INDEX_W-1:0] = tail_r;
      ADDR_RING_HEAD:      read_data[INDEX_W-1:0] = head_r;
      ADDR_IRQ_STATUS:     read_data[NUM_IRQ-1:0] = irq_status_r;
      ADDR_IRQ_ENABLE:     read_data[NUM_IRQ-1:0] = irq_enable_r;
      ADDR_SHADOW_COMMIT:  read_data[COMMIT_BIT] = commit_pending_r;
      ADDR_DC_SHIFT:       read_data[DC_SHIFT_W-1:0] = shadow_r.dc_shift;
      ADDR_FRAME_GAP:      read_data[FRAME_GAP_W-1:0] = shadow_r.frame_gap;
      ADDR_CHIRP_TIMEOUT:  read_data[CHIRP_TIMEOUT_W-1:0] = shadow_r.chirp_timeout;
      ADDR_INTF_THRESH:    read_data[INTF_THRESH_W-1:0] = shadow_r.intf_thresh;
      ADDR_INTF_TAPER:     read_data[INTF_TAPER_W-1:0] = shadow_r.intf_taper;
      ADDR_CFAR_SCALE_D:   read_data[CFAR_SCALE_W-1:0] = shadow_r.cfar_scale_d;
      ADDR_CFAR_SCALE_R:   read_data[CFAR_SCALE_W-1:0] = shadow_r.cfar_scale_r;
      ADDR_REFINE_THRESH:  read_data[REFINE_THRESH_W-1:0] = shadow_r.refine_thresh;
      ADDR_ORDER_THRESH:   read_data[ORDER_THRESH_W-1:0] = shadow_r.order_thresh;
      ADDR_MUSIC_STEP:     read_data[MUSIC_STEP_W-1:0] = shadow_r.music_step;
      ADDR_JAC_CTRL: begin
        read_data[JAC_ITER_W-1:0]               = shadow_r.jac_iter;
        read_data[JAC_SWEEPS_LSB+:JAC_SWEEPS_W] = shadow_r.jac_sweeps;
      end
      ADDR_ERR_STATUS: begin
        read_data[STATUS_W-1:0]               = err_code_r;
        read_data[ERR_CLASS_LSB+:ERR_CLASS_W] = err_class_r;
        read_data[ERR_VALID_BIT]              = err_valid_r;
      end
      ADDR_ERR_ADDR_LO:    read_data = err_addr_r[APB_DATA_W-1:0];
      ADDR_ERR_ADDR_HI:    read_data[ERR_ADDR_HI_W-1:0] = err_addr_r[AXI_ADDR_W-1:APB_DATA_W];
      ADDR_ERR_RING_INDEX: read_data[INDEX_W-1:0] = err_index_r;
      ADDR_ERR_FRAME_ID: begin
        read_data[FRAME_ID_W-1:0] = err_frame_id_r;
        read_data[ERR_KNOWN_BIT]  = err_known_r;
      end
      ADDR_DISCARD_COUNT:  read_data = discard_count;
      ADDR_FRAME_COUNT:    read_data = frame_count;
      ADDR_RAM_CTRL: begin
        read_data[RAM_SEL_W-1:0]                = ram_sel_r;
        read_data[RAM_BANK_BIT]                 = ram_bank_r;
        read_data[RAM_ADDR_LSB+:CFG_RAM_ADDR_W] = ram_addr_r;
      end
      ADDR_RAM_DATA:       read_data = '0;
      default:             read_known = 1'b0;
    endcase
  end

  // Write checks known in the setup phase
  always_comb begin
    write_refused = (i_apb_pstrb != '1) || !read_known;
    case (i_apb_paddr)
      ADDR_RING_BASE_LO, ADDR_RING_BASE_HI: begin
        if (ring_locked) write_refused = 1'b1;
      end
      ADDR_RING_SIZE: begin
        if (ring_locked ||
            (i_apb_pwdata[LOG2_ENTRIES_W-1:0] < LOG2_ENTRIES_W'(LOG2_ENTRIES_MIN)) ||
            (i_apb_pwdata[LOG2_ENTRIES_W-1:0] > LOG2_ENTRIES_W'(LOG2_ENTRIES_MAX))) begin
          write_refused = 1'b1;
        end
      end
      ADDR_JAC_CTRL: begin
        if ((i_apb_pwdata[JAC_ITER_W-1:0] < JAC_ITER_W'(JAC_ITER_MIN)) ||
            (i_apb_pwdata[JAC_ITER_W-1:0] > JAC_ITER_W'(JAC_ITER_MAX))) begin
          write_refused = 1'b1;
        end
      end
      ADDR_RING_HEAD: begin
        if (ring_locked || index_outside || (head_occupancy > ring_entries)) begin
          write_refused = 1'b1;
        end
      end
      ADDR_RING_TAIL: begin
        if (index_outside || (tail_occupancy > ring_entries) ||
            (ring_locked && (tail_occupancy < occupancy))) begin
          write_refused = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // RAM_DATA checks against RAM_CTRL and the bank latches of the next cycle
  always_comb begin
    case (ram_sel_r)
      RAM_RWIN:  ram_words = (CFG_RAM_ADDR_W + 1)'(RWIN_WORDS);
      RAM_DWIN:  ram_words = (CFG_RAM_ADDR_W + 1)'(DWIN_WORDS);
      RAM_CAL:   ram_words = (CFG_RAM_ADDR_W + 1)'(CAL_WORDS);
      RAM_STEER: ram_words = (CFG_RAM_ADDR_W + 1)'(STEER_WORDS);
      RAM_UCODE: ram_words = (CFG_RAM_ADDR_W + 1)'(UCODE_WORDS);
      default:   ram_words = '0;
    endcase
  end

  // A setup phase in reset is followed by an access phase that sees the
  // reset RAM_CTRL and no latched bank, so only the strobe check applies then.
  assign ram_data_wr = i_apb_pwrite && (i_apb_paddr == ADDR_RAM_DATA);
  assign ram_refused = i_rst_n && (({1'b0, ram_addr_r} >= ram_words) ||
                                   ((ram_sel_r < RAM_SEL_W'(NCFG_RAM)) &&
                                    i_bank_latched_next[ram_sel_r][ram_bank_r]));

  // Decode registers are loaded in every setup cycle, reset or not, so an
  // access phase in the first cycle after reset returns valid data.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      prdata_r      <= i_apb_pwrite ? '0 : read_data;
      slverr_r      <= i_apb_pwrite ? (write_refused || (ram_data_wr && ram_refused)) : !read_known;
      ram_data_wr_r <= ram_data_wr;
    end
    if (setup && ram_data_wr) ram_data_r <= i_apb_pwdata;
  end

  // The RAM write bus is driven from registers, so no path runs from the APB
  // inputs to the RAM write ports of the units. The store is decided in the
  // setup phase and made in the first access cycle. Like the decode
  // registers, these flags are loaded in every cycle, reset or not.
  always_ff @(posedge i_clk) begin
    ram_first_r <= setup && ram_data_wr;
    ram_store_r <= setup && ram_data_wr && !write_refused && !ram_refused;
  end

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic               write_done;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  // A RAM_DATA write has one wait state, its first access cycle
  assign o_apb_pready = i_rst_n && !ram_first_r;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = slverr_r;
  assign write_done = access && i_apb_pwrite && !ram_data_wr_r && !slverr_r;
  assign discard_clear = write_done && (i_apb_paddr == ADDR_DISCARD_COUNT);

  assign o_ram_wr_valid = ram_store_r;
  assign o_ram_wr.ram = cfg_ram_e'(ram_sel_r);
  assign o_ram_wr.bank = ram_bank_r;
  assign o_ram_wr.addr = ram_addr_r;
  assign o_ram_wr.data = ram_data_r;

  // ==========================================================================
  // Control, ring and RAM address
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      stop_r         <= 1'b0;
      ring_page_r    <= '0;
      log2_entries_r <= LOG2_ENTRIES_W'(LOG2_ENTRIES_MIN);
      tail_r         <= '0;
      head_r         <= '0;
      halted_r       <= 1'b0;
      ram_sel_r      <= '0;
      ram_bank_r     <= 1'b0;
      ram_addr_r     <= '0;
      irq_enable_r   <= '1;
    end else begin
      if (i_retire) head_r <= (head_r + 1'b1) & index_mask;
      if (i_ring_halt) halted_r <= 1'b1;
      if (o_ram_wr_valid) ram_addr_r <= ram_addr_r + 1'b1;

      if (write_done) begin
        case (i_apb_paddr)
          ADDR_CTRL: begin
            enable_r <= i_apb_pwdata[CTRL_ENABLE];
            stop_r   <= i_apb_pwdata[CTRL_STOP];
          end
          ADDR_RING_BASE_LO: ring_page_r[PAGE_LO_W-1:0] <= i_apb_pwdata[PAGE_LSB+:PAGE_LO_W];
          ADDR_RING_BASE_HI: ring_page_r[PAGE_W-1:PAGE_LO_W] <= i_apb_pwdata[PAGE_HI_W-1:0];
          ADDR_RING_SIZE: begin
            log2_entries_r <= i_apb_pwdata[LOG2_ENTRIES_W-1:0];
            head_r         <= '0;
            tail_r         <= '0;
            halted_r       <= 1'b0;
          end
          ADDR_RING_TAIL:    tail_r <= written_index;
          ADDR_RING_HEAD: begin
            head_r   <= written_index;
            halted_r <= 1'b0;
          end
          ADDR_IRQ_ENABLE:   irq_enable_r <= i_apb_pwdata[NUM_IRQ-1:0];
          ADDR_RAM_CTRL: begin
            ram_sel_r  <= i_apb_pwdata[RAM_SEL_W-1:0];
            ram_bank_r <= i_apb_pwdata[RAM_BANK_BIT];
            ram_addr_r <= i_apb_pwdata[RAM_ADDR_LSB+:CFG_RAM_ADDR_W];
          end
          default:           ;
        endcase
      end
    end
  end

  assign o_enable = enable_r;
  assign o_stop = stop_r;
  assign o_ring_page = ring_page_r;
  assign o_log2_entries = log2_entries_r;
  assign o_ring_tail = tail_r;
  assign o_ring_head = head_r;
  assign o_ring_halted = halted_r;
  assign o_ring_restart = write_done &&
                          ((i_apb_paddr == ADDR_RING_HEAD) || (i_apb_paddr == ADDR_RING_SIZE));

  // ==========================================================================
  // Shadow and active banks
  // ==========================================================================

  logic commit_write;

  assign commit_write = write_done && (i_apb_paddr == ADDR_SHADOW_COMMIT) && i_apb_pwdata[COMMIT_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r         <= TUNING_RESET;
      active_r         <= TUNING_RESET;
      commit_pending_r <= 1'b0;
      for (int x = 0; x < NCTX; x++) begin
        ctx_tuning_r[x] <= TUNING_RESET;
      end
    end else begin
      // Copy at frame start
      if (i_frame_start) begin
        if (commit_pending_r) active_r <= shadow_r;
        ctx_tuning_r[i_frame_start_ctx] <= commit_pending_r ? shadow_r : active_r;
      end

      // A commit written in the frame-start cycle waits for the next start
      if (commit_write) commit_pending_r <= 1'b1;
      else if (i_frame_start) commit_pending_r <= 1'b0;

      // Shadow writes land after the copy
      if (write_done) begin
        case (i_apb_paddr)
          ADDR_DC_SHIFT:      shadow_r.dc_shift <= i_apb_pwdata[DC_SHIFT_W-1:0];
          ADDR_FRAME_GAP:     shadow_r.frame_gap <= i_apb_pwdata[FRAME_GAP_W-1:0];
          ADDR_CHIRP_TIMEOUT: shadow_r.chirp_timeout <= i_apb_pwdata[CHIRP_TIMEOUT_W-1:0];
          ADDR_INTF_THRESH:   shadow_r.intf_thresh <= i_apb_pwdata[INTF_THRESH_W-1:0];
          ADDR_INTF_TAPER:    shadow_r.intf_taper <= i_apb_pwdata[INTF_TAPER_W-1:0];
          ADDR_CFAR_SCALE_D:  shadow_r.cfar_scale_d <= i_apb_pwdata[CFAR_SCALE_W-1:0];
          ADDR_CFAR_SCALE_R:  shadow_r.cfar_scale_r <= i_apb_pwdata[CFAR_SCALE_W-1:0];
          ADDR_REFINE_THRESH: shadow_r.refine_thresh <= i_apb_pwdata[REFINE_THRESH_W-1:0];
          ADDR_ORDER_THRESH:  shadow_r.order_thresh <= i_apb_pwdata[ORDER_THRESH_W-1:0];
          ADDR_MUSIC_STEP:    shadow_r.music_step <= i_apb_pwdata[MUSIC_STEP_W-1:0];
          ADDR_JAC_CTRL: begin
            shadow_r.jac_iter   <= i_apb_pwdata[JAC_ITER_W-1:0];
            shadow_r.jac_sweeps <= i_apb_pwdata[JAC_SWEEPS_LSB+:JAC_SWEEPS_W];
          end
          default:            ;
        endcase
      end
    end
  end

  // Contexts follow the active bank until their frame starts
  always_comb begin
    for (int x = 0; x < NCTX; x++) begin
      tuning_t bank;
      bank                          = i_ctx_started[x] ? ctx_tuning_r[x] : active_r;
      o_ctx_tuning[x]               = '0;
      o_ctx_tuning[x].dc_shift      = bank.dc_shift;
      o_ctx_tuning[x].frame_gap     = bank.frame_gap;
      o_ctx_tuning[x].chirp_timeout = bank.chirp_timeout;
      o_ctx_tuning[x].intf_thresh   = bank.intf_thresh;
      o_ctx_tuning[x].intf_taper    = bank.intf_taper;
      o_ctx_tuning[x].cfar_scale_d  = bank.cfar_scale_d;
      o_ctx_tuning[x].cfar_scale_r  = bank.cfar_scale_r;
      o_ctx_tuning[x].refine_thresh = bank.refine_thresh;
      o_ctx_tuning[x].order_thresh  = bank.order_thresh;
      o_ctx_tuning[x].music_step    = bank.music_step;
      o_ctx_tuning[x].jac_iter      = bank.jac_iter;
      o_ctx_tuning[x].jac_sweeps    = bank.jac_sweeps;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  assign irq_set[IRQ_DONE] = i_retire;
  assign irq_set[IRQ_OVERFLOW] = i_retire && i_retire_overflow;
  assign irq_set[IRQ_ERROR]    = (i_retire && i_retire_error) || i_fetch_err || i_status_err ||
                                 i_discard_chirp;
  assign irq_clear = (write_done && (i_apb_paddr == ADDR_IRQ_STATUS)) ?
                     i_apb_pwdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  assign o_irq_done     = irq_status_r[IRQ_DONE] && irq_enable_r[IRQ_DONE];
  assign o_irq_overflow = irq_status_r[IRQ_OVERFLOW] && irq_enable_r[IRQ_OVERFLOW];
  assign o_irq_error    = irq_status_r[IRQ_ERROR] && irq_enable_r[IRQ_ERROR];

  // ==========================================================================
  // Error registers
  // ==========================================================================

  logic err_clear;
  logic err_open;

  assign err_clear = write_done && (i_apb_paddr == ADDR_ERR_STATUS) && i_apb_pwdata[ERR_VALID_BIT];
  assign err_open  = !err_valid_r || err_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r    <= 1'b0;
      err_code_r     <= '0;
      err_class_r    <= '0;
      err_addr_r     <= '0;
      err_index_r    <= '0;
      err_frame_id_r <= '0;
      err_known_r    <= 1'b0;
    end else begin
      if (err_clear) err_valid_r <= 1'b0;
      if (err_open && i_fetch_err) begin
        err_valid_r    <= 1'b1;
        err_code_r     <= i_fetch_err_code;
        err_class_r    <= CLASS_FETCH;
        err_addr_r     <= i_fetch_err_addr;
        err_index_r    <= i_fetch_err_index;
        err_frame_id_r <= '0;
        err_known_r    <= 1'b0;
      end else if (err_open && i_status_err) begin
        err_valid_r    <= 1'b1;
        err_code_r     <= i_status_err_code;
        err_class_r    <= CLASS_STATUS;
        err_addr_r     <= i_status_err_addr;
        err_index_r    <= i_status_err_index;
        err_frame_id_r <= i_status_err_frame_id;
        err_known_r    <= 1'b1;
      end else if (err_open && i_discard_chirp) begin
        err_valid_r    <= 1'b1;
        err_code_r     <= '0;
        err_class_r    <= CLASS_DISCARD;
        err_addr_r     <= '0;
        err_index_r    <= '0;
        err_frame_id_r <= '0;
        err_known_r    <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  kr_ctl_counter u_discard_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(discard_clear),
      .i_inc  (i_discard_chirp),
      .o_count(discard_count)
  );

  kr_ctl_counter u_frame_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_inc  (i_retire),
      .o_count(frame_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ram_wait_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_first_r |=> o_apb_pready);
  a_ram_first_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_first_r |-> access && i_apb_pwrite);
  a_ram_store_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_store_r |-> ram_first_r);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access && !o_apb_pready |=> access && $stable(
      i_apb_paddr
  ));
  a_head_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & ~index_mask) == '0);
  a_tail_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail_r & ~index_mask) == '0);
  a_ring_not_overfilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= ring_entries);
  a_ring_write_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ring_restart |-> !i_retire && !i_fetch_busy && (i_ctx_busy == '0));
  a_start_ctx_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start |-> !i_ctx_started[i_frame_start_ctx]);

  // ==========================================================================
  // Simultaneous events
  // ==========================================================================

  logic [      NUM_IRQ-1:0] irq_collide;
  logic [NUM_ERR_CLASS-1:0] err_events;
  logic                     err_event;
  logic                     err_clear_write;
  logic                     err_taken;
  logic                     discard_write;
  logic                     discard_read_setup;
  logic                     tail_write_setup;
  logic                     tail_write_done;
  logic                     tail_refused_setup;
  logic                     commit_request;
  logic                     shadow_addr;

  assign irq_collide = irq_set & irq_clear;
  assign err_events = {i_discard_chirp, i_status_err, i_fetch_err};
  assign err_event = err_events != '0;
  assign err_clear_write = write_done && (i_apb_paddr == ADDR_ERR_STATUS) &&
                           i_apb_pwdata[ERR_VALID_BIT];
  assign err_taken = !err_valid_r || err_clear_write;
  assign discard_write = write_done && (i_apb_paddr == ADDR_DISCARD_COUNT);
  assign discard_read_setup = setup && !i_apb_pwrite && (i_apb_paddr == ADDR_DISCARD_COUNT);
  assign tail_write_setup = setup && i_apb_pwrite && (i_apb_paddr == ADDR_RING_TAIL);
  assign tail_write_done = write_done && (i_apb_paddr == ADDR_RING_TAIL);
  assign commit_request = write_done && (i_apb_paddr == ADDR_SHADOW_COMMIT) &&
                          i_apb_pwdata[COMMIT_BIT];
  assign shadow_addr = (i_apb_paddr >= ADDR_DC_SHIFT) && (i_apb_paddr <= ADDR_JAC_CTRL);

  // Ring rule of RING_TAIL with the setup-phase head and tail
  assign tail_refused_setup = (i_apb_pstrb != '1) || index_outside ||
                              (((written_index - head_r) & index_mask) > ring_entries) ||
                              (ring_locked &&
                               (((written_index - head_r) & index_mask) <
                                ((tail_r - head_r) & index_mask)));

  // IRQ_STATUS set against W1C clear
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   irq_collide != '0 |=> (irq_status_r & $past(
      irq_collide
  )) == $past(
      irq_collide
  ));
  c_ctl_irq_set_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_collide != '0);

  // ERR_STATUS capture, lowest class first, also against a VALID clear
  a_err_capture_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_taken && i_fetch_err |=> err_valid_r && (err_class_r == CLASS_FETCH) &&
                   (err_code_r == $past(
      i_fetch_err_code
  )) && (err_addr_r == $past(
      i_fetch_err_addr
  )) && (err_index_r == $past(
      i_fetch_err_index
  )) && (err_frame_id_r == '0) && !err_known_r);
  a_err_capture_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_taken && (err_events == 3'b010 || err_events == 3'b110) |=> err_valid_r &&
                   (err_class_r == CLASS_STATUS) && (err_code_r == $past(
      i_status_err_code
  )) && (err_addr_r == $past(
      i_status_err_addr
  )) && (err_index_r == $past(
      i_status_err_index
  )) && (err_frame_id_r == $past(
      i_status_err_frame_id
  )) && err_known_r);
  a_err_capture_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_taken && (err_events == 3'b100) |=> err_valid_r &&
                   (err_class_r == CLASS_DISCARD) && (err_code_r == '0) && (err_addr_r == '0) &&
                   (err_index_r == '0) && (err_frame_id_r == '0) && !err_known_r);
  a_err_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_valid_r && !err_clear_write |=> err_valid_r && $stable(
      {err_code_r, err_class_r, err_addr_r, err_index_r, err_frame_id_r, err_known_r}
  ));
  a_err_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_event |=> irq_status_r[IRQ_ERROR]);
  c_ctl_err_clear_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  err_valid_r && err_clear_write && err_event);
  c_ctl_err_two_classes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(err_events) >= 2);

  // DISCARD_COUNT step against a clear and against a read
  a_discard_clear_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   discard_write && i_discard_chirp |=> discard_count == COUNT_W'(1));
  a_discard_read_before_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_read_setup |=> prdata_r == $past(
      discard_count
  ));
  c_ctl_discard_clear_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) discard_write && i_discard_chirp);
  c_ctl_discard_read_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) discard_read_setup && i_discard_chirp);

  // RING_TAIL write against a RING_HEAD step
  a_tail_checked_at_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_write_setup |=> slverr_r == $past(
      tail_refused_setup
  ));
  a_tail_and_head_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tail_write_done && i_retire |=> (tail_r == $past(
      written_index
  )) && (head_r == (($past(
      head_r
  ) + 1'b1) & index_mask)));
  c_ctl_tail_step_in_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tail_write_setup && i_retire);
  c_ctl_tail_step_in_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tail_write_done && i_retire);

  // Shadow write and SHADOW_COMMIT against a frame start
  a_start_takes_old_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |=> ctx_tuning_r[$past(
      i_frame_start_ctx
  )] == $past(
      commit_pending_r ? shadow_r : active_r
  ));
  a_start_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |=> active_r == $past(
      commit_pending_r ? shadow_r : active_r
  ));
  a_commit_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start && commit_request |=> commit_pending_r);
  c_ctl_shadow_write_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_frame_start && write_done && shadow_addr);
  c_ctl_commit_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start && commit_request);
`endif

endmodule
