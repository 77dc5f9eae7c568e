// Curitiba-FTL shared types
package cfl_pkg;

  // Address fields, sized for the full product
  localparam int LBA_W = 27;
  localparam int SB_W = 10;
  localparam int PAGE_W = 11;
  localparam int DIE_W = 3;
  localparam int PLANE_W = 2;
  localparam int UNIT_W = 2;
  localparam int PPA_W = SB_W + PAGE_W + DIE_W + PLANE_W + UNIT_W;
  localparam int UNITS_PER_PAGE = 4;
  localparam int MAX_PLANES = 4;
  localparam int MAX_DIES = 8;

  // Host interface
  localparam int TAG_W = 5;
  localparam int TAGS = 32;
  localparam int LEN_W = 9;
  localparam int MAX_LEN = 256;
  localparam int HSLOT_W = 12;
  localparam int SLOT_IDX_W = 12;

  // Host-held map
  localparam int SUBREGION_W = 15;
  localparam int SUBREGION_LBAS = 4096;
  localparam int SUBREGION_OFS_W = 12;
  localparam int EPOCH_W = 16;
  localparam int GEN_W = 16;
  localparam int MAC_W = 64;
  localparam int KEY_W = 256;
  localparam int NONCE_W = 32;
  localparam int HM_SLOTS = 64;

  // Internal sizes
  localparam int CAM_ENTRIES = 64;
  localparam int UID_W = 6;
  localparam int WB_ENTRIES = 256;
  localparam int WBI_W = 8;
  localparam int OPID_W = 8;
  localparam int GID_W = 6;
  localparam int PROG_GROUPS = 2 ** GID_W;
  localparam int DGROUP_W = PAGE_W + DIE_W;
  localparam int RETIRE_FAILS = 4;
  localparam int SEG_W = 15;
  localparam int CACHE_SLOTS = 16;
  localparam int MSHRS = 8;
  localparam int WBT_ENTRIES = 8;
  localparam int META_SLOT_W = 5;
  localparam int GC_SLOTS = 16;
  localparam int GC_SLOT_W = 4;
  localparam int GC_RID_W = 6;
  localparam int GC_PEND_W = 8;
  localparam int SEQ_W = 32;
  localparam int VCOUNT_W = 18;
  localparam int ECOUNT_W = 16;
  localparam int STREAMS = 4;
  localparam int CREDIT_ADD_W = $clog2(STREAMS + 1);
  localparam int CREDIT_SUB_W = $clog2(STREAMS);
  localparam int STREAM_W = 2;
  localparam int AMOUNT_W = 3;

  // Metadata slot map
  localparam int MSLOT_MSHR_BASE = 0;
  localparam int MSLOT_WBT_BASE = 8;
  localparam int MSLOT_SUMMARY_BASE = 16;
  localparam int MSLOT_PAD = 19;
  localparam int MSLOT_GC_SUMMARY_BASE = 20;
  localparam int MSLOT_MAP_SUMMARY = 22;

  // Stream beats
  localparam int BEAT_W = 128;
  localparam int SUMMARY_WORDS = 1024;
  localparam int SUMMARY_BEATS = 256;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Physical page address
  typedef struct packed {
    logic [SB_W-1:0]    sb;
    logic [PAGE_W-1:0]  page;
    logic [DIE_W-1:0]   die;
    logic [PLANE_W-1:0] plane;
    logic [UNIT_W-1:0]  unit;
  } ppa_t;

  // L2P entry
  typedef enum logic [1:0] {
    L2P_UNMAPPED = 2'd0,
    L2P_MAPPED   = 2'd1,
    L2P_BUFFERED = 2'd2,
    L2P_LOST     = 2'd3
  } l2p_kind_e;

  typedef struct packed {
    l2p_kind_e        kind;
    logic [1:0]       reserved;
    logic [PPA_W-1:0] value;
  } l2p_t;

  // Out-of-band unit tag
  typedef enum logic [1:0] {
    OOB_DATA    = 2'd0,
    OOB_MAP     = 2'd1,
    OOB_SUMMARY = 2'd2,
    OOB_PAD     = 2'd3
  } oob_kind_e;

  typedef struct packed {
    oob_kind_e        kind;
    logic [LBA_W-1:0] lba;
  } oob_t;

  // External buffer slot
  typedef enum logic [1:0] {
    POOL_HOST = 2'd0,
    POOL_GC   = 2'd1,
    POOL_META = 2'd2
  } pool_e;

  typedef struct packed {
    pool_e                 pool;
    logic [SLOT_IDX_W-1:0] index;
  } bslot_t;

  // Flash descriptor, one beat per plane page
  typedef enum logic [2:0] {
    FOP_READ      = 3'd0,
    FOP_PROGRAM   = 3'd1,
    FOP_ERASE     = 3'd2,
    FOP_ZERO      = 3'd3,
    FOP_SLOT_READ = 3'd4
  } fop_e;

  typedef struct packed {
    fop_e                        op;
    logic [OPID_W-1:0]           id;
    logic                        last;
    logic [DIE_W-1:0]            die;
    logic [PLANE_W-1:0]          plane;
    logic [SB_W-1:0]             sb;
    logic [PAGE_W-1:0]           page;
    logic [UNITS_PER_PAGE-1:0]   unit_mask;
    logic [SEQ_W-1:0]            seq;
    bslot_t [UNITS_PER_PAGE-1:0] slot;
    oob_t [UNITS_PER_PAGE-1:0]   oob;
  } fdesc_t;

  // Flash completion beat
  typedef enum logic [1:0] {
    FCK_READ  = 2'd0,
    FCK_TAKEN = 2'd1,
    FCK_DONE  = 2'd2
  } fck_e;

  typedef struct packed {
    logic [OPID_W-1:0]         id;
    fck_e                      kind;
    logic                      last;
    logic [PLANE_W-1:0]        plane;
    logic [UNITS_PER_PAGE-1:0] fail;
    logic [SEQ_W-1:0]          seq;
    oob_t [UNITS_PER_PAGE-1:0] oob;
  } fcomp_t;

  // Host command and response
  typedef enum logic [2:0] {
    HOP_READ       = 3'd0,
    HOP_WRITE      = 3'd1,
    HOP_UNMAP      = 3'd2,
    HOP_FLUSH      = 3'd3,
    HOP_HMREAD     = 3'd4,
    HOP_EXPORT     = 3'd5,
    HOP_DEACTIVATE = 3'd6
  } hop_e;

  typedef struct packed {
    logic [MAC_W-1:0]   mac;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]   generation;
    l2p_t               l2p;
  } hmentry_t;

  typedef struct packed {
    hop_e               op;
    logic [TAG_W-1:0]   tag;
    logic [LBA_W-1:0]   lba;
    logic [LEN_W-1:0]   len;
    logic [HSLOT_W-1:0] slot;
    hmentry_t           entry;
  } hcmd_t;

  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_INVALID     = 4'd1,
    ST_MEDIA_ERROR = 4'd2,
    ST_INTEGRITY   = 4'd3,
    ST_READ_ONLY   = 4'd4,
    ST_NO_SLOT     = 4'd5,
    ST_ROTATE_KEY  = 4'd6,
    ST_UNSUPPORTED = 4'd7
  } hstat_e;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    hstat_e                 status;
    logic                   hint_valid;
    logic [SUBREGION_W-1:0] hint_subregion;
  } hrsp_t;

  // Host-held map verify, commands and fallback reasons
  typedef enum logic [2:0] {
    HFB_NONE      = 3'd0,
    HFB_TAG       = 3'd1,
    HFB_TYPE      = 3'd2,
    HFB_SUBREGION = 3'd3,
    HFB_DIRTY     = 3'd4,
    HFB_OOB       = 3'd5
  } hfb_e;

  typedef struct packed {
    logic [UID_W-1:0] uid;
    logic [LBA_W-1:0] lba;
    hmentry_t         entry;
  } hvr_req_t;

  typedef struct packed {
    logic [UID_W-1:0] uid;
    logic             pass;
    hfb_e             reason;
    logic             epoch;
  } hvr_rsp_t;

  typedef enum logic {
    HMC_EXPORT     = 1'b0,
    HMC_DEACTIVATE = 1'b1
  } hmc_op_e;

  typedef struct packed {
    hmc_op_e                op;
    logic [TAG_W-1:0]       tag;
    logic [SUBREGION_W-1:0] subregion;
  } hmc_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    hstat_e           status;
  } hmc_rsp_t;

  // Key state shown in STATUS
  typedef enum logic [1:0] {
    KEY_UNSET    = 2'd0,
    KEY_LOADED   = 2'd1,
    KEY_ROTATING = 2'd2
  } key_state_e;

  // Unit requests into the map
  typedef enum logic [1:0] {
    MREQ_LOOKUP = 2'd0,
    MREQ_WRITE  = 2'd1,
    MREQ_UNMAP  = 2'd2
  } mreq_op_e;

  typedef struct packed {
    mreq_op_e           op;
    logic [UID_W-1:0]   uid;
    logic [LBA_W-1:0]   lba;
    logic [WBI_W-1:0]   wbi;
  } mreq_t;

  typedef struct packed {
    logic [UID_W-1:0] uid;
    l2p_t             entry;
    logic             joined;
    logic             epoch;
  } mrsp_t;

  // Compare-and-swap on one L2P entry
  typedef struct packed {
    logic [LBA_W-1:0] lba;
    l2p_t             expect_entry;
    l2p_t             new_entry;
    logic [WBI_W-1:0] id;
  } cas_req_t;

  typedef struct packed {
    logic [WBI_W-1:0] id;
    logic             ok;
  } cas_rsp_t;

  // Valid-count change, or a map page count change when map_page is set
  typedef struct packed {
    logic                map_page;
    logic                dec_valid;
    logic [SB_W-1:0]     dec_sb;
    logic                inc_valid;
    logic [SB_W-1:0]     inc_sb;
    logic [AMOUNT_W-1:0] amount;
  } vdelta_t;

  // Map page writeback beat
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic                   last;
    logic                   forced;
    logic [SEG_W-1:0]       segment;
    logic [META_SLOT_W-1:0] mslot;
  } wbk_beat_t;

  typedef struct packed {
    logic [SEG_W-1:0] segment;
    ppa_t             ppa;
  } wbk_place_t;

  typedef struct packed {
    logic [SEG_W-1:0] segment;
    ppa_t             ppa;
    logic             fail;
  } wbk_done_t;

  // Map page read, from flash or from a writeback's metadata slot
  typedef struct packed {
    logic                   slot_read;
    logic [META_SLOT_W-1:0] src_mslot;
    ppa_t                   ppa;
    logic [META_SLOT_W-1:0] mslot;
  } mrd_req_t;

  typedef struct packed {
    logic [META_SLOT_W-1:0] mslot;
    logic                   fail;
  } mrd_done_t;

  // Host read issue
  typedef struct packed {
    logic [UID_W-1:0]   uid;
    ppa_t               ppa;
    logic [HSLOT_W-1:0] slot;
    logic               zero;
  } hrd_req_t;

  typedef struct packed {
    logic [UID_W-1:0] uid;
    logic             fail;
    oob_t             oob;
  } hrd_done_t;

  // Program of one plane page
  typedef struct packed {
    logic [GID_W-1:0]            gid;
    logic [STREAM_W-1:0]         stream;
    logic                        last;
    logic [DIE_W-1:0]            die;
    logic [PLANE_W-1:0]          plane;
    logic [SB_W-1:0]             sb;
    logic [PAGE_W-1:0]           page;
    logic [SEQ_W-1:0]            seq;
    bslot_t [UNITS_PER_PAGE-1:0] slot;
    oob_t [UNITS_PER_PAGE-1:0]   oob;
  } prog_req_t;

  typedef struct packed {
    logic [GID_W-1:0] gid;
    logic             done;
    logic             fail;
  } prog_evt_t;

  // Erase of one block index on every plane of one die
  typedef struct packed {
    logic [SB_W-1:0]  sb;
    logic [DIE_W-1:0] die;
  } erase_req_t;

  typedef struct packed {
    logic [SB_W-1:0]  sb;
    logic [DIE_W-1:0] die;
    logic             fail;
  } erase_done_t;

  // GC read of one plane page
  typedef struct packed {
    logic [GC_RID_W-1:0]                        rid;
    ppa_t                                       ppa;
    logic [UNITS_PER_PAGE-1:0]                  unit_mask;
    logic [UNITS_PER_PAGE-1:0][GC_SLOT_W-1:0]   gslot;
  } grd_req_t;

  typedef struct packed {
    logic [GC_RID_W-1:0]       rid;
    logic [UNITS_PER_PAGE-1:0] fail;
    oob_t [UNITS_PER_PAGE-1:0] oob;
  } grd_done_t;

  // Relocation of one live unit
  typedef struct packed {
    logic [GC_PEND_W-1:0] tag;
    logic [LBA_W-1:0]     lba;
    logic [GC_SLOT_W-1:0] gslot;
    logic                 cold;
  } reloc_req_t;

  typedef enum logic [1:0] {
    RELOC_PLACED = 2'd0,
    RELOC_TAKEN  = 2'd1,
    RELOC_DONE   = 2'd2
  } reloc_kind_e;

  typedef struct packed {
    logic [GC_PEND_W-1:0] tag;
    reloc_kind_e          kind;
    ppa_t                 ppa;
    logic                 fail;
  } reloc_evt_t;

  // Summary read into a metadata slot
  typedef struct packed {
    ppa_t                   ppa;
    logic [META_SLOT_W-1:0] mslot;
  } srd_req_t;

  typedef struct packed {
    logic [META_SLOT_W-1:0] mslot;
    logic                   fail;
  } srd_done_t;

  // Victim handed back to the allocator
  typedef struct packed {
    logic [SB_W-1:0] sb;
    logic            retire;
  } sb_release_t;

  // Configuration from the register file
  typedef struct packed {
    logic [7:0]           aging_limit;
    logic [SB_W-1:0]      gc_start;
    logic [SB_W-1:0]      gc_stop;
    logic [SB_W-1:0]      gc_low;
    logic [3:0]           gc_reserve;
    logic [ECOUNT_W-1:0]  wl_limit;
    logic [7:0]           wl_interval;
    logic [12:0]          hint_threshold;
  } cfg_t;

endpackage
