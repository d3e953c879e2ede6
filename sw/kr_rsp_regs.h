/* ==========================================================================
 * kr_rsp_regs.h : Karratha-RSP registers, descriptor and records
 * ========================================================================== */

#ifndef KR_RSP_REGS_H
#define KR_RSP_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Register offsets
 * ========================================================================== */

#define KR_ID                0x000u
#define KR_VERSION           0x004u
#define KR_CTRL              0x008u
#define KR_STATUS            0x00Cu
#define KR_RING_BASE_LO      0x010u
#define KR_RING_BASE_HI      0x014u
#define KR_RING_SIZE         0x018u
#define KR_RING_TAIL         0x01Cu
#define KR_RING_HEAD         0x020u
#define KR_IRQ_STATUS        0x030u
#define KR_IRQ_ENABLE        0x034u
#define KR_SHADOW_COMMIT     0x040u
#define KR_DC_SHIFT          0x044u
#define KR_FRAME_GAP         0x048u
#define KR_CHIRP_TIMEOUT     0x04Cu
#define KR_INTF_THRESH       0x050u
#define KR_INTF_TAPER        0x054u
#define KR_CFAR_SCALE_D      0x058u
#define KR_CFAR_SCALE_R      0x05Cu
#define KR_REFINE_THRESH     0x060u
#define KR_ORDER_THRESH      0x064u
#define KR_MUSIC_STEP        0x068u
#define KR_JAC_CTRL          0x06Cu
#define KR_ERR_STATUS        0x080u
#define KR_ERR_ADDR_LO       0x084u
#define KR_ERR_ADDR_HI       0x088u
#define KR_ERR_RING_INDEX    0x08Cu
#define KR_ERR_FRAME_ID      0x090u
#define KR_DISCARD_COUNT     0x094u
#define KR_FRAME_COUNT       0x098u
#define KR_RAM_CTRL          0x100u
#define KR_RAM_DATA          0x104u

#define KR_ID_VALUE          0x4B525350u
#define KR_VERSION_VALUE     0x00010100u

/* ==========================================================================
 * Register fields
 * ========================================================================== */

#define KR_CTRL_ENABLE               (1u << 0)
#define KR_CTRL_STOP                 (1u << 1)

#define KR_STATUS_AXI_IDLE           (1u << 0)
#define KR_STATUS_RING_HALTED        (1u << 1)
#define KR_STATUS_ACQUIRING          (1u << 2)
#define KR_STATUS_PROCESSING         (1u << 3)
#define KR_STATUS_CONTEXTS_BUSY_SHIFT 4
#define KR_STATUS_CONTEXTS_BUSY_MASK (0xFu << 4)
#define KR_STATUS_COMMIT_PENDING     (1u << 8)

#define KR_RING_BASE_LO_MASK         0xFFFFF000u
#define KR_RING_BASE_HI_MASK         0x000000FFu
#define KR_RING_SIZE_MIN             1u
#define KR_RING_SIZE_MAX             12u
#define KR_RING_INDEX_MASK           0x1FFFu
#define KR_RING_ENTRY_BYTES          64u

#define KR_IRQ_DONE                  (1u << 0)
#define KR_IRQ_OVERFLOW              (1u << 1)
#define KR_IRQ_ERROR                 (1u << 2)

#define KR_SHADOW_COMMIT_COMMIT      (1u << 0)

#define KR_JAC_CTRL_ITERATIONS_SHIFT 0
#define KR_JAC_CTRL_ITERATIONS_MASK  (0x1Fu << 0)
#define KR_JAC_CTRL_SWEEPS_SHIFT     8
#define KR_JAC_CTRL_SWEEPS_MASK      (0xFu << 8)

#define KR_ERR_STATUS_CODE_SHIFT     0
#define KR_ERR_STATUS_CODE_MASK      (0xFFu << 0)
#define KR_ERR_STATUS_CLASS_SHIFT    8
#define KR_ERR_STATUS_CLASS_MASK     (0x3u << 8)
#define KR_ERR_STATUS_VALID          (1u << 31)
#define KR_ERR_CLASS_FETCH           0u
#define KR_ERR_CLASS_STATUS          1u
#define KR_ERR_CLASS_DISCARD         2u
#define KR_ERR_FRAME_ID_MASK         0xFFFFu
#define KR_ERR_FRAME_ID_KNOWN        (1u << 31)

