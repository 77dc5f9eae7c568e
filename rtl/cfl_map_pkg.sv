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
  localparam int LANE_W = 3;
  localparam int ENTRY_W = 32;
  localparam int BANK_W = LANES * ENTRY_W;

  // Request identifier, wide enough for a write-buffer index
  localparam int ID_W = 8;

  // Directory entry
  localparam int DIR_W = 1 + cfl_pkg::PPA_W;

  // Entry patterns
  localparam logic [ENTRY_W-1:0] ENTRY_LOST = {cfl_pkg::L2P_LOST, 30'd0};

  typedef enum logic [2:0] {
    MOP_LOOKUP = 3'd0,
    MOP_WRITE  = 3'd1,
    MOP_UNMAP  = 3'd2,
    MOP_ACAS   = 3'd3,
    MOP_GCAS   = 3'd4,
    MOP_GCHK   = 3'd5,
    MOP_XRD    = 3'd6,
    MOP_FORCE  = 3'd7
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

  typedef enum logic [3:0] {
    MSHR_IDLE     = 4'd0,
    MSHR_WAIT     = 4'd1,
    MSHR_DIR      = 4'd2,
    MSHR_DIR_READ = 4'd3,
    MSHR_MRD      = 4'd4,
    MSHR_MRD_SENT = 4'd5,
    MSHR_FILL     = 4'd6,
    MSHR_READY    = 4'd7,
    MSHR_REPLAY   = 4'd8
  } mshr_state_e;

  // A writeback entry stays HELD after its directory update while a slot
  // read of its metadata slot is outstanding
  typedef enum logic [2:0] {
    WBT_FREE   = 3'd0,
    WBT_STREAM = 3'd1,
    WBT_OUT    = 3'd2,
    WBT_DONE   = 3'd3,
    WBT_HELD   = 3'd4
  } wbt_state_e;

endpackage
