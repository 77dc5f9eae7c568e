// Map unit internal types
package cfl_map_pkg;

  // Table sizes
  localparam int SLOT_W = $clog2(cfl_pkg::CACHE_SLOTS);
  localparam int MSHR_W = $clog2(cfl_pkg::MSHRS);
  localparam int WBT_W = $clog2(cfl_pkg::WBT_ENTRIES);
  localparam int WAITERS = 128;
  localparam int WAITER_W = $clog2(WAITERS);
  localparam int WAITER_COUNT_W = WAITER_W + 1;

  // Forced copies of resident segments that may be in flight at once
  localparam int FORCED_COPIES = 4;

  // Cache bank word of eight entries
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int ENTRY_W = $bits(cfl_pkg::l2p_t);
  localparam int BANK_W = LANES * ENTRY_W;

  // Request identifier, wide enough for a write-buffer index, a GC check and
  // a host read unit
  localparam int ID_W = (cfl_pkg::WBI_W > cfl_pkg::GC_PEND_W) ?
      ((cfl_pkg::WBI_W > cfl_pkg::UID_W) ? cfl_pkg::WBI_W : cfl_pkg::UID_W) :
      ((cfl_pkg::GC_PEND_W > cfl_pkg::UID_W) ? cfl_pkg::GC_PEND_W : cfl_pkg::UID_W);

  // Directory entry
  localparam int DIR_W = 1 + cfl_pkg::PPA_W;

  // Entry patterns
  localparam logic [ENTRY_W-1:0] ENTRY_LOST = ENTRY_W'(cfl_pkg::L2P_LOST) << (ENTRY_W - $bits(
      cfl_pkg::l2p_kind_e
  ));

  localparam int MOPS = 8;
  localparam int MOP_W = $clog2(MOPS);

  typedef enum logic [MOP_W-1:0] {
    MOP_LOOKUP,
    MOP_WRITE,
    MOP_UNMAP,
    MOP_ACAS,
    MOP_GCAS,
    MOP_GCHK,
    MOP_XRD,
    MOP_FORCE
  } mop_e;

  // One request through the map pipeline. A WRITE carries BUFFERED(index)
  // as its new entry, and a GC check carries MAPPED(ppa) as its expected one.
  // A forced writeback carries the first LBA of its segment and never
  // enters stage B.
  typedef struct packed {
    mop_e                      op;
    logic [cfl_pkg::LBA_W-1:0] lba;
    logic [ID_W-1:0]           id;
    cfl_pkg::l2p_t             expect_entry;
    cfl_pkg::l2p_t             new_entry;
  } mapreq_t;

  typedef struct packed {
    logic          written;
    cfl_pkg::ppa_t ppa;
  } dir_entry_t;

  // Response held back until its dirty-bit set has been taken
  typedef struct packed {
    logic                      gc;
    logic                      need_dirty;
    logic [cfl_pkg::LBA_W-1:0] lba;
    logic [ID_W-1:0]           id;
    cfl_pkg::l2p_t             entry;
    logic                      ok;
    logic                      epoch;
  } queued_rsp_t;

  localparam int MSHR_STATES = 9;
  localparam int MSHR_STATE_W = $clog2(MSHR_STATES);

  typedef enum logic [MSHR_STATE_W-1:0] {
    MSHR_IDLE,
    MSHR_WAIT,
    MSHR_DIR,
    MSHR_DIR_READ,
    MSHR_MRD,
    MSHR_MRD_SENT,
    MSHR_FILL,
    MSHR_READY,
    MSHR_REPLAY
  } mshr_state_e;

  // A writeback entry stays HELD after its directory update while a slot
  // read of its metadata slot is outstanding
  localparam int WBT_STATES = 5;
  localparam int WBT_STATE_W = $clog2(WBT_STATES);

  typedef enum logic [WBT_STATE_W-1:0] {
    WBT_FREE,
    WBT_STREAM,
    WBT_OUT,
    WBT_DONE,
    WBT_HELD
  } wbt_state_e;

endpackage
