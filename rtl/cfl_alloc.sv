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
    // Every unit takes the whole parameter set
    /* verilator lint_off UNUSEDPARAM */
    parameter bit HOST_MAP_EN = 1,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit COLD_STREAM_EN = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Only the GC reserve concerns the allocator
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_sweep_done,
    input  logic        i_flash_live,
    output logic        o_read_only,
    output logic [10:0] o_free_count,
    output logic [10:0] o_retired_count,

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
    output logic [          127:0] o_mout_tdata,
    output logic                   o_mout_tlast,
    output logic [META_SLOT_W-1:0] o_mout_tdest,

    // GC
    input  logic                i_gc_hold_host,
    output logic                o_sb_closed_valid,
    output logic [    SB_W-1:0] o_sb_closed_sb,
    output logic                o_vcount_valid,
    output logic [    SB_W-1:0] o_vcount_sb,
    output logic [VCOUNT_W-1:0] o_vcount,

    // Events
    output logic       o_evt_prog_host,
    output logic       o_evt_prog_map,
    output logic       o_evt_prog_summary,
    output logic [4:0] o_evt_prog_pad_units,
    output logic       o_evt_erase,
    output logic       o_evt_prog_fail,
    output logic       o_evt_erase_fail,
    output logic       o_evt_retired
);

  localparam int STREAMS_USED = COLD_STREAM_EN ? 3 : 2;
  localparam int HOST_STREAM = 0;
  localparam int GC_STREAM = 1;
  localparam int TRACKERS = 4;
  localparam int TRACKER_W = $clog2(TRACKERS);
  localparam int DG_UNITS = PLANES * UNITS_PER_PAGE;
  localparam int MSLOTS = 2 ** META_SLOT_W;

  logic active;

  // Host stream feed
  logic feed_valid;
  logic feed_ready;
  logic [WBI_W-1:0] feed_wbi;
  logic [LBA_W-1:0] feed_lba;
  logic [HSLOT_W-1:0] feed_slot;
  logic feed_pad;
  logic pad_open_group;
  logic programmed_valid;
  logic programmed_ready;
  logic [WBI_W-1:0] programmed_wbi;
  logic answer_valid;
  logic [TRACKER_W-1:0] answer_tracker;

  // Only the host stream takes entries and only the GC stream takes map
  // pages, so parts of these per-stream signals stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAMS_USED-1:0] open_req;
  logic [STREAMS_USED-1:0] open_grant;
  logic [STREAMS_USED-1:0] unit_ready;
  ppa_t [STREAMS_USED-1:0] unit_ppa;
  logic [STREAMS_USED-1:0][TRACKER_W-1:0] unit_tracker;
  logic [STREAMS_USED-1:0][4:0] open_data_units;
  logic [STREAMS_USED-1:0] map_ready;
  logic [STREAMS_USED-1:0] map_place_valid;
  logic [STREAMS_USED-1:0][SEG_W-1:0] map_place_segment;
  logic [STREAMS_USED-1:0][META_SLOT_W-1:0] map_place_mslot;
  ppa_t [STREAMS_USED-1:0] map_place_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SB_W-1:0] open_sb;
  logic [STREAMS_USED-1:0] group_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] group_sb;
  logic [STREAMS_USED-1:0][PAGE_W-1:0] group_page;
  logic [STREAMS_USED-1:0][DIE_W-1:0] group_die;
  logic [STREAMS_USED-1:0][TRACKER_W-1:0] group_tracker;
  oob_t [STREAMS_USED-1:0][DG_UNITS-1:0] group_oob;
  bslot_t [STREAMS_USED-1:0][DG_UNITS-1:0] group_slot;
  logic [STREAMS_USED-1:0][DG_UNITS-1:0][WBI_W-1:0] group_reference;
  logic [STREAMS_USED-1:0] group_pop;
  logic [STREAMS_USED-1:0] summary_valid;
  logic [STREAMS_USED-1:0] summary_ready;
  logic [STREAMS_USED-1:0][BEAT_W-1:0] summary_data;
  logic [STREAMS_USED-1:0] summary_last;
  logic [STREAMS_USED-1:0] summary_accepted;
  logic [STREAMS_USED-1:0] close_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] close_sb;
  logic [STREAMS_USED-1:0] close_ready;

  // Map pages
  logic map_valid;
  logic [SEG_W-1:0] map_segment;
  logic [META_SLOT_W-1:0] map_mslot;
  logic [SEG_W-1:0] mslot_segment_r[MSLOTS];
  logic map_done_valid;
  logic [META_SLOT_W-1:0] map_done_mslot;
  ppa_t map_done_ppa;
  logic map_done_fail;
  logic wbk_done_valid_r;
  wbk_done_t wbk_done_r;

  // Program follow-up
  logic cas_owed_valid;
  logic [TRACKER_W-1:0] cas_owed_tracker;
  logic done_valid;
  logic [STREAM_W-1:0] done_stream;
  logic [TRACKER_W-1:0] done_tracker;
  logic done_summary;

  // Pad by PPA and closing
  logic padp_valid_r;
  logic [SB_W-1:0] padp_sb_r;
  logic [PAGE_W-1:0] padp_page_r;
  logic [DIE_W-1:0] padp_die_r;
  logic closed_valid_r;
  logic [SB_W-1:0] closed_sb_r;
  logic hold_host_r;

  // No unit returns superblocks to the pool yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic release_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_sweep_done = active;

  cfl_alloc_wbuf #(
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
      .i_feed_ppa        (unit_ppa[HOST_STREAM]),
      .i_feed_tracker    (unit_tracker[HOST_STREAM]),
      .i_open_data_units (open_data_units[HOST_STREAM]),
      .o_pad_open_group  (pad_open_group),
      .i_programmed_valid(programmed_valid),
      .o_programmed_ready(programmed_ready),
      .i_programmed_wbi  (programmed_wbi),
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
    end else begin
      padp_valid_r <= i_padp_valid && o_padp_ready;
      hold_host_r  <= i_gc_hold_host;
    end
  end

  always_ff @(posedge i_clk) begin
    padp_sb_r   <= i_padp.sb;
    padp_page_r <= i_padp.page;
    padp_die_r  <= i_padp.die;
  end

  // Streams: host, GC and, when present, cold
  for (genvar s = 0; s < STREAMS_USED; s++) begin : g_stream
    localparam bit IS_HOST = s == HOST_STREAM;
    localparam bit IS_GC = s == GC_STREAM;

    cfl_alloc_stream #(
        .STREAM        (s),
        .DIES          (DIES),
        .PLANES        (PLANES),
        .PAGES         (PAGES),
        .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
        .TRACKERS      (TRACKERS)
    ) u_stream (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_active              (active),
        .o_open_req            (open_req[s]),
        .i_open_grant          (open_grant[s]),
        .i_open_sb             (open_sb),
        .i_unit_valid          (IS_HOST && feed_valid),
        .o_unit_ready          (unit_ready[s]),
        .i_unit_reference      (feed_wbi),
        .i_unit_lba            (feed_lba),
        .i_unit_slot           ('{pool: POOL_HOST, index: feed_slot}),
        .i_unit_pad            (IS_HOST && feed_pad),
        .i_unit_hold           (IS_HOST && hold_host_r),
        .o_unit_ppa            (unit_ppa[s]),
        .o_unit_tracker        (unit_tracker[s]),
        .o_open_data_units     (open_data_units[s]),
        .i_map_valid           (IS_GC && map_valid),
        .o_map_ready           (map_ready[s]),
        .i_map_segment         (map_segment),
        .i_map_mslot           (map_mslot),
        .o_map_place_valid     (map_place_valid[s]),
        .o_map_place_segment   (map_place_segment[s]),
        .o_map_place_mslot     (map_place_mslot[s]),
        .o_map_place_ppa       (map_place_ppa[s]),
        .i_pad_open_group      (IS_HOST && pad_open_group),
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
        .i_group_pop           (group_pop[s]),
        .o_summary_valid       (summary_valid[s]),
        .i_summary_ready       (summary_ready[s]),
        .o_summary_data        (summary_data[s]),
        .o_summary_last        (summary_last[s]),
        .i_summary_accepted    (summary_accepted[s]),
        .i_done_valid          (done_valid && (done_stream == STREAM_W'(s))),
        .i_done_tracker        (done_tracker),
        .i_done_summary        (done_summary),
        .i_cas_owed_valid      (IS_HOST && cas_owed_valid),
        .i_cas_owed_tracker    (cas_owed_tracker),
        .i_cas_answered_valid  (IS_HOST && answer_valid),
        .i_cas_answered_tracker(answer_tracker),
        .o_close_valid         (close_valid[s]),
        .o_close_sb            (close_sb[s]),
        .i_close_ready         (close_ready[s])
    );
  end

  // Report closed superblocks one at a time
  always_comb begin
    close_ready = '0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (close_valid[s]) begin
        close_ready = '0;
        close_ready[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_valid_r <= 1'b0;
      closed_sb_r    <= '0;
    end else begin
      closed_valid_r <= |close_ready;
      for (int s = 0; s < STREAMS_USED; s++) begin
        if (close_ready[s]) begin
          closed_sb_r <= close_sb[s];
        end
      end
    end
  end

  assign o_sb_closed_valid = closed_valid_r;
  assign o_sb_closed_sb = closed_sb_r;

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
      .o_summary_accepted(summary_accepted),
      .o_mout_tvalid     (o_mout_tvalid),
      .i_mout_tready     (i_mout_tready),
      .o_mout_tdata      (o_mout_tdata),
      .o_mout_tlast      (o_mout_tlast),
      .o_mout_tdest      (o_mout_tdest),
      .o_map_valid       (map_valid),
      .i_map_ready       (map_ready[GC_STREAM]),
      .o_map_segment     (map_segment),
      .o_map_mslot       (map_mslot)
  );

  // Remember the segment of each writeback slot until its program is done
  always_ff @(posedge i_clk) begin
    if (map_place_valid[GC_STREAM]) begin
      mslot_segment_r[map_place_mslot[GC_STREAM]] <= map_place_segment[GC_STREAM];
    end
  end

  assign o_wbk_place_valid = map_place_valid[GC_STREAM];
  assign o_wbk_place = '{segment: map_place_segment[GC_STREAM], ppa: map_place_ppa[GC_STREAM]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbk_done_valid_r <= 1'b0;
    end else begin
      wbk_done_valid_r <= map_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (map_done_valid) begin
      wbk_done_r <= '{
          segment: mslot_segment_r[map_done_mslot],
          ppa: map_done_ppa,
          fail: map_done_fail
      };
    end
  end

  assign o_wbk_done_valid = wbk_done_valid_r;
  assign o_wbk_done = wbk_done_r;

  // Programs
  cfl_alloc_prog #(
      .STREAMS_USED  (STREAMS_USED),
      .PLANES        (PLANES),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .TRACKER_W     (TRACKER_W)
  ) u_prog (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_active            (active && i_flash_live),
      .i_group_valid       (group_valid),
      .i_group_sb          (group_sb),
      .i_group_page        (group_page),
      .i_group_die         (group_die),
      .i_group_tracker     (group_tracker),
      .i_group_oob         (group_oob),
      .i_group_slot        (group_slot),
      .i_group_reference   (group_reference),
      .o_group_pop         (group_pop),
      .o_prog_valid        (o_prog_valid),
      .i_prog_ready        (i_prog_ready),
      .o_prog              (o_prog),
      .i_prog_evt_valid    (i_prog_evt_valid),
      .i_prog_evt          (i_prog_evt),
      .o_host_valid        (programmed_valid),
      .i_host_ready        (programmed_ready),
      .o_host_wbi          (programmed_wbi),
      .o_cas_owed_valid    (cas_owed_valid),
      .o_cas_owed_tracker  (cas_owed_tracker),
      .o_done_valid        (done_valid),
      .o_done_stream       (done_stream),
      .o_done_tracker      (done_tracker),
      .o_done_summary      (done_summary),
      .o_map_done_valid    (map_done_valid),
      .o_map_done_mslot    (map_done_mslot),
      .o_map_done_ppa      (map_done_ppa),
      .o_map_done_fail     (map_done_fail),
      .o_evt_prog_host     (o_evt_prog_host),
      .o_evt_prog_map      (o_evt_prog_map),
      .o_evt_prog_summary  (o_evt_prog_summary),
      .o_evt_prog_pad_units(o_evt_prog_pad_units),
      .o_evt_prog_fail     (o_evt_prog_fail)
  );

  // Pool, erases and counts
  cfl_alloc_sb #(
      .STREAMS_USED  (STREAMS_USED),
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
      .i_release_valid   (1'b0),
      .o_release_ready   (release_ready),
      .i_release_sb      ('0),
      .i_vdelta_valid    (i_vdelta_valid),
      .o_vdelta_ready    (o_vdelta_ready),
      .i_vdelta          (i_vdelta),
      .o_vcount_valid    (o_vcount_valid),
      .o_vcount_sb       (o_vcount_sb),
      .o_vcount          (o_vcount),
      .o_erase_valid     (o_erase_valid),
      .i_erase_ready     (i_erase_ready),
      .o_erase           (o_erase),
      .i_erase_done_valid(i_erase_done_valid),
      .i_erase_done      (i_erase_done),
      .o_evt_erase       (o_evt_erase),
      .o_evt_erase_fail  (o_evt_erase_fail),
      .o_evt_retired     (o_evt_retired)
  );

`ifndef SYNTHESIS
  a_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(map_place_valid))
  else $error("cfl_alloc: map page placed in two streams");
`endif

endmodule
