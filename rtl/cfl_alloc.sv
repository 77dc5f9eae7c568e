// Superblock allocator
module cfl_alloc
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEG_ENTRIES = 4096,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    parameter bit COLD_STREAM_EN = 1,
    localparam int POOL_COUNT_W = $clog2(SUPERBLOCKS + 1),
    localparam int RETIRE_END_W = $clog2(PAGES * DIES * PLANES * UNITS_PER_PAGE + 1),
    localparam int PAD_UNITS_W = $clog2(MAX_PLANES * UNITS_PER_PAGE + 1)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Only the GC reserve concerns the allocator
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_sweep_done,
    input  logic                    i_flash_live,
    output logic                    o_read_only,
    output logic [POOL_COUNT_W-1:0] o_free_count,
    output logic [POOL_COUNT_W-1:0] o_retired_count,

    // Write buffer
    input  logic               i_wba_valid,
    output logic               o_wba_ready,
    input  logic [  LBA_W-1:0] i_wba_lba,
    input  logic [HSLOT_W-1:0] i_wba_slot,
    output logic [    WBI_W:0] o_wb_head,
    output logic [    WBI_W:0] o_wb_tail,
    input  logic               i_padw_valid,
    output logic               o_padw_ready,
    input  logic [  WBI_W-1:0] i_padw_wbi,

    // Map
    input  logic                   i_commit_valid,
    input  logic       [WBI_W-1:0] i_commit_wbi,
    output logic                   o_acas_valid,
    input  logic                   i_acas_ready,
    output cas_req_t               o_acas,
    input  logic                   i_acas_rsp_valid,
    // A failed commit CAS frees its entry like a successful one
    /* verilator lint_off UNUSEDSIGNAL */
    input  cas_rsp_t               i_acas_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_vdelta_valid,
    output logic                   o_vdelta_ready,
    input  vdelta_t                i_vdelta,
    input  logic                   i_wbk_valid,
    output logic                   o_wbk_ready,
    input  wbk_beat_t              i_wbk,
    output logic                   o_wbk_place_valid,
    output wbk_place_t             o_wbk_place,
    output logic                   o_wbk_done_valid,
    output wbk_done_t              o_wbk_done,
    input  logic                   i_padp_valid,
    output logic                   o_padp_ready,
    // Padding covers the whole die group, so plane and unit are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppa_t                   i_padp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flash scheduler
    output logic        o_prog_valid,
    input  logic        i_prog_ready,
    output prog_req_t   o_prog,
    input  logic        i_prog_evt_valid,
    input  prog_evt_t   i_prog_evt,
    output logic        o_erase_valid,
    input  logic        i_erase_ready,
    output erase_req_t  o_erase,
    input  logic        i_erase_done_valid,
    input  erase_done_t i_erase_done,

    // Metadata out stream
    output logic                   o_mout_tvalid,
    input  logic                   i_mout_tready,
    output logic [     BEAT_W-1:0] o_mout_tdata,
    output logic                   o_mout_tlast,
    output logic [META_SLOT_W-1:0] o_mout_tdest,

    // GC
    input  logic                                         i_gc_hold_host,
    input  logic                                         i_gc_pad,
    output logic                                         o_sb_closed_valid,
    output logic        [        SB_W-1:0]               o_sb_closed_sb,
    output logic        [    ECOUNT_W-1:0]               o_sb_closed_ecount,
    output logic                                         o_sb_retire_valid,
    output logic        [        SB_W-1:0]               o_sb_retire_sb,
    output logic        [RETIRE_END_W-1:0]               o_sb_retire_end,
    output logic        [RETIRE_FAILS-1:0]               o_sb_retire_fail_valid,
    output logic        [RETIRE_FAILS-1:0][DGROUP_W-1:0] o_sb_retire_fail_group,
    output logic                                         o_vcount_valid,
    output logic        [        SB_W-1:0]               o_vcount_sb,
    output logic        [    VCOUNT_W-1:0]               o_vcount,
    input  logic                                         i_vquery_valid,
    output logic                                         o_vquery_ready,
    input  logic        [        SB_W-1:0]               i_vquery_sb,
    output logic                                         o_vanswer_valid,
    output logic        [        SB_W-1:0]               o_vanswer_sb,
    output logic        [    VCOUNT_W-1:0]               o_vanswer_count,
    output logic        [CREDIT_ADD_W-1:0]               o_credit_add,
    output logic        [CREDIT_SUB_W-1:0]               o_credit_sub,
    input  logic                                         i_reloc_valid,
    output logic                                         o_reloc_ready,
    input  reloc_req_t                                   i_reloc,
    output logic                                         o_reloc_evt_valid,
    output reloc_evt_t                                   o_reloc_evt,
    input  logic                                         i_release_valid,
    output logic                                         o_release_ready,
    input  sb_release_t                                  i_release,
    output logic                                         o_release_counted,
    input  logic                                         i_clear_count_valid,
    input  logic        [        SB_W-1:0]               i_clear_count_sb,

    // Events
    output logic                   o_evt_prog_host,
    output logic                   o_evt_prog_gc,
    output logic                   o_evt_prog_map,
    output logic                   o_evt_prog_summary,
    output logic [PAD_UNITS_W-1:0] o_evt_prog_pad_units,
    output logic                   o_evt_erase,
    output logic                   o_evt_prog_fail,
    output logic                   o_evt_erase_fail,
    output logic                   o_evt_retired
);

  localparam int STREAMS_USED = COLD_STREAM_EN ? 4 : 3;
  localparam int HOST_STREAM = 0;
  localparam int GC_STREAM = 1;
  localparam int COLD_STREAM = COLD_STREAM_EN ? 2 : GC_STREAM;
  localparam int MAP_STREAM = STREAMS_USED - 1;

  // Host write bursts that follow map misses come some hundred cycles apart
  localparam int HOST_PAD_WAIT = 512;
  localparam logic [STREAM_W-1:0] MAP_STREAM_ID = STREAM_W'(STREAMS - 1);
  localparam int TRACKERS = 4;
  localparam int TRACKER_W = $clog2(TRACKERS);
  localparam int DG_UNITS = PLANES * UNITS_PER_PAGE;
  localparam int OPEN_UNITS_W = $clog2(DG_UNITS + 1);

  if ($clog2(SUPERBLOCKS) > SB_W) begin : g_bad_superblocks
    $error("cfl_alloc: %0d superblocks do not fit the PPA superblock field", SUPERBLOCKS);
  end

  logic active;

  // Host stream feed
  logic feed_valid;
  logic feed_ready;
  logic [WBI_W-1:0] feed_wbi;
  logic [LBA_W-1:0] feed_lba;
  logic [HSLOT_W-1:0] feed_slot;
  logic feed_pad;
  logic feed_redo;
  logic pad_open_group;
  logic programmed_valid;
  logic programmed_ready;
  logic [WBI_W-1:0] programmed_wbi;
  logic answer_valid;
  logic [TRACKER_W-1:0] answer_tracker;

  // Relocations
  logic [STREAM_W-1:0] reloc_stream;
  logic reloc_take;
  ppa_t reloc_ppa;
  logic placed_valid_r;
  logic [GC_PEND_W-1:0] placed_tag_r;
  ppa_t placed_ppa_r;

  // Only the host stream takes entries and only the map stream takes map
  // pages, so parts of these per-stream signals stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAMS_USED-1:0] open_req;
  logic [STREAMS_USED-1:0] open_grant;
  logic [STREAMS_USED-1:0] unit_ready;
  ppa_t [STREAMS_USED-1:0] unit_ppa;
  logic [STREAMS_USED-1:0][TRACKER_W-1:0] unit_tracker;
  logic [STREAMS_USED-1:0][OPEN_UNITS_W-1:0] open_data_units;
  logic [STREAMS_USED-1:0] placed;
  logic [STREAMS_USED-1:0] placed_data;
  logic [STREAMS_USED-1:0] placed_forced;
  logic [STREAMS_USED-1:0] map_ready;
  logic [STREAMS_USED-1:0] map_place_valid;
  logic [STREAMS_USED-1:0][SEG_W-1:0] map_place_segment;
  logic [STREAMS_USED-1:0][META_SLOT_W-1:0] map_place_mslot;
  ppa_t [STREAMS_USED-1:0] map_place_ppa;
  logic [STREAMS_USED-1:0] map_place_forced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SB_W-1:0] open_sb;
  logic [STREAMS_USED-1:0] group_valid;
  logic [STREAMS_USED-1:0] group_discard;
  logic [STREAMS_USED-1:0][SB_W-1:0] group_sb;
  logic [STREAMS_USED-1:0][PAGE_W-1:0] group_page;
  logic [STREAMS_USED-1:0][DIE_W-1:0] group_die;
  logic [STREAMS_USED-1:0][TRACKER_W-1:0] group_tracker;
  oob_t [STREAMS_USED-1:0][DG_UNITS-1:0] group_oob;
  bslot_t [STREAMS_USED-1:0][DG_UNITS-1:0] group_slot;
  logic [STREAMS_USED-1:0][DG_UNITS-1:0][WBI_W-1:0] group_reference;
  logic [STREAMS_USED-1:0] group_pop;
  logic group_popped_discard;
  logic [STREAMS_USED-1:0] summary_valid;
  logic [STREAMS_USED-1:0] summary_ready;
  logic [STREAMS_USED-1:0][BEAT_W-1:0] summary_data;
  logic [STREAMS_USED-1:0] summary_last;
  logic [STREAMS_USED-1:0][META_SLOT_W-1:0] summary_mslot;
  logic [STREAMS_USED-1:0] summary_accepted;
  logic [STREAMS_USED-1:0] close_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] close_sb;
  logic [STREAMS_USED-1:0] close_ready;
  logic closed_ready;
  logic [STREAMS_USED-1:0] retire_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] retire_sb;
  logic [STREAMS_USED-1:0][RETIRE_END_W-1:0] retire_end;
  logic [STREAMS_USED-1:0][RETIRE_FAILS-1:0] retire_fail_valid;
  logic [STREAMS_USED-1:0][RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_fail_group;
  logic [STREAMS_USED-1:0] retire_ready;
  logic [STREAMS_USED*TRACKERS-1:0] drained;

  // Map pages
  logic mout_map_valid;
  logic mout_map_ready;
  logic [SEG_W-1:0] mout_map_segment;
  logic [META_SLOT_W-1:0] mout_map_mslot;
  logic mout_map_forced;
  logic map_valid;
  logic [SEG_W-1:0] map_segment;
  logic [META_SLOT_W-1:0] map_mslot;
  logic map_pad;
  logic map_forced;
  logic map_done_valid;
  logic [META_SLOT_W-1:0] map_done_mslot;
  ppa_t map_done_ppa;

  // Program records and follow-up
  logic record_valid;
  logic record_discard;
  logic [GID_W-1:0] record_gid;
  logic [STREAM_W-1:0] record_stream;
  logic [TRACKER_W-1:0] record_tracker;
  logic [SB_W-1:0] record_sb;
  logic [PAGE_W-1:0] record_page;
  logic [DIE_W-1:0] record_die;
  oob_kind_e [DG_UNITS-1:0] record_kind;
  logic [DG_UNITS-1:0][WBI_W-1:0] record_reference;
  logic gid_free_valid;
  logic [GID_W-1:0] gid_free;
  logic cas_owed_valid;
  logic [TRACKER_W-1:0] cas_owed_tracker;
  logic dir_owed_valid;
  logic [STREAM_W-1:0] dir_owed_stream;
  logic [TRACKER_W-1:0] dir_owed_tracker;
  logic dir_answered_valid;
  logic [STREAMS_USED-1:0] dir_answered_match;
  logic done_valid;
  logic [STREAM_W-1:0] done_stream;
  logic [TRACKER_W-1:0] done_tracker;
  logic done_summary;
  logic done_park;
  logic done_failed;
  logic [PAGE_W-1:0] done_page;
  logic [DIE_W-1:0] done_die;
  logic [DGROUP_W-1:0] done_group;
  logic replayed_valid;
  logic [STREAM_W-1:0] replayed_stream;
  logic [TRACKER_W-1:0] replayed_tracker;
  logic fail_valid;
  logic [STREAM_W-1:0] fail_stream;
  logic [TRACKER_W-1:0] fail_tracker;
  logic redo_host_valid;
  logic [WBI_W-1:0] redo_host_wbi;
  logic redo_host_last;
  logic redo_map_valid;
  logic [META_SLOT_W-1:0] redo_map_mslot;
  logic redo_map_last;

  // Pad by PPA, closing, retiring and pacing
  logic padp_valid_r;
  logic [SB_W-1:0] padp_sb_r;
  logic [PAGE_W-1:0] padp_page_r;
  logic [DIE_W-1:0] padp_die_r;
  logic retire_valid_r;
  logic [SB_W-1:0] retire_sb_r;
  logic [RETIRE_END_W-1:0] retire_end_r;
  logic [RETIRE_FAILS-1:0] retire_fail_valid_r;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_fail_group_r;
  logic hold_host_r;
  logic pad_fill_r;
  logic gc_pad_r;
  logic [CREDIT_ADD_W-1:0] credit_add_nxt;
  logic [CREDIT_SUB_W-1:0] credit_sub_nxt;
  logic [CREDIT_ADD_W-1:0] credit_add_r;
  logic [CREDIT_SUB_W-1:0] credit_sub_r;
  logic [SB_W-1:0] closing_sb;
  prog_req_t prog;
  logic [$clog2(SUPERBLOCKS)-1:0] sweep_index;

  assign o_sweep_done = active;

  cfl_alloc_wbuf #(
      .DG_UNITS (DG_UNITS),
      .TRACKER_W(TRACKER_W)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_active          (active),
      .i_wba_valid       (i_wba_valid),
      .o_wba_ready       (o_wba_ready),
      .i_wba_lba         (i_wba_lba),
      .i_wba_slot        (i_wba_slot),
      .o_wb_head         (o_wb_head),
      .o_wb_tail         (o_wb_tail),
      .i_padw_valid      (i_padw_valid),
      .o_padw_ready      (o_padw_ready),
      .i_padw_wbi        (i_padw_wbi),
      .i_commit_valid    (i_commit_valid),
      .i_commit_wbi      (i_commit_wbi),
      .o_acas_valid      (o_acas_valid),
      .i_acas_ready      (i_acas_ready),
      .o_acas            (o_acas),
      .i_answer_valid    (i_acas_rsp_valid),
      .i_answer_wbi      (i_acas_rsp.id),
      .o_feed_valid      (feed_valid),
      .i_feed_ready      (feed_ready),
      .o_feed_wbi        (feed_wbi),
      .o_feed_lba        (feed_lba),
      .o_feed_slot       (feed_slot),
      .o_feed_pad        (feed_pad),
      .o_feed_redo       (feed_redo),
      .i_feed_ppa        (unit_ppa[HOST_STREAM]),
      .i_feed_tracker    (unit_tracker[HOST_STREAM]),
      .i_open_data_units (open_data_units[HOST_STREAM]),
      .o_pad_open_group  (pad_open_group),
      .i_programmed_valid(programmed_valid),
      .o_programmed_ready(programmed_ready),
      .i_programmed_wbi  (programmed_wbi),
      .i_redo_valid      (redo_host_valid),
      .i_redo_wbi        (redo_host_wbi),
      .i_redo_last       (redo_host_last),
      .o_answer_valid    (answer_valid),
      .o_answer_tracker  (answer_tracker)
  );

  assign feed_ready   = unit_ready[HOST_STREAM];

  assign o_padp_ready = active;

  // Take the pacing hold a cycle late, which only shifts when placement pauses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      padp_valid_r <= 1'b0;
      hold_host_r  <= 1'b0;
      pad_fill_r   <= 1'b0;
      gc_pad_r     <= 1'b0;
    end else begin
      padp_valid_r <= i_padp_valid && o_padp_ready;
      hold_host_r  <= i_gc_hold_host;
      pad_fill_r   <= o_free_count > POOL_COUNT_W'(i_cfg.gc_low);
      gc_pad_r     <= i_gc_pad && active;
    end
  end

  always_ff @(posedge i_clk) begin
    padp_sb_r   <= i_padp.sb;
    padp_page_r <= i_padp.page;
    padp_die_r  <= i_padp.die;
  end

  // Send a relocation to the cold stream when it asks for one and there is
  // one, else to the GC stream
  assign reloc_stream = (COLD_STREAM_EN && i_reloc.cold) ? STREAM_W'(COLD_STREAM) :
      STREAM_W'(GC_STREAM);
  always_comb begin
    o_reloc_ready = 1'b0;
    reloc_ppa = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (reloc_stream == STREAM_W'(s)) begin
        o_reloc_ready = unit_ready[s];
        reloc_ppa = unit_ppa[s];
      end
    end
  end

  assign reloc_take = i_reloc_valid && o_reloc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_valid_r <= 1'b0;
    end else begin
      placed_valid_r <= reloc_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reloc_take) begin
      placed_tag_r <= i_reloc.tag;
      placed_ppa_r <= reloc_ppa;
    end
  end

  // Streams: host, GC, cold when present, and map. The map stream has its
  // own summary slot.
  for (genvar s = 0; s < STREAMS_USED; s++) begin : g_stream
    localparam bit IS_HOST = s == HOST_STREAM;
    localparam bit IS_MAP = s == MAP_STREAM;
    localparam int STREAM_ID = IS_MAP ? int'(MAP_STREAM_ID) : s;
    localparam int SUMMARY_MSLOT = IS_MAP ? MSLOT_MAP_SUMMARY : MSLOT_SUMMARY_BASE + s;

    logic stream_unit_valid;
    logic [WBI_W-1:0] stream_unit_reference;
    logic [LBA_W-1:0] stream_unit_lba;
    bslot_t stream_unit_slot;

    // Host entries in the host stream, relocations in the others
    always_comb begin
      if (IS_HOST) begin
        stream_unit_valid     = feed_valid;
        stream_unit_reference = feed_wbi;
        stream_unit_lba       = feed_lba;
        stream_unit_slot      = '{pool: POOL_HOST, index: feed_slot};
      end else begin
        stream_unit_valid     = !IS_MAP && i_reloc_valid && (reloc_stream == STREAM_W'(s));
        stream_unit_reference = i_reloc.tag;
        stream_unit_lba       = i_reloc.lba;
        stream_unit_slot      = '{pool: POOL_GC, index: SLOT_IDX_W'(i_reloc.gslot)};
      end
    end

    cfl_alloc_stream #(
        .STREAM        (STREAM_ID),
        .SUMMARY_MSLOT (SUMMARY_MSLOT),
        .DIES          (DIES),
        .PLANES        (PLANES),
        .PAGES         (PAGES),
        .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
        .TRACKERS      (TRACKERS),
        .PAD_WAIT      (IS_HOST ? HOST_PAD_WAIT : 0)
    ) u_stream (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_active              (active),
        .o_open_req            (open_req[s]),
        .i_open_grant          (open_grant[s]),
        .i_open_sb             (open_sb),
        .i_unit_valid          (stream_unit_valid),
        .o_unit_ready          (unit_ready[s]),
        .i_unit_reference      (stream_unit_reference),
        .i_unit_lba            (stream_unit_lba),
        .i_unit_slot           (stream_unit_slot),
        .i_unit_pad            (IS_HOST && feed_pad),
        .i_unit_hold           (IS_HOST && hold_host_r && !feed_redo),
        .i_unit_pad_fill       (IS_HOST && pad_fill_r),
        .i_unit_redo           (IS_HOST && feed_redo),
        .o_unit_ppa            (unit_ppa[s]),
        .o_unit_tracker        (unit_tracker[s]),
        .o_open_data_units     (open_data_units[s]),
        .o_placed              (placed[s]),
        .o_placed_data         (placed_data[s]),
        .i_map_valid           (IS_MAP && map_valid),
        .o_map_ready           (map_ready[s]),
        .i_map_segment         (map_segment),
        .i_map_mslot           (map_mslot),
        .i_map_pad             (IS_MAP && map_pad),
        .i_map_forced          (map_forced),
        .o_placed_forced       (placed_forced[s]),
        .o_map_place_valid     (map_place_valid[s]),
        .o_map_place_segment   (map_place_segment[s]),
        .o_map_place_mslot     (map_place_mslot[s]),
        .o_map_place_ppa       (map_place_ppa[s]),
        .o_map_place_forced    (map_place_forced[s]),
        .i_pad_open_group      (IS_HOST ? pad_open_group : (!IS_MAP && gc_pad_r)),
        .i_pad_valid           (padp_valid_r),
        .i_pad_sb              (padp_sb_r),
        .i_pad_page            (padp_page_r),
        .i_pad_die             (padp_die_r),
        .o_group_valid         (group_valid[s]),
        .o_group_sb            (group_sb[s]),
        .o_group_page          (group_page[s]),
        .o_group_die           (group_die[s]),
        .o_group_tracker       (group_tracker[s]),
        .o_group_oob           (group_oob[s]),
        .o_group_slot          (group_slot[s]),
        .o_group_reference     (group_reference[s]),
        .o_group_discard       (group_discard[s]),
        .i_group_pop           (group_pop[s]),
        .i_group_issue         (!group_popped_discard),
        .o_summary_valid       (summary_valid[s]),
        .i_summary_ready       (summary_ready[s]),
        .o_summary_data        (summary_data[s]),
        .o_summary_last        (summary_last[s]),
        .o_summary_mslot       (summary_mslot[s]),
        .i_summary_accepted    (summary_accepted[s]),
        .i_done_valid          (done_valid && (done_stream == STREAM_W'(s))),
        .i_done_tracker        (done_tracker),
        .i_done_summary        (done_summary),
        .i_done_park           (done_park),
        .i_done_failed         (done_failed),
        .i_done_group          (done_group),
        .i_replayed_valid      (replayed_valid && (replayed_stream == STREAM_W'(s))),
        .i_replayed_tracker    (replayed_tracker),
        .i_cas_owed_valid      (IS_HOST && cas_owed_valid),
        .i_cas_owed_tracker    (cas_owed_tracker),
        .i_cas_answered_valid  (IS_HOST && answer_valid),
        .i_cas_answered_tracker(answer_tracker),
        .i_dir_owed_valid      (dir_owed_valid && (dir_owed_stream == STREAM_W'(s))),
        .i_dir_owed_tracker    (dir_owed_tracker),
        .i_dir_answered_valid  (dir_answered_valid),
        .i_dir_answered_sb     (i_vdelta.inc_sb),
        .o_dir_answered_match  (dir_answered_match[s]),
        .i_fail_valid          (fail_valid && (fail_stream == STREAM_W'(s))),
        .i_fail_tracker        (fail_tracker),
        .o_drained             (drained[s*TRACKERS+:TRACKERS]),
        .o_close_valid         (close_valid[s]),
        .o_close_sb            (close_sb[s]),
        .i_close_ready         (close_ready[s]),
        .o_retire_valid        (retire_valid[s]),
        .o_retire_sb           (retire_sb[s]),
        .o_retire_end          (retire_end[s]),
        .o_retire_fail_valid   (retire_fail_valid[s]),
        .o_retire_fail_group   (retire_fail_group[s]),
        .i_retire_ready        (retire_ready[s])
    );
  end

  // Count placed units for pacing. Relocated data and the units of forced
  // map pages remove credit, and every other unit adds it.
  always_comb begin
    logic [CREDIT_ADD_W-1:0] add;
    logic [CREDIT_SUB_W-1:0] sub;
    add = '0;
    sub = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if ((s != HOST_STREAM && placed_data[s]) || placed_forced[s]) begin
        sub = sub + 1'b1;
      end else if (placed[s]) begin
        add = add + 1'b1;
      end
    end
    credit_add_nxt = add;
    credit_sub_nxt = sub;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_add_r <= '0;
      credit_sub_r <= '0;
    end else begin
      credit_add_r <= credit_add_nxt;
      credit_sub_r <= credit_sub_nxt;
    end
  end

  assign o_credit_add = credit_add_r;
  assign o_credit_sub = credit_sub_r;

  // Count each map page's directory update as its commit, so that a superblock
  // closes or retires only once the directory points into it
  assign dir_answered_valid = i_vdelta_valid && o_vdelta_ready && i_vdelta.map_page &&
      i_vdelta.inc_valid;

  // Report closed superblocks one at a time, with the erase count read on the way
  always_comb begin
    close_ready = '0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (close_valid[s]) begin
        close_ready = '0;
        close_ready[s] = closed_ready;
      end
    end
  end

  always_comb begin
    closing_sb = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (close_ready[s]) begin
        closing_sb = close_sb[s];
      end
    end
  end

  // Report superblocks to retire one at a time
  always_comb begin
    retire_ready = '0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (retire_valid[s]) begin
        retire_ready = '0;
        retire_ready[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= |retire_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (retire_ready[s]) begin
        retire_sb_r <= retire_sb[s];
        retire_end_r <= retire_end[s];
        retire_fail_valid_r <= retire_fail_valid[s];
        retire_fail_group_r <= retire_fail_group[s];
      end
    end
  end

  assign o_sb_retire_valid = retire_valid_r;
  assign o_sb_retire_sb = retire_sb_r;
  assign o_sb_retire_end = retire_end_r;
  assign o_sb_retire_fail_valid = retire_fail_valid_r;
  assign o_sb_retire_fail_group = retire_fail_group_r;

  // Number die groups within the superblock
  assign done_group = DGROUP_W'(int'(done_page) * DIES + int'(done_die));

  // Map pages leave on the metadata stream before they are placed
  cfl_alloc_mout #(
      .STREAMS_USED(STREAMS_USED),
      .SEG_ENTRIES (SEG_ENTRIES)
  ) u_mout (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_active          (active),
      .i_wbk_valid       (i_wbk_valid),
      .o_wbk_ready       (o_wbk_ready),
      .i_wbk             (i_wbk),
      .i_summary_valid   (summary_valid),
      .o_summary_ready   (summary_ready),
      .i_summary_data    (summary_data),
      .i_summary_last    (summary_last),
      .i_summary_mslot   (summary_mslot),
      .o_summary_accepted(summary_accepted),
      .o_mout_tvalid     (o_mout_tvalid),
      .i_mout_tready     (i_mout_tready),
      .o_mout_tdata      (o_mout_tdata),
      .o_mout_tlast      (o_mout_tlast),
      .o_mout_tdest      (o_mout_tdest),
      .o_map_valid       (mout_map_valid),
      .i_map_ready       (mout_map_ready),
      .o_map_segment     (mout_map_segment),
      .o_map_mslot       (mout_map_mslot),
      .o_map_forced      (mout_map_forced)
  );

  // Map pages placed again after a failed program go ahead of new ones
  cfl_alloc_mpage u_mpage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_new_valid      (mout_map_valid),
      .o_new_ready      (mout_map_ready),
      .i_new_segment    (mout_map_segment),
      .i_new_mslot      (mout_map_mslot),
      .i_new_forced     (mout_map_forced),
      .i_redo_valid     (redo_map_valid),
      .i_redo_mslot     (redo_map_mslot),
      .i_redo_last      (redo_map_last),
      .o_map_valid      (map_valid),
      .i_map_ready      (map_ready[MAP_STREAM]),
      .o_map_segment    (map_segment),
      .o_map_mslot      (map_mslot),
      .o_map_pad        (map_pad),
      .o_map_forced     (map_forced),
      .i_place_valid    (map_place_valid[MAP_STREAM]),
      .i_place_segment  (map_place_segment[MAP_STREAM]),
      .i_place_mslot    (map_place_mslot[MAP_STREAM]),
      .i_place_forced   (map_place_forced[MAP_STREAM]),
      .i_place_ppa      (map_place_ppa[MAP_STREAM]),
      .i_done_valid     (map_done_valid),
      .i_done_mslot     (map_done_mslot),
      .i_done_ppa       (map_done_ppa),
      .o_wbk_place_valid(o_wbk_place_valid),
      .o_wbk_place      (o_wbk_place),
      .o_wbk_done_valid (o_wbk_done_valid),
      .o_wbk_done       (o_wbk_done)
  );

  // Number the map stream 3 on its programs, with or without the cold stream
  always_comb begin
    o_prog = prog;
    if (prog.stream == STREAM_W'(MAP_STREAM)) begin
      o_prog.stream = MAP_STREAM_ID;
    end
  end

  // Program issue
  cfl_alloc_prog #(
      .STREAMS_USED(STREAMS_USED),
      .PLANES      (PLANES),
      .TRACKER_W   (TRACKER_W)
  ) u_prog (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_active          (active && i_flash_live),
      .i_group_valid     (group_valid),
      .i_group_discard   (group_discard),
      .i_group_sb        (group_sb),
      .i_group_page      (group_page),
      .i_group_die       (group_die),
      .i_group_tracker   (group_tracker),
      .i_group_oob       (group_oob),
      .i_group_slot      (group_slot),
      .i_group_reference (group_reference),
      .o_group_pop       (group_pop),
      .o_group_discard   (group_popped_discard),
      .o_prog_valid      (o_prog_valid),
      .i_prog_ready      (i_prog_ready),
      .o_prog            (prog),
      .o_record_valid    (record_valid),
      .o_record_discard  (record_discard),
      .o_record_gid      (record_gid),
      .o_record_stream   (record_stream),
      .o_record_tracker  (record_tracker),
      .o_record_sb       (record_sb),
      .o_record_page     (record_page),
      .o_record_die      (record_die),
      .o_record_kind     (record_kind),
      .o_record_reference(record_reference),
      .i_gid_free_valid  (gid_free_valid),
      .i_gid_free        (gid_free)
  );

  // Program completion and failure recovery
  cfl_alloc_done #(
      .STREAMS_USED  (STREAMS_USED),
      .PLANES        (PLANES),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .TRACKERS      (TRACKERS)
  ) u_done (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_record_valid      (record_valid),
      .i_record_discard    (record_discard),
      .i_record_gid        (record_gid),
      .i_record_stream     (record_stream),
      .i_record_tracker    (record_tracker),
      .i_record_sb         (record_sb),
      .i_record_page       (record_page),
      .i_record_die        (record_die),
      .i_record_kind       (record_kind),
      .i_record_reference  (record_reference),
      .o_gid_free_valid    (gid_free_valid),
      .o_gid_free          (gid_free),
      .i_prog_evt_valid    (i_prog_evt_valid),
      .i_prog_evt          (i_prog_evt),
      .o_fail_valid        (fail_valid),
      .o_fail_stream       (fail_stream),
      .o_fail_tracker      (fail_tracker),
      .i_drained           (drained),
      .o_host_valid        (programmed_valid),
      .i_host_ready        (programmed_ready),
      .o_host_wbi          (programmed_wbi),
      .o_cas_owed_valid    (cas_owed_valid),
      .o_cas_owed_tracker  (cas_owed_tracker),
      .o_dir_owed_valid    (dir_owed_valid),
      .o_dir_owed_stream   (dir_owed_stream),
      .o_dir_owed_tracker  (dir_owed_tracker),
      .o_done_valid        (done_valid),
      .o_done_stream       (done_stream),
      .o_done_tracker      (done_tracker),
      .o_done_summary      (done_summary),
      .o_done_park         (done_park),
      .o_done_failed       (done_failed),
      .o_done_page         (done_page),
      .o_done_die          (done_die),
      .o_replayed_valid    (replayed_valid),
      .o_replayed_stream   (replayed_stream),
      .o_replayed_tracker  (replayed_tracker),
      .o_map_done_valid    (map_done_valid),
      .o_map_done_mslot    (map_done_mslot),
      .o_map_done_ppa      (map_done_ppa),
      .o_redo_host_valid   (redo_host_valid),
      .o_redo_host_wbi     (redo_host_wbi),
      .o_redo_host_last    (redo_host_last),
      .o_redo_map_valid    (redo_map_valid),
      .o_redo_map_mslot    (redo_map_mslot),
      .o_redo_map_last     (redo_map_last),
      .i_placed_valid      (placed_valid_r),
      .i_placed_tag        (placed_tag_r),
      .i_placed_ppa        (placed_ppa_r),
      .o_reloc_evt_valid   (o_reloc_evt_valid),
      .o_reloc_evt         (o_reloc_evt),
      .o_evt_prog_host     (o_evt_prog_host),
      .o_evt_prog_gc       (o_evt_prog_gc),
      .o_evt_prog_map      (o_evt_prog_map),
      .o_evt_prog_summary  (o_evt_prog_summary),
      .o_evt_prog_pad_units(o_evt_prog_pad_units),
      .o_evt_prog_fail     (o_evt_prog_fail)
  );

  // Pool, erases and counts
  cfl_alloc_sb #(
      .STREAMS_USED  (STREAMS_USED),
      .RESERVE_W     ($bits(i_cfg.gc_reserve)),
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .USER_LBAS     (USER_LBAS),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_sb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_gc_reserve      (i_cfg.gc_reserve),
      .i_flash_live      (i_flash_live),
      .o_sweep_done      (active),
      .o_read_only       (o_read_only),
      .o_free_count      (o_free_count),
      .o_retired_count   (o_retired_count),
      .i_open_req        (open_req),
      .o_open_grant      (open_grant),
      .o_open_sb         (open_sb),
      .i_release_valid   (i_release_valid),
      .o_release_ready   (o_release_ready),
      .i_release         (i_release),
      .i_closed_valid    (|close_ready),
      .o_closed_ready    (closed_ready),
      .i_closed_sb       (closing_sb),
      .o_sb_closed_valid (o_sb_closed_valid),
      .o_sb_closed_sb    (o_sb_closed_sb),
      .o_sb_closed_ecount(o_sb_closed_ecount),
      .o_sweep_index     (sweep_index),
      .o_erase_valid     (o_erase_valid),
      .i_erase_ready     (i_erase_ready),
      .o_erase           (o_erase),
      .i_erase_done_valid(i_erase_done_valid),
      .i_erase_done      (i_erase_done),
      .o_evt_erase       (o_evt_erase),
      .o_evt_erase_fail  (o_evt_erase_fail),
      .o_evt_retired     (o_evt_retired)
  );

  // Valid counts
  cfl_alloc_count #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep        (!active),
      .i_sweep_index  (sweep_index),
      .i_vdelta_valid (i_vdelta_valid),
      .o_vdelta_ready (o_vdelta_ready),
      .i_vdelta       (i_vdelta),
      .i_clear_valid  (i_clear_count_valid),
      .i_clear_sb     (i_clear_count_sb),
      .o_vcount_valid (o_vcount_valid),
      .o_vcount_sb    (o_vcount_sb),
      .o_vcount       (o_vcount),
      .i_vquery_valid (i_vquery_valid),
      .o_vquery_ready (o_vquery_ready),
      .i_vquery_sb    (i_vquery_sb),
      .o_vanswer_valid(o_vanswer_valid),
      .o_vanswer_sb   (o_vanswer_sb),
      .o_vanswer_count(o_vanswer_count),
      .i_release_take (i_release_valid && o_release_ready),
      .i_release_sb   (i_release.sb)
  );

  // Report a release once the free count shows it. The pool applies a
  // release that it holds before it is ready for the next one, and its free
  // count follows a cycle after that.
  logic release_pending_r;
  logic release_counted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_pending_r <= 1'b0;
      release_counted_r <= 1'b0;
    end else begin
      release_counted_r <= release_pending_r && o_release_ready;
      if (i_release_valid && o_release_ready) begin
        release_pending_r <= 1'b1;
      end else if (o_release_ready) begin
        release_pending_r <= 1'b0;
      end
    end
  end

  assign o_release_counted = release_counted_r;

`ifndef SYNTHESIS
  a_dir_update_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dir_answered_valid |-> $countones(
      dir_answered_match
  ) == 1)
  else
    $error(
        "cfl_alloc: directory update into superblock %0d, which no stream holds open",
        i_vdelta.inc_sb
    );

  localparam int RELOC_TAGS = 2 ** GC_PEND_W;
  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_PLACED,
    TAG_TAKEN
  } tag_state_e;

  tag_state_e tag_state_r[RELOC_TAGS];

  // Follow each relocation tag through placed, taken and done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < RELOC_TAGS; t++) begin
        tag_state_r[t] <= TAG_FREE;
      end
    end else if (o_reloc_evt_valid) begin
      case (o_reloc_evt.kind)
        RELOC_PLACED: tag_state_r[o_reloc_evt.tag] <= TAG_PLACED;
        RELOC_TAKEN: tag_state_r[o_reloc_evt.tag] <= TAG_TAKEN;
        default: tag_state_r[o_reloc_evt.tag] <= TAG_FREE;
      endcase
    end
  end

  a_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(map_place_valid))
  else $error("cfl_alloc: map page placed in two streams");

  // Relocations
  a_reloc_placed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reloc_evt_valid && o_reloc_evt.kind == RELOC_PLACED |-> tag_state_r[o_reloc_evt.tag] == TAG_FREE)
  else $error("cfl_alloc: relocation tag %0d placed twice", o_reloc_evt.tag);

  a_reloc_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reloc_evt_valid && o_reloc_evt.kind == RELOC_TAKEN |-> tag_state_r[o_reloc_evt.tag] == TAG_PLACED)
  else $error("cfl_alloc: relocation tag %0d taken without a placement", o_reloc_evt.tag);

  a_reloc_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reloc_evt_valid && o_reloc_evt.kind == RELOC_DONE |-> tag_state_r[o_reloc_evt.tag] == TAG_TAKEN)
  else $error("cfl_alloc: relocation tag %0d done before it was taken", o_reloc_evt.tag);

  a_reloc_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reloc_evt_valid |-> o_reloc_evt.kind != 2'd3)
  else $error("cfl_alloc: relocation event of no kind");

  a_reloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reloc_valid && !o_reloc_ready |=> i_reloc_valid && $stable(
      i_reloc
  ))
  else $error("cfl_alloc: relocation request changed before it was taken");

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && !o_release_ready |=> i_release_valid && $stable(
      i_release
  ))
  else $error("cfl_alloc: release changed before it was taken");

  // Pacing counts
  int forced_placed_r;
  int units_placed_r;

  always_ff @(posedge i_clk) begin
    forced_placed_r <= $countones(placed_forced);
    units_placed_r  <= $countones(placed);
  end

  a_credit_every_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(o_credit_add) + int'(o_credit_sub) == units_placed_r)
  else $error("cfl_alloc: placed units and pacing credit disagree");

  a_credit_sub_relocations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(o_credit_sub) == int'(placed_valid_r) + forced_placed_r)
  else $error("cfl_alloc: relocation credit does not match the relocations placed");

  a_forced_in_map_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (placed_forced & ~(STREAMS_USED'(1) << MAP_STREAM)) == '0)
  else $error("cfl_alloc: forced map page placed outside the map stream");
`endif

endmodule
