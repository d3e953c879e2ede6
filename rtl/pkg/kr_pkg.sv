// ============================================================================
// kr_pkg.sv : shared types and constants of Karratha-RSP
// ============================================================================

package kr_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int NR_MAX      = 2048;
  localparam int ND_MAX      = 512;
  localparam int LOG2_NR_MIN = 7;
  localparam int LOG2_NR_MAX = 11;
  localparam int LOG2_ND_MIN = 5;
  localparam int LOG2_ND_MAX = 9;
  localparam int NRX         = 16;
  localparam int NTX_MAX     = 12;
  localparam int NVCH        = 192;
  localparam int NPORT       = 2;
  localparam int LANE_CH     = 8;
  localparam int GROUP_CH    = 4;
  localparam int NCTX        = 4;
  localparam int CTX_W       = 2;
  localparam int DET_MAX     = 1024;
  localparam int DET_W       = 11;
  localparam int AZ_MAX      = 128;
  localparam int EL_MAX      = 16;

  // Index and configuration field widths
  localparam int LOG2_SIZE_W     = $clog2(LOG2_NR_MAX + 1);
  localparam int TX_W            = $clog2(NTX_MAX);
  localparam int RX_W            = $clog2(NRX);
  localparam int RBIN_W          = LOG2_NR_MAX;
  localparam int DBIN_W          = LOG2_ND_MAX;
  localparam int AZ_W            = $clog2(AZ_MAX);
  localparam int EL_W            = $clog2(EL_MAX);
  localparam int LOG2_GRID_W     = $clog2(AZ_W + 1);
  localparam int STAT_W          = 32;
  localparam int LANE_CH_INDEX_W = $clog2(LANE_CH);
  localparam int MATRIX_INDEX_W  = 4;
  localparam int MATRIX_TAG_W    = 16;

  // Size fields of the SDF cores: log2 points, and log2 interleaved channels
  // of up to 64 (R / 2 range bins of 16 RX in a Doppler lane)
  localparam int LOG2_CH_W = $clog2($clog2(NRX) + 2 + 1);

  // ==========================================================================
  // Number formats
  // ==========================================================================

  localparam int SAMPLE_W      = 16;
  localparam int WIN_W         = 18;
  localparam int WIN_FRAC      = 17;
  localparam int TWIDDLE_W     = 18;
  localparam int FFT_W         = 24;
  localparam int RFFT_IN_W     = 20;
  localparam int PACK_W        = 16;
  localparam int EXP_W         = 5;
  localparam int POWER_W       = 32;
  localparam int POWER_EXP_W   = 6;
  localparam int POWER_MANT_W  = 26;
  localparam int JFLOAT_EXP_W  = 8;
  localparam int JFLOAT_MANT_W = 22;
  localparam int JFLOAT_W      = 1 + JFLOAT_EXP_W + JFLOAT_MANT_W;
  localparam int JANGLE_W      = 24;

  // ==========================================================================
  // AXI4 manager and APB
  // ==========================================================================

  localparam int AXI_ADDR_W  = 40;
  localparam int AXI_DATA_W  = 256;
  localparam int AXI_STRB_W  = AXI_DATA_W / 8;
  localparam int AXI_ID_W    = 5;
  localparam int AXI_LEN_W   = 8;
  localparam int AXI_RD_MAX  = 32;
  localparam int AXI_WR_MAX  = 16;
  localparam int BURST_MAX   = 16;
  localparam int BURST_LEN_W = 4;
  localparam int PAGE_W      = AXI_ADDR_W - 12;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam int AXIS_DATA_W = 128;
  localparam int AXIS_USER_W = 8;

  // AXIS TUSER fields
  localparam int TUSER_SOC    = 0;
  localparam int TUSER_TX_LSB = 1;
  localparam int TUSER_GROUP  = 5;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [1:0] {
    CFAR_CA = 2'd0,
    CFAR_GO = 2'd1,
    CFAR_SO = 2'd2,
    CFAR_OS = 2'd3
  } cfar_type_e;

  // Stored cube mantissa width M of I and of Q (descriptor CUBE_MANT)
  typedef enum logic [1:0] {
    MANT_16 = 2'd0,
    MANT_12 = 2'd1,
    MANT_8  = 2'd2
  } cube_mant_e;

  // Frame status codes, written in the status record
  typedef enum logic [7:0] {
    ST_OK           = 8'h00,
    ST_CFG_ERROR    = 8'h01,
    ST_MISSING      = 8'h10,
    ST_TX_SEQ       = 8'h11,
    ST_GROUP_SEQ    = 8'h12,
    ST_SHORT_CHIRP  = 8'h13,
    ST_LONG_CHIRP   = 8'h14,
    ST_TIMEOUT_LAST = 8'h15,
    ST_RD_SLVERR    = 8'h20,
    ST_RD_DECERR    = 8'h21,
    ST_WR_SLVERR    = 8'h22,
    ST_WR_DECERR    = 8'h23,
    ST_ECC_UNCORR   = 8'h30
  } status_e;

  // Input error codes reported by kr_ingress
  typedef enum logic [2:0] {
    IERR_NONE    = 3'd0,
    IERR_MISSING = 3'd1,
    IERR_TX_SEQ  = 3'd2,
    IERR_GROUP   = 3'd3,
    IERR_SHORT   = 3'd4,
    IERR_LONG    = 3'd5,
    IERR_TIMEOUT = 3'd6
  } input_err_e;

  // Configuration RAM identifiers on the load bus
  typedef enum logic [2:0] {
    RAM_RWIN  = 3'd0,
    RAM_DWIN  = 3'd1,
    RAM_CAL   = 3'd2,
    RAM_STEER = 3'd3,
    RAM_UCODE = 3'd4
  } cfg_ram_e;

  localparam int NCFG_RAM       = 5;
  localparam int CFG_RAM_ADDR_W = 14;

  // CFAR window and scale field widths
  localparam int CFAR_TRAIN_D_W = 5;
  localparam int CFAR_GUARD_D_W = 4;
  localparam int CFAR_RANK_D_W  = 6;
  localparam int CFAR_TRAIN_R_W = 4;
  localparam int CFAR_GUARD_R_W = 3;
  localparam int CFAR_RANK_R_W  = 5;
  localparam int CFAR_SCALE_W   = 16;
  localparam int CFAR_SPAN_W    = CFAR_TRAIN_D_W + 1;
  localparam int CFAR_EXTENT_W  = CFAR_TRAIN_R_W + 1;

  // Descriptor and tuning field widths
  localparam int FRAME_ID_W      = 16;
  localparam int NUM_TX_W        = $clog2(NTX_MAX + 1);
  localparam int DC_SHIFT_W      = 4;
  localparam int FRAME_GAP_W     = 16;
  localparam int CHIRP_TIMEOUT_W = 24;
  localparam int INTF_THRESH_W   = 16;
  localparam int INTF_TAPER_W    = 8;
  localparam int REFINE_THRESH_W = 16;
  localparam int ORDER_THRESH_W  = 16;
  localparam int MUSIC_STEP_W    = 16;
  localparam int JAC_ITER_W      = 5;
  localparam int JAC_SWEEPS_W    = 4;

  // ==========================================================================
  // Frame configuration
  // ==========================================================================

  // Descriptor fields plus the active tuning bank, captured at frame start
  typedef struct packed {
    logic [FRAME_ID_W-1:0]      frame_id;
    logic [LOG2_SIZE_W-1:0]     log2_nr;
    logic [LOG2_SIZE_W-1:0]     log2_nd;
    logic [NUM_TX_W-1:0]        num_tx;
    logic                       pmap_en;
    logic                       refine_en;
    logic                       dop_avg_en;
    cube_mant_e                 cube_mant;
    // CFAR
    cfar_type_e                 cfar_type_d;
    cfar_type_e                 cfar_type_r;
    logic [CFAR_TRAIN_D_W-1:0]  train_d;
    logic [CFAR_GUARD_D_W-1:0]  guard_d;
    logic [CFAR_TRAIN_R_W-1:0]  train_r;
    logic [CFAR_GUARD_R_W-1:0]  guard_r;
    logic [CFAR_RANK_D_W-1:0]   rank_d;
    logic [CFAR_RANK_R_W-1:0]   rank_r;
    logic [CFAR_SCALE_W-1:0]    cfar_scale_d;
    logic [CFAR_SCALE_W-1:0]    cfar_scale_r;
    // Limits
    logic [DET_W-1:0]           det_limit;
    logic [DET_W-1:0]           refine_limit;
    logic [DET_W-1:0]           record_limit;
    // Angle
    logic [LOG2_GRID_W-1:0]     log2_naz;
    logic [LOG2_GRID_W-1:0]     log2_nel;
    logic [REFINE_THRESH_W-1:0] refine_thresh;
    // Configuration RAM banks
    logic                       rwin_bank;
    logic                       dwin_bank;
    logic                       cal_bank;
    logic                       steer_bank;
    logic                       ucode_bank;
    // Region bases, 4 KB pages
    logic [PAGE_W-1:0]          cube_page;
    logic [PAGE_W-1:0]          rexp_page;
    logic [PAGE_W-1:0]          dexp_page;
    logic [PAGE_W-1:0]          pmap_page;
    logic [PAGE_W-1:0]          pc_page;
    logic [PAGE_W-1:0]          status_page;
    // Tuning bank
    logic [DC_SHIFT_W-1:0]      dc_shift;
    logic [FRAME_GAP_W-1:0]     frame_gap;
    logic [CHIRP_TIMEOUT_W-1:0] chirp_timeout;
    logic [INTF_THRESH_W-1:0]   intf_thresh;
    logic [INTF_TAPER_W-1:0]    intf_taper;
    logic [ORDER_THRESH_W-1:0]  order_thresh;
    logic [MUSIC_STEP_W-1:0]    music_step;
    logic [JAC_ITER_W-1:0]      jac_iter;
    logic [JAC_SWEEPS_W-1:0]    jac_sweeps;
  } frame_cfg_t;

  // ==========================================================================
  // Front-end streams
  // ==========================================================================

  // kr_ingress to kr_rfft: one channel sample per beat, 8 channels per sample time
  typedef struct packed {
    logic signed [RFFT_IN_W-1:0] re;
    logic signed [RFFT_IN_W-1:0] im;
    logic [LANE_CH_INDEX_W-1:0]  ch;
    logic [TX_W-1:0]             tx;
    logic [DBIN_W-1:0]           chirp;
    logic                        sop;
    logic                        eop;
    logic                        eof;
    logic [CTX_W-1:0]            ctx;
  } lane_smp_t;

  // kr_rfft to kr_cube: one range bin of 16 RX, natural bin order
  typedef struct packed {
    logic [NRX-1:0][EXP_W-1:0]   rexp;
    logic [NRX-1:0][2*PACK_W-1:0] iq;
    logic [RBIN_W-1:0] bin;
    logic [TX_W-1:0]   tx;
    logic [DBIN_W-1:0] chirp;
    logic              eop;
    logic              eof;
    logic [CTX_W-1:0]  ctx;
  } rbin_word_t;

  // ==========================================================================
  // Back-end streams
  // ==========================================================================

  // kr_dfft to kr_cfar: one power word, range-major, Doppler-minor
  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [RBIN_W-1:0]  rbin;
    logic [DBIN_W-1:0]  dbin;
    logic               eor;
    logic               eof;
    logic [CTX_W-1:0]   ctx;
  } power_word_t;

  // kr_cfar to kr_snap: one detection; eof marks the list end
  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [POWER_W-1:0] noise;
    logic [RBIN_W-1:0]  rbin;
    logic [DBIN_W-1:0]  dbin;
    logic [DET_W-1:0]   index;
    logic               eof;
    logic [CTX_W-1:0]   ctx;
  } det_t;

  // Point-cloud record, 16 bytes, as written to memory
  typedef struct packed {
    logic [15:0]        reserved3;
    logic [3:0]         num_src;
    logic [1:0]         src_index;
    logic [9:0]         det_index;
    logic [7:0]         reserved2;
    logic [7:0]         flags;
    logic signed [15:0] snr;
    logic signed [15:0] elevation;
    logic signed [15:0] azimuth;
    logic signed [15:0] doppler;
    logic [15:0]        range;
  } pc_rec_t;

  localparam int PC_FLAG_REFINED     = 0;
  localparam int PC_FLAG_REFINE_SKIP = 1;
  localparam int PC_FLAG_REFINE_REQ  = 2;

  // Record stream into the point-cloud writer; eof alone closes the frame
  typedef struct packed {
    pc_rec_t          rec;
    logic             eof;
    logic [CTX_W-1:0] ctx;
  } pc_item_t;

  // ==========================================================================
  // Memory clients of the AXI manager
  // ==========================================================================

  // Burst request; beats = len + 1, at most 16, never across 4 KB
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    logic [CTX_W-1:0]       ctx;
  } mem_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } mem_rdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } mem_wdata_t;

  typedef struct packed {
    logic             err;
    logic [CTX_W-1:0] ctx;
  } mem_bresp_t;

  // ==========================================================================
  // Angle path and solver streams
  // ==========================================================================

  // Doppler rows of a refinement request
  localparam int DOP_ROW_W      = 2;
  localparam int DOP_ROW_CENTRE = 0;
  localparam int DOP_ROW_LOW    = 1;
  localparam int DOP_ROW_HIGH   = 2;
  localparam int DOP_ROWS_AVG   = 3;

  // Uniform elements of a refinement row
  localparam int REF_ELEM_MAX = 32;
  localparam int REF_ELEM_W   = $clog2(REF_ELEM_MAX);

  // Angle-path sample, exponent and spatial frequency formats
  localparam int ANGLE_SMP_W = 18;
  localparam int ANGLE_EXP_W = 6;
  localparam int SPATIAL_W   = 16;
  localparam int SNR_W       = 16;

  // kr_snap to kr_afft: one virtual-grid sample; fields owned by kr_snap.
  // lo and hi are bins n-1 and n+1, zero outside az < REF_ELEM_MAX.
  typedef struct packed {
    logic signed [ANGLE_SMP_W-1:0] re;
    logic signed [ANGLE_SMP_W-1:0] im;
    logic signed [ANGLE_SMP_W-1:0] lo_re;
    logic signed [ANGLE_SMP_W-1:0] lo_im;
    logic signed [ANGLE_SMP_W-1:0] hi_re;
    logic signed [ANGLE_SMP_W-1:0] hi_im;
    logic [AZ_W-1:0]               az;
    logic [EL_W-1:0]               el;
    logic                          zero_row;
    logic                          eor;
    logic                          eod;
    logic [ANGLE_EXP_W-1:0]        exp;
    det_t                          det;
  } grid_smp_t;

  // kr_afft to the refinement path: one uniform azimuth element of the
  // detection's peak row per beat, Doppler bins n, n-1, n+1 in that order
  typedef struct packed {
    logic signed [ANGLE_SMP_W-1:0] re;
    logic signed [ANGLE_SMP_W-1:0] im;
    logic [REF_ELEM_W-1:0]         elem;
    logic [DOP_ROW_W-1:0]          dop;
    logic [ANGLE_EXP_W-1:0]        exp;
    logic                          last;
    logic signed [SPATIAL_W-1:0]   az_fft;
    logic signed [SPATIAL_W-1:0]   el_fft;
    logic signed [SNR_W-1:0]       snr;
    det_t                          det;
  } refine_smp_t;

  // Matrix element into kr_jac, row-major, one element per beat
  typedef struct packed {
    logic [JFLOAT_W-1:0]       value;
    logic [MATRIX_INDEX_W-1:0] row;
    logic [MATRIX_INDEX_W-1:0] col;
    logic                      last;
    logic [MATRIX_TAG_W-1:0]   tag;
  } jac_in_t;

  // Result out of kr_jac: 16 eigenvalues, then the eigenvector matrix row-major
  typedef struct packed {
    logic [JFLOAT_W-1:0]       value;
    logic                      is_vec;
    logic [MATRIX_INDEX_W-1:0] row;
    logic [MATRIX_INDEX_W-1:0] col;
    logic                      last;
    logic [MATRIX_TAG_W-1:0]   tag;
  } jac_out_t;

  // Configuration RAM load bus from the register file
  typedef struct packed {
    cfg_ram_e                  ram;
    logic                      bank;
    logic [CFG_RAM_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0]     data;
  } cfg_ram_wr_t;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================

  // Round half to even, shifting right by a constant
  function automatic logic signed [63:0] round_conv(input logic signed [63:0] value,
                                                    input int shift);
    logic signed [63:0]          bias;
    if (shift == 0) return value;
    bias = (64'sd1 <<< (shift - 1)) - 64'sd1 + ((value >>> shift) & 64'sd1);
    return (value + bias) >>> shift;
  endfunction

  // Mantissa bits M of a cube mode
  function automatic int mant_bits(input cube_mant_e mode);
    case (mode)
      MANT_12: return 12;
      MANT_8:  return 8;
      default: return 16;
    endcase
  endfunction

  // Shift from a stored (m, e) to the 16-bit mantissa of the same value:
  // e16 = e - shift, v16 = m << shift, shift = min(e, 16 - M)
  function automatic logic [EXP_W-1:0] expand_shift(input cube_mant_e mode,
                                                    input logic [EXP_W-1:0] exponent);
    logic [EXP_W-1:0] spare;
    spare = EXP_W'(PACK_W - mant_bits(mode));
    return (exponent < spare) ? exponent : spare;
  endfunction

  // ==========================================================================
  // SECDED code
  // ==========================================================================

  localparam int SECDED_CHECK_W  = 8;
  localparam int SECDED_DATA_MAX = 112;

  typedef logic [SECDED_DATA_MAX-1:0][SECDED_CHECK_W-1:0] secded_columns_t;

  // Hsiao columns: weight-3 values in ascending order, then weight-5 values
  function automatic secded_columns_t secded_columns();
    int count;
    secded_columns_t             columns;
    columns = '0;
    count   = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 2 ** SECDED_CHECK_W; value++) begin
        if ($countones(SECDED_CHECK_W'(value)) == weight) begin
          columns[count] = SECDED_CHECK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

endpackage
