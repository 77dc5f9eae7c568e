// Stream placement
module cfl_alloc_place
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int MAP_PAGE_UNITS = 4,
    parameter bit COLD_STREAM_EN = 1,
    parameter int TRACKERS = 4,
    localparam int STREAMS_USED = COLD_STREAM_EN ? 4 : 3,
    localparam int TRACKER_W = $clog2(TRACKERS),
    localparam int DG_UNITS = PLANES * UNITS_PER_PAGE,
    localparam int OPEN_UNITS_W = $clog2(DG_UNITS + 1),
    localparam int RETIRE_END_W = $clog2(PAGES * DIES * PLANES * UNITS_PER_PAGE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Pacing and padding
    input logic i_gc_hold_host,
    input logic i_gc_pad,
    input logic i_pad_fill,
    input logic i_padp_valid,
    // Padding covers the whole die group, so plane and unit are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input ppa_t i_padp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host entries
    input  logic                    i_feed_valid,
    output logic                    o_feed_ready,
    input  logic [       WBI_W-1:0] i_feed_wbi,
    input  logic [       LBA_W-1:0] i_feed_lba,
    input  logic [     HSLOT_W-1:0] i_feed_slot,
    input  logic                    i_feed_pad,
    input  logic                    i_feed_redo,
    output ppa_t                    o_feed_ppa,
    output logic [   TRACKER_W-1:0] o_feed_tracker,
    output logic [OPEN_UNITS_W-1:0] o_open_data_units,
    input  logic                    i_pad_open_group,

    // Relocations
    input  logic                       i_reloc_valid,
    output logic                       o_reloc_ready,
    input  reloc_req_t                 i_reloc,
    output logic                       o_placed_valid,
    output logic       [GC_PEND_W-1:0] o_placed_tag,
    output ppa_t                       o_placed_ppa,

    // Free pool
    output logic [STREAMS_USED-1:0] o_open_req,
    input  logic [STREAMS_USED-1:0] i_open_grant,
    input  logic [        SB_W-1:0] i_open_sb,

    // Map pages
    input  logic                   i_map_valid,
    output logic                   o_map_ready,
    input  logic [      SEG_W-1:0] i_map_segment,
    input  logic [META_SLOT_W-1:0] i_map_mslot,
    input  logic                   i_map_pad,
    input  logic                   i_map_forced,
    output logic                   o_map_place_valid,
    output logic [      SEG_W-1:0] o_map_place_segment,
    output logic [META_SLOT_W-1:0] o_map_place_mslot,
    output ppa_t                   o_map_place_ppa,
    output logic                   o_map_place_forced,

    // Full die groups
    output logic   [STREAMS_USED-1:0]                           o_group_valid,
    output logic   [STREAMS_USED-1:0]                           o_group_discard,
    output logic   [STREAMS_USED-1:0][     SB_W-1:0]            o_group_sb,
    output logic   [STREAMS_USED-1:0][   PAGE_W-1:0]            o_group_page,
    output logic   [STREAMS_USED-1:0][    DIE_W-1:0]            o_group_die,
    output logic   [STREAMS_USED-1:0][TRACKER_W-1:0]            o_group_tracker,
    output oob_t   [STREAMS_USED-1:0][ DG_UNITS-1:0]            o_group_oob,
    output bslot_t [STREAMS_USED-1:0][ DG_UNITS-1:0]            o_group_slot,
    output logic   [STREAMS_USED-1:0][ DG_UNITS-1:0][WBI_W-1:0] o_group_reference,
    input  logic   [STREAMS_USED-1:0]                           i_group_pop,
    input  logic                                                i_group_popped_discard,

    // Summaries
    output logic [STREAMS_USED-1:0]                  o_summary_valid,
    input  logic [STREAMS_USED-1:0]                  i_summary_ready,
    output logic [STREAMS_USED-1:0][     BEAT_W-1:0] o_summary_data,
    output logic [STREAMS_USED-1:0]                  o_summary_last,
    output logic [STREAMS_USED-1:0][META_SLOT_W-1:0] o_summary_mslot,
    input  logic [STREAMS_USED-1:0]                  i_summary_accepted,

    // Completion
    input  logic                                i_done_valid,
    input  logic    [             STREAM_W-1:0] i_done_stream,
    input  logic    [            TRACKER_W-1:0] i_done_tracker,
    input  logic                                i_done_summary,
    input  logic                                i_done_park,
    input  logic                                i_done_failed,
    input  logic    [               PAGE_W-1:0] i_done_page,
    input  logic    [                DIE_W-1:0] i_done_die,
    input  logic                                i_replayed_valid,
    input  logic    [             STREAM_W-1:0] i_replayed_stream,
    input  logic    [            TRACKER_W-1:0] i_replayed_tracker,
    input  logic                                i_cas_owed_valid,
    input  logic    [            TRACKER_W-1:0] i_cas_owed_tracker,
    input  logic                                i_cas_answered_valid,
    input  logic    [            TRACKER_W-1:0] i_cas_answered_tracker,
    input  logic                                i_dir_owed_valid,
    input  logic    [             STREAM_W-1:0] i_dir_owed_stream,
    input  logic    [            TRACKER_W-1:0] i_dir_owed_tracker,
    input  logic                                i_vdelta_take,
    // Only a map page's directory update concerns the streams
    /* verilator lint_off UNUSEDSIGNAL */
    input  vdelta_t                             i_vdelta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_fail_valid,
    input  logic    [             STREAM_W-1:0] i_fail_stream,
    input  logic    [            TRACKER_W-1:0] i_fail_tracker,
    output logic    [STREAMS_USED*TRACKERS-1:0] o_drained,

    // Closing and retiring
    output logic                                  o_closed_valid,
    output logic [        SB_W-1:0]               o_closed_sb,
    input  logic                                  i_closed_ready,
    output logic                                  o_sb_retire_valid,
    output logic [        SB_W-1:0]               o_sb_retire_sb,
    output logic [RETIRE_END_W-1:0]               o_sb_retire_end,
    output logic [RETIRE_FAILS-1:0]               o_sb_retire_fail_valid,
    output logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] o_sb_retire_fail_group,

    // Pacing credit
    output logic [CREDIT_ADD_W-1:0] o_credit_add,
    output logic [CREDIT_SUB_W-1:0] o_credit_sub
);

  localparam int HOST_STREAM = 0;
  localparam int GC_STREAM = 1;
  localparam int COLD_STREAM = COLD_STREAM_EN ? 2 : GC_STREAM;
  localparam int MAP_STREAM = STREAMS_USED - 1;
  localparam logic [STREAM_W-1:0] MAP_STREAM_ID = STREAM_W'(STREAMS - 1);

  // Host write bursts that follow map misses come some hundred cycles apart
  localparam int HOST_PAD_WAIT = 512;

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
  logic [STREAMS_USED-1:0] unit_ready;
  ppa_t [STREAMS_USED-1:0] unit_ppa;
  logic [STREAMS_USED-1:0][TRACKER_W-1:0] unit_tracker;
  logic [STREAMS_USED-1:0][OPEN_UNITS_W-1:0] open_data_units;
  logic [STREAMS_USED-1:0] map_ready;
  logic [STREAMS_USED-1:0] map_place_valid;
  logic [STREAMS_USED-1:0][SEG_W-1:0] map_place_segment;
  logic [STREAMS_USED-1:0][META_SLOT_W-1:0] map_place_mslot;
  ppa_t [STREAMS_USED-1:0] map_place_ppa;
  logic [STREAMS_USED-1:0] map_place_forced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS_USED-1:0] placed;
  logic [STREAMS_USED-1:0] placed_data;
  logic [STREAMS_USED-1:0] placed_forced;
  logic [STREAMS_USED-1:0] close_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] close_sb;
  logic [STREAMS_USED-1:0] close_ready;
  logic [SB_W-1:0] closing_sb;
  logic [STREAMS_USED-1:0] retire_valid;
  logic [STREAMS_USED-1:0][SB_W-1:0] retire_sb;
  logic [STREAMS_USED-1:0][RETIRE_END_W-1:0] retire_end;
  logic [STREAMS_USED-1:0][RETIRE_FAILS-1:0] retire_fail_valid;
  logic [STREAMS_USED-1:0][RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_fail_group;
  logic [STREAMS_USED-1:0] retire_ready;
  logic dir_answered_valid;
  logic [STREAMS_USED-1:0] dir_answered_match;
  logic [DGROUP_W-1:0] done_group;

  // Pad by PPA, retiring and pacing
  logic padp_valid_r;
  logic [SB_W-1:0] padp_sb_r;
  logic [PAGE_W-1:0] padp_page_r;
  logic [DIE_W-1:0] padp_die_r;
  logic hold_host_r;
  logic pad_fill_r;
  logic gc_pad_r;
  logic retire_valid_r;
  logic [SB_W-1:0] retire_sb_r;
  logic [RETIRE_END_W-1:0] retire_end_r;
  logic [RETIRE_FAILS-1:0] retire_fail_valid_r;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_fail_group_r;
  logic [CREDIT_ADD_W-1:0] credit_add_nxt;
  logic [CREDIT_SUB_W-1:0] credit_sub_nxt;
  logic [CREDIT_ADD_W-1:0] credit_add_r;
  logic [CREDIT_SUB_W-1:0] credit_sub_r;

  // Take the pacing hold a cycle late, which only shifts when placement pauses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      padp_valid_r <= 1'b0;
      hold_host_r  <= 1'b0;
      pad_fill_r   <= 1'b0;
      gc_pad_r     <= 1'b0;
    end else begin
      padp_valid_r <= i_padp_valid && i_active;
      hold_host_r  <= i_gc_hold_host;
      pad_fill_r   <= i_pad_fill;
      gc_pad_r     <= i_gc_pad && i_active;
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
        stream_unit_valid     = i_feed_valid;
        stream_unit_reference = i_feed_wbi;
        stream_unit_lba       = i_feed_lba;
        stream_unit_slot      = '{pool: POOL_HOST, index: i_feed_slot};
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
        .i_active              (i_active),
        .o_open_req            (o_open_req[s]),
        .i_open_grant          (i_open_grant[s]),
        .i_open_sb             (i_open_sb),
        .i_unit_valid          (stream_unit_valid),
        .o_unit_ready          (unit_ready[s]),
        .i_unit_reference      (stream_unit_reference),
        .i_unit_lba            (stream_unit_lba),
        .i_unit_slot           (stream_unit_slot),
        .i_unit_pad            (IS_HOST && i_feed_pad),
        .i_unit_hold           (IS_HOST && hold_host_r && !i_feed_redo),
        .i_unit_pad_fill       (IS_HOST && pad_fill_r),
        .i_unit_redo           (IS_HOST && i_feed_redo),
        .o_unit_ppa            (unit_ppa[s]),
        .o_unit_tracker        (unit_tracker[s]),
        .o_open_data_units     (open_data_units[s]),
        .o_placed              (placed[s]),
        .o_placed_data         (placed_data[s]),
        .i_map_valid           (IS_MAP && i_map_valid),
        .o_map_ready           (map_ready[s]),
        .i_map_segment         (i_map_segment),
        .i_map_mslot           (i_map_mslot),
        .i_map_pad             (IS_MAP && i_map_pad),
        .i_map_forced          (i_map_forced),
        .o_placed_forced       (placed_forced[s]),
        .o_map_place_valid     (map_place_valid[s]),
        .o_map_place_segment   (map_place_segment[s]),
        .o_map_place_mslot     (map_place_mslot[s]),
        .o_map_place_ppa       (map_place_ppa[s]),
        .o_map_place_forced    (map_place_forced[s]),
        .i_pad_open_group      (IS_HOST ? i_pad_open_group : (!IS_MAP && gc_pad_r)),
        .i_pad_valid           (padp_valid_r),
        .i_pad_sb              (padp_sb_r),
        .i_pad_page            (padp_page_r),
        .i_pad_die             (padp_die_r),
        .o_group_valid         (o_group_valid[s]),
        .o_group_sb            (o_group_sb[s]),
        .o_group_page          (o_group_page[s]),
        .o_group_die           (o_group_die[s]),
        .o_group_tracker       (o_group_tracker[s]),
        .o_group_oob           (o_group_oob[s]),
        .o_group_slot          (o_group_slot[s]),
        .o_group_reference     (o_group_reference[s]),
        .o_group_discard       (o_group_discard[s]),
        .i_group_pop           (i_group_pop[s]),
        .i_group_issue         (!i_group_popped_discard),
        .o_summary_valid       (o_summary_valid[s]),
        .i_summary_ready       (i_summary_ready[s]),
        .o_summary_data        (o_summary_data[s]),
        .o_summary_last        (o_summary_last[s]),
        .o_summary_mslot       (o_summary_mslot[s]),
        .i_summary_accepted    (i_summary_accepted[s]),
        .i_done_valid          (i_done_valid && (i_done_stream == STREAM_W'(s))),
        .i_done_tracker        (i_done_tracker),
        .i_done_summary        (i_done_summary),
        .i_done_park           (i_done_park),
        .i_done_failed         (i_done_failed),
        .i_done_group          (done_group),
        .i_replayed_valid      (i_replayed_valid && (i_replayed_stream == STREAM_W'(s))),
        .i_replayed_tracker    (i_replayed_tracker),
        .i_cas_owed_valid      (IS_HOST && i_cas_owed_valid),
        .i_cas_owed_tracker    (i_cas_owed_tracker),
        .i_cas_answered_valid  (IS_HOST && i_cas_answered_valid),
        .i_cas_answered_tracker(i_cas_answered_tracker),
        .i_dir_owed_valid      (i_dir_owed_valid && (i_dir_owed_stream == STREAM_W'(s))),
        .i_dir_owed_tracker    (i_dir_owed_tracker),
        .i_dir_answered_valid  (dir_answered_valid),
        .i_dir_answered_sb     (i_vdelta.inc_sb),
        .o_dir_answered_match  (dir_answered_match[s]),
        .i_fail_valid          (i_fail_valid && (i_fail_stream == STREAM_W'(s))),
        .i_fail_tracker        (i_fail_tracker),
        .o_drained             (o_drained[s*TRACKERS+:TRACKERS]),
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
  assign dir_answered_valid = i_vdelta_take && i_vdelta.map_page && i_vdelta.inc_valid;

  // Report closed superblocks one at a time, with the erase count read on the way
  always_comb begin
    close_ready = '0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (close_valid[s]) begin
        close_ready = '0;
        close_ready[s] = i_closed_ready;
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

  assign o_sb_retire_valid      = retire_valid_r;
  assign o_sb_retire_sb         = retire_sb_r;
  assign o_sb_retire_end        = retire_end_r;
  assign o_sb_retire_fail_valid = retire_fail_valid_r;
  assign o_sb_retire_fail_group = retire_fail_group_r;

  assign o_closed_valid         = |close_ready;
  assign o_closed_sb            = closing_sb;

  // Number die groups within the superblock
  assign done_group             = DGROUP_W'(int'(i_done_page) * DIES + int'(i_done_die));

  // Host stream and map stream ports
  assign o_feed_ready           = unit_ready[HOST_STREAM];
  assign o_feed_ppa             = unit_ppa[HOST_STREAM];
  assign o_feed_tracker         = unit_tracker[HOST_STREAM];
  assign o_open_data_units      = open_data_units[HOST_STREAM];
  assign o_map_ready            = map_ready[MAP_STREAM];
  assign o_map_place_valid      = map_place_valid[MAP_STREAM];
  assign o_map_place_segment    = map_place_segment[MAP_STREAM];
  assign o_map_place_mslot      = map_place_mslot[MAP_STREAM];
  assign o_map_place_ppa        = map_place_ppa[MAP_STREAM];
  assign o_map_place_forced     = map_place_forced[MAP_STREAM];
  assign o_placed_valid         = placed_valid_r;
  assign o_placed_tag           = placed_tag_r;
  assign o_placed_ppa           = placed_ppa_r;

`ifndef SYNTHESIS
  a_dir_update_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) dir_answered_valid |-> $countones(
      dir_answered_match
  ) == 1)
  else
    $error(
        "cfl_alloc_place: directory update into superblock %0d, which no stream holds open",
        i_vdelta.inc_sb
    );

  a_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      map_place_valid
  ))
  else $error("cfl_alloc_place: map page placed in two streams");

  a_reloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_reloc_valid && !o_reloc_ready |=> i_reloc_valid && $stable(
      i_reloc
  ))
  else $error("cfl_alloc_place: relocation request changed before it was taken");

  // Pacing counts
  int forced_placed_r;
  int units_placed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forced_placed_r <= 0;
      units_placed_r  <= 0;
    end else begin
      forced_placed_r <= $countones(placed_forced);
      units_placed_r  <= $countones(placed);
    end
  end

  a_credit_every_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(o_credit_add) + int'(o_credit_sub) == units_placed_r)
  else $error("cfl_alloc_place: placed units and pacing credit disagree");

  a_credit_sub_relocations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(o_credit_sub) == int'(placed_valid_r) + forced_placed_r)
  else $error("cfl_alloc_place: relocation credit does not match the relocations placed");

  a_forced_in_map_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (placed_forced & ~(STREAMS_USED'(1) << MAP_STREAM)) == '0)
  else $error("cfl_alloc_place: forced map page placed outside the map stream");
`endif

endmodule
