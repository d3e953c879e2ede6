// ============================================================================
// kr_cube_pkg.sv : types and sizes local to kr_cube
// ============================================================================

package kr_cube_pkg;

  import kr_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int STAGE_DEPTH = 256;
  localparam int REQ_DEPTH = 128;
  localparam int REQ_RESERVE = 10;
  localparam int ENTRY_W = 2 * AXI_DATA_W;
  localparam int BIN_W = RBIN_W;
  localparam int CHIRP_W = LOG2_ND_MAX;
  localparam int ROW_UNIT_W = 22;
  localparam int EXP_UNIT_W = 21;
  localparam int BLOCK_SLOT_W = 13;
  localparam int PENDING_W = 10;
  localparam int EXP_BYTE_W = 8;
  localparam int OWED_W = 12;
  localparam int FIFO_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 4);

  // Packing at M bits: elements of 2, 3 or 4 quarter entries
  localparam int ENTRY_QUARTERS = 4;
  localparam int QUARTER_W = ENTRY_W / ENTRY_QUARTERS;
  localparam int HOLD_W = ENTRY_W - QUARTER_W;
  localparam int QUARTER_COUNT_W = 3;
  localparam int ROW_ENTRY_W = 4;
  localparam int AHEAD_W = 2;
  localparam int ROW_SCALED_W = ROW_UNIT_W + 3;
  localparam int PAGE_ENTRIES = 4096 * 8 / ENTRY_W;

  // SECDED codewords of a staging entry
  localparam int ECC_WORDS = 8;
  localparam int ECC_WORD_W = 64;
  localparam int ECC_TOP_W = ECC_WORD_W + 1 + CTX_W;
  localparam int ECC_COUNT_W = 4;
  localparam int ECC_TOTAL_W = 16;

  // ==========================================================================
  // Types
  // ==========================================================================

  // Staging FIFO entry: one range-bin word or one exponent entry
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic               last;
    logic [ENTRY_W-1:0] data;
  } stage_entry_t;

  // Staging RAM word, check bits above the entry
  typedef struct packed {
    logic [ECC_WORDS-1:0][SECDED_CHECK_W-1:0] check;
    stage_entry_t                             entry;
  } stage_word_t;

  // Request FIFO entry
  typedef struct packed {
    mem_req_t req;
    logic     eof;
  } req_entry_t;

endpackage
