// Host-held map internal types
package cfl_hmap_pkg;
  import cfl_pkg::*;

  // Slots and dirty bitmaps
  localparam int SLOT_W = $clog2(HM_SLOTS);
  localparam int BITMAP_WORD_W = 256;
  localparam int BITMAP_WORDS = SUBREGION_LBAS / BITMAP_WORD_W;
  localparam int BITMAP_DEPTH = HM_SLOTS * BITMAP_WORDS;
  localparam int BITMAP_ADDR_W = $clog2(BITMAP_DEPTH);
  localparam int WORD_SEL_W = $clog2(BITMAP_WORDS);
  localparam int BIT_SEL_W = $clog2(BITMAP_WORD_W);
  localparam int DIRTY_COUNT_W = $clog2(SUBREGION_LBAS + 1);
  localparam int HINT_THRESHOLD_W = 13;

  // MAC jobs
  localparam int JOB_ID_W = 8;
  localparam int MESSAGE_W = 128;
  localparam int MESSAGE_LBA_W = 32;
  localparam int EXPORT_COUNT_W = SUBREGION_OFS_W + 1;

  // Dirty-bit check of a verify, or its decided fallback
  typedef struct packed {
    logic [UID_W-1:0]           uid;
    hfb_e                       reason;
    logic [SLOT_W-1:0]          slot;
    logic [SUBREGION_W-1:0]     subregion;
    logic [GEN_W-1:0]           generation;
    logic [SUBREGION_OFS_W-1:0] offset;
  } hcheck_t;

  // Slot table operations
  typedef enum logic [1:0] {
    SOP_ACTIVATE = 2'd0,
    SOP_FREE     = 2'd1,
    SOP_FREE_ALL = 2'd2
  } slot_op_e;

  typedef struct packed {
    slot_op_e               op;
    logic [SLOT_W-1:0]      slot;
    logic [SUBREGION_W-1:0] subregion;
    logic [GEN_W-1:0]       generation;
  } slot_op_t;

  // Signed message: nonce, LBA, epoch, generation and L2P entry, big-endian
  function automatic logic [MESSAGE_W-1:0] mac_message(
      input logic [NONCE_W-1:0] nonce, input logic [LBA_W-1:0] lba, input logic [EPOCH_W-1:0] epoch,
      input logic [GEN_W-1:0] generation, input l2p_t l2p);
    return {nonce, MESSAGE_LBA_W'(lba), epoch, generation, l2p};
  endfunction

endpackage