#define KR_RAM_CTRL_RAM_SHIFT        0
#define KR_RAM_CTRL_RAM_MASK         (0x7u << 0)
#define KR_RAM_CTRL_BANK             (1u << 3)
#define KR_RAM_CTRL_ADDRESS_SHIFT    16
#define KR_RAM_CTRL_ADDRESS_MASK     (0x3FFFu << 16)

/* Configuration RAMs and their sizes in words */
#define KR_RAM_RWIN                  0u
#define KR_RAM_DWIN                  1u
#define KR_RAM_CAL                   2u
#define KR_RAM_STEER                 3u
#define KR_RAM_UCODE                 4u
#define KR_RAM_RWIN_WORDS            2048u
#define KR_RAM_DWIN_WORDS            512u
#define KR_RAM_CAL_WORDS             384u
#define KR_RAM_STEER_WORDS           8192u
#define KR_RAM_UCODE_WORDS           512u

/* ==========================================================================
 * Frame status codes
 * ========================================================================== */

#define KR_ST_OK                     0x00u
#define KR_ST_CFG_ERROR              0x01u
#define KR_ST_MISSING                0x10u
#define KR_ST_TX_SEQ                 0x11u
#define KR_ST_GROUP_SEQ              0x12u
#define KR_ST_SHORT_CHIRP            0x13u
#define KR_ST_LONG_CHIRP             0x14u
#define KR_ST_TIMEOUT_LAST           0x15u
#define KR_ST_RD_SLVERR              0x20u
#define KR_ST_RD_DECERR              0x21u
#define KR_ST_WR_SLVERR              0x22u
#define KR_ST_WR_DECERR              0x23u
#define KR_ST_ECC_UNCORR             0x30u

/* ==========================================================================
 * Frame descriptor, 64 bytes
 * ========================================================================== */

/* Word 0 */
#define KR_DESC0_FRAME_ID_SHIFT      0
#define KR_DESC0_FRAME_ID_MASK       (0xFFFFu << 0)
#define KR_DESC0_LOG2_NR_SHIFT       16
#define KR_DESC0_LOG2_NR_MASK        (0xFu << 16)
#define KR_DESC0_LOG2_ND_SHIFT       20
#define KR_DESC0_LOG2_ND_MASK        (0xFu << 20)
#define KR_DESC0_NUM_TX_SHIFT        24
#define KR_DESC0_NUM_TX_MASK         (0xFu << 24)
#define KR_DESC0_PMAP_EN             (1u << 28)
#define KR_DESC0_REFINE_EN           (1u << 29)
#define KR_DESC0_DOP_AVG_EN          (1u << 30)

/* Word 1 */
#define KR_DESC1_CFAR_TYPE_D_SHIFT   0
#define KR_DESC1_CFAR_TYPE_D_MASK    (0x3u << 0)
#define KR_DESC1_CFAR_TYPE_R_SHIFT   2
#define KR_DESC1_CFAR_TYPE_R_MASK    (0x3u << 2)
#define KR_DESC1_TRAIN_D_SHIFT       4
#define KR_DESC1_TRAIN_D_MASK        (0x1Fu << 4)
#define KR_DESC1_GUARD_D_SHIFT       9
#define KR_DESC1_GUARD_D_MASK        (0xFu << 9)
#define KR_DESC1_TRAIN_R_SHIFT       13
#define KR_DESC1_TRAIN_R_MASK        (0xFu << 13)
#define KR_DESC1_GUARD_R_SHIFT       17
#define KR_DESC1_GUARD_R_MASK        (0x7u << 17)
#define KR_DESC1_RANK_D_SHIFT        20
#define KR_DESC1_RANK_D_MASK         (0x3Fu << 20)
#define KR_DESC1_RANK_R_SHIFT        26
#define KR_DESC1_RANK_R_MASK         (0x1Fu << 26)

#define KR_CFAR_CA                   0u
#define KR_CFAR_GO                   1u
#define KR_CFAR_SO                   2u
#define KR_CFAR_OS                   3u

