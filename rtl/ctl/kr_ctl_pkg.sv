// ============================================================================
// kr_ctl_pkg.sv : widths and fields of the control unit
// ============================================================================

package kr_ctl_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Ring
  // ==========================================================================

  localparam int LOG2_ENTRIES_MIN = 1;
  localparam int LOG2_ENTRIES_MAX = 12;
  localparam int LOG2_ENTRIES_W = 4;
  localparam int RING_INDEX_W = LOG2_ENTRIES_MAX + 1;

  // ==========================================================================
  // Frame records
  // ==========================================================================

  localparam int STATUS_W = $bits(status_e);
  localparam int COUNT_W = 32;
  localparam int ECC_COUNT_W = 16;
  localparam int CHIRP_W = 13;
  localparam int RECORD_WORD_W = 32;
  localparam int RECORD_WORDS = 16;

  // Two banks of every configuration RAM
  localparam int NBANK = 2;

  // ==========================================================================
  // Tuning bank
  // ==========================================================================

  // Tuning bank, one copy each for shadow, active and every context
  typedef struct packed {
    logic [DC_SHIFT_W-1:0]      dc_shift;
    logic [FRAME_GAP_W-1:0]     frame_gap;
    logic [CHIRP_TIMEOUT_W-1:0] chirp_timeout;
    logic [INTF_THRESH_W-1:0]   intf_thresh;
    logic [INTF_TAPER_W-1:0]    intf_taper;
    logic [CFAR_SCALE_W-1:0]    cfar_scale_d;
    logic [CFAR_SCALE_W-1:0]    cfar_scale_r;
    logic [REFINE_THRESH_W-1:0] refine_thresh;
    logic [ORDER_THRESH_W-1:0]  order_thresh;
    logic [MUSIC_STEP_W-1:0]    music_step;
    logic [JAC_ITER_W-1:0]      jac_iter;
    logic [JAC_SWEEPS_W-1:0]    jac_sweeps;
  } tuning_t;

  // ==========================================================================
  // Descriptor words 0 to 3, without their reserved upper bits
  // ==========================================================================

  typedef struct packed {
    logic        dop_avg_en;
    logic        refine_en;
    logic        pmap_en;
    logic [3:0]  num_tx;
    logic [3:0]  log2_nd;
    logic [3:0]  log2_nr;
    logic [15:0] frame_id;
  } desc_word0_t;

  typedef struct packed {
    logic [4:0] rank_r;
    logic [5:0] rank_d;
    logic [2:0] guard_r;
    logic [3:0] train_r;
    logic [3:0] guard_d;
    logic [4:0] train_d;
    cfar_type_e cfar_type_r;
    cfar_type_e cfar_type_d;
  } desc_word1_t;

  typedef struct packed {
    logic [DET_W-1:0] refine_limit;
    logic [DET_W-1:0] det_limit;
  } desc_word2_t;

  typedef struct packed {
    cube_mant_e       cube_mant;
    logic             ucode_bank;
    logic             steer_bank;
    logic             cal_bank;
    logic             dwin_bank;
    logic             rwin_bank;
    logic [2:0]       log2_nel;
    logic [2:0]       log2_naz;
    logic [DET_W-1:0] record_limit;
  } desc_word3_t;

endpackage
