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
    output logic                   o_prog_valid,
    input  logic                   i_prog_ready,
    output prog_req_t              o_prog,
    input  logic        [DIES-1:0] i_prog_credit,
    input  logic                   i_prog_evt_valid,
    input  prog_evt_t              i_prog_evt,
    output logic                   o_erase_valid,
    input  logic                   i_erase_ready,
    output erase_req_t             o_erase,
    input  logic                   i_erase_done_valid,
    input  erase_done_t            i_erase_done,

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
  ppa_t feed_ppa;
  logic [TRACKER_W-1:0] feed_tracker;
  logic [OPEN_UNITS_W-1:0] open_data_units;

  // Relocations placed
  logic placed_valid;
  logic [GC_PEND_W-1:0] placed_tag;
  ppa_t placed_ppa;

  // Streams
  logic [STREAMS_USED-1:0] open_req;
  logic [STREAMS_USED-1:0] open_grant;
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
  logic closed_valid;
  logic [SB_W-1:0] closed_sb;
  logic closed_ready;
  logic [STREAMS_USED*TRACKERS-1:0] drained;

  // Map pages
  logic mout_map_valid;
  logic mout_map_ready;
  logic [SEG_W-1:0] mout_map_segment;
  logic [META_SLOT_W-1:0] mout_map_mslot;
  logic mout_map_forced;
  logic map_valid;
  logic map_ready;
  logic [SEG_W-1:0] map_segment;
  logic [META_SLOT_W-1:0] map_mslot;
  logic map_pad;
  logic map_forced;
  logic map_place_valid;
  logic [SEG_W-1:0] map_place_segment;
  logic [META_SLOT_W-1:0] map_place_mslot;
  ppa_t map_place_ppa;
  logic map_place_forced;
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
  logic done_valid;
  logic [STREAM_W-1:0] done_stream;
  logic [TRACKER_W-1:0] done_tracker;
  logic done_summary;
  logic done_park;
  logic done_failed;
  logic [PAGE_W-1:0] done_page;
  logic [DIE_W-1:0] done_die;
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
      .i_feed_ppa        (feed_ppa),
      .i_feed_tracker    (feed_tracker),
      .i_open_data_units (open_data_units),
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

  assign o_padp_ready = active;

  // Streams and their hand-offs
  cfl_alloc_place #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .COLD_STREAM_EN(COLD_STREAM_EN),
      .TRACKERS      (TRACKERS)
  ) u_place (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_active              (active),
      .i_gc_hold_host        (i_gc_hold_host),
      .i_gc_pad              (i_gc_pad),
      .i_pad_fill            (o_free_count > POOL_COUNT_W'(i_cfg.gc_low)),
      .i_padp_valid          (i_padp_valid),
      .i_padp                (i_padp),
      .i_feed_valid          (feed_valid),
      .o_feed_ready          (feed_ready),
      .i_feed_wbi            (feed_wbi),
      .i_feed_lba            (feed_lba),
      .i_feed_slot           (feed_slot),
      .i_feed_pad            (feed_pad),
      .i_feed_redo           (feed_redo),
      .o_feed_ppa            (feed_ppa),
      .o_feed_tracker        (feed_tracker),
      .o_open_data_units     (open_data_units),
      .i_pad_open_group      (pad_open_group),
      .i_reloc_valid         (i_reloc_valid),
      .o_reloc_ready         (o_reloc_ready),
      .i_reloc               (i_reloc),
      .o_placed_valid        (placed_valid),
      .o_placed_tag          (placed_tag),
      .o_placed_ppa          (placed_ppa),
      .o_open_req            (open_req),
      .i_open_grant          (open_grant),
      .i_open_sb             (open_sb),
      .i_map_valid           (map_valid),
      .o_map_ready           (map_ready),
      .i_map_segment         (map_segment),
      .i_map_mslot           (map_mslot),
      .i_map_pad             (map_pad),
      .i_map_forced          (map_forced),
      .o_map_place_valid     (map_place_valid),
      .o_map_place_segment   (map_place_segment),
      .o_map_place_mslot     (map_place_mslot),
      .o_map_place_ppa       (map_place_ppa),
      .o_map_place_forced    (map_place_forced),
      .o_group_valid         (group_valid),
      .o_group_discard       (group_discard),
      .o_group_sb            (group_sb),
      .o_group_page          (group_page),
      .o_group_die           (group_die),
      .o_group_tracker       (group_tracker),
      .o_group_oob           (group_oob),
      .o_group_slot          (group_slot),
      .o_group_reference     (group_reference),
      .i_group_pop           (group_pop),
      .i_group_popped_discard(group_popped_discard),
      .o_summary_valid       (summary_valid),
      .i_summary_ready       (summary_ready),
      .o_summary_data        (summary_data),
      .o_summary_last        (summary_last),
      .o_summary_mslot       (summary_mslot),
      .i_summary_accepted    (summary_accepted),
      .i_done_valid          (done_valid),
      .i_done_stream         (done_stream),
      .i_done_tracker        (done_tracker),
      .i_done_summary        (done_summary),
      .i_done_park           (done_park),
      .i_done_failed         (done_failed),
      .i_done_page           (done_page),
      .i_done_die            (done_die),
      .i_replayed_valid      (replayed_valid),
      .i_replayed_stream     (replayed_stream),
      .i_replayed_tracker    (replayed_tracker),
      .i_cas_owed_valid      (cas_owed_valid),
      .i_cas_owed_tracker    (cas_owed_tracker),
      .i_cas_answered_valid  (answer_valid),
      .i_cas_answered_tracker(answer_tracker),
      .i_dir_owed_valid      (dir_owed_valid),
      .i_dir_owed_stream     (dir_owed_stream),
      .i_dir_owed_tracker    (dir_owed_tracker),
      .i_vdelta_take         (i_vdelta_valid && o_vdelta_ready),
      .i_vdelta              (i_vdelta),
      .i_fail_valid          (fail_valid),
      .i_fail_stream         (fail_stream),
      .i_fail_tracker        (fail_tracker),
      .o_drained             (drained),
      .o_closed_valid        (closed_valid),
      .o_closed_sb           (closed_sb),
      .i_closed_ready        (closed_ready),
      .o_sb_retire_valid     (o_sb_retire_valid),
      .o_sb_retire_sb        (o_sb_retire_sb),
      .o_sb_retire_end       (o_sb_retire_end),
      .o_sb_retire_fail_valid(o_sb_retire_fail_valid),
      .o_sb_retire_fail_group(o_sb_retire_fail_group),
      .o_credit_add          (o_credit_add),
      .o_credit_sub          (o_credit_sub)
  );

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
      .i_map_ready      (map_ready),
      .o_map_segment    (map_segment),
      .o_map_mslot      (map_mslot),
      .o_map_pad        (map_pad),
      .o_map_forced     (map_forced),
      .i_place_valid    (map_place_valid),
      .i_place_segment  (map_place_segment),
      .i_place_mslot    (map_place_mslot),
      .i_place_forced   (map_place_forced),
      .i_place_ppa      (map_place_ppa),
      .i_done_valid     (map_done_valid),
      .i_done_mslot     (map_done_mslot),
      .i_done_ppa       (map_done_ppa),
      .o_wbk_place_valid(o_wbk_place_valid),
      .o_wbk_place      (o_wbk_place),
      .o_wbk_done_valid (o_wbk_done_valid),
      .o_wbk_done       (o_wbk_done)
  );

  // Program issue
  cfl_alloc_prog #(
      .STREAMS_USED(STREAMS_USED),
      .DIES        (DIES),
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
      .o_prog            (o_prog),
      .i_prog_credit     (i_prog_credit),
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
      .i_placed_valid      (placed_valid),
      .i_placed_tag        (placed_tag),
      .i_placed_ppa        (placed_ppa),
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
      .o_release_counted (o_release_counted),
      .i_closed_valid    (closed_valid),
      .o_closed_ready    (closed_ready),
      .i_closed_sb       (closed_sb),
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sweep         (!active),
      .i_sweep_index   (sweep_index),
      .i_vdelta_valid  (i_vdelta_valid),
      .o_vdelta_ready  (o_vdelta_ready),
      .i_vdelta        (i_vdelta),
      .i_clear_valid   (i_clear_count_valid),
      .i_clear_sb      (i_clear_count_sb),
      .o_vcount_valid  (o_vcount_valid),
      .o_vcount_sb     (o_vcount_sb),
      .o_vcount        (o_vcount),
      .i_vquery_valid  (i_vquery_valid),
      .o_vquery_ready  (o_vquery_ready),
      .i_vquery_sb     (i_vquery_sb),
      .o_vanswer_valid (o_vanswer_valid),
      .o_vanswer_sb    (o_vanswer_sb),
      .o_vanswer_count (o_vanswer_count),
      .i_release_take  (i_release_valid && o_release_ready),
      .i_release_sb    (i_release.sb),
      .i_release_retire(i_release.retire)
  );


`ifndef SYNTHESIS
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

  // Relocations
  a_reloc_placed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_evt_valid &&
      o_reloc_evt.kind == RELOC_PLACED |-> tag_state_r[o_reloc_evt.tag] == TAG_FREE)
  else $error("cfl_alloc: relocation tag %0d placed twice", o_reloc_evt.tag);

  a_reloc_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_evt_valid &&
      o_reloc_evt.kind == RELOC_TAKEN |-> tag_state_r[o_reloc_evt.tag] == TAG_PLACED)
  else $error("cfl_alloc: relocation tag %0d taken without a placement", o_reloc_evt.tag);

  a_reloc_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_evt_valid &&
      o_reloc_evt.kind == RELOC_DONE |-> tag_state_r[o_reloc_evt.tag] == TAG_TAKEN)
  else $error("cfl_alloc: relocation tag %0d done before it was taken", o_reloc_evt.tag);

  a_reloc_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_evt_valid |-> o_reloc_evt.kind != 2'd3)
  else $error("cfl_alloc: relocation event of no kind");

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_valid && !o_release_ready |=> i_release_valid && $stable(
      i_release
  ))
  else $error("cfl_alloc: release changed before it was taken");

`endif

endmodule