/* Word 2 */
#define KR_DESC2_DET_LIMIT_SHIFT     0
#define KR_DESC2_DET_LIMIT_MASK      (0x7FFu << 0)
#define KR_DESC2_REFINE_LIMIT_SHIFT  11
#define KR_DESC2_REFINE_LIMIT_MASK   (0x7FFu << 11)

/* Word 3 */
#define KR_DESC3_RECORD_LIMIT_SHIFT  0
#define KR_DESC3_RECORD_LIMIT_MASK   (0x7FFu << 0)
#define KR_DESC3_LOG2_NAZ_SHIFT      11
#define KR_DESC3_LOG2_NAZ_MASK       (0x7u << 11)
#define KR_DESC3_LOG2_NEL_SHIFT      14
#define KR_DESC3_LOG2_NEL_MASK       (0x7u << 14)
#define KR_DESC3_RWIN_BANK           (1u << 17)
#define KR_DESC3_DWIN_BANK           (1u << 18)
#define KR_DESC3_CAL_BANK            (1u << 19)
#define KR_DESC3_STEER_BANK          (1u << 20)
#define KR_DESC3_UCODE_BANK          (1u << 21)
#define KR_DESC3_CUBE_MANT_SHIFT     22
#define KR_DESC3_CUBE_MANT_MASK      (0x3u << 22)

#define KR_CUBE_MANT_16              0u
#define KR_CUBE_MANT_12              1u
#define KR_CUBE_MANT_8               2u

/* Words 4 to 9 hold 4 KB page numbers, bits 39:12 of each region base */
#define KR_DESC_PAGE_MASK            0x0FFFFFFFu
#define KR_PAGE_SHIFT                12

typedef struct {
  uint32_t word0;
  uint32_t word1;
  uint32_t word2;
  uint32_t word3;
  uint32_t cube_page;
  uint32_t rexp_page;
  uint32_t dexp_page;
  uint32_t pmap_page;
  uint32_t pc_page;
  uint32_t status_page;
  uint32_t reserved[6];
} kr_desc_t;

/* ==========================================================================
 * Point record, 16 bytes
 * ========================================================================== */

#define KR_PC_FLAG_REFINED           (1u << 0)
#define KR_PC_FLAG_REFINE_SKIPPED    (1u << 1)
#define KR_PC_FLAG_REFINE_REQUESTED  (1u << 2)

#define KR_PC3_DET_INDEX_SHIFT       0
#define KR_PC3_DET_INDEX_MASK        (0x3FFu << 0)
#define KR_PC3_SRC_INDEX_SHIFT       10
#define KR_PC3_SRC_INDEX_MASK        (0x3u << 10)
#define KR_PC3_NUM_SRC_SHIFT         12
#define KR_PC3_NUM_SRC_MASK          (0xFu << 12)

typedef struct {
  uint16_t range;
  int16_t  doppler;
  int16_t  azimuth;
  int16_t  elevation;
  int16_t  snr;
  uint8_t  flags;
  uint8_t  reserved2;
  uint32_t word3;
} kr_point_t;

/* ==========================================================================
 * Status record, 64 bytes
 * ========================================================================== */

#define KR_STAT0_FRAME_ID_SHIFT      0
#define KR_STAT0_FRAME_ID_MASK       (0xFFFFu << 0)
#define KR_STAT0_STATUS_SHIFT        16
#define KR_STAT0_STATUS_MASK         (0xFFu << 16)
#define KR_STAT0_LIST_OVERFLOW       (1u << 24)
#define KR_STAT0_RECORD_OVERFLOW     (1u << 25)

typedef struct {
  uint32_t word0;
  uint32_t records;
  uint32_t detections;
  uint32_t listed;
  uint32_t refined;
  uint32_t dropped;
  uint32_t saturated;
  uint32_t blanked;
  uint32_t ecc_corrected;
  uint32_t ecc_uncorrected;
  uint32_t err_addr_lo;
  uint32_t err_addr_hi;
  uint32_t err_chirp;
  uint32_t proc_cycles;
  uint32_t reserved[2];
} kr_status_t;

#endif
