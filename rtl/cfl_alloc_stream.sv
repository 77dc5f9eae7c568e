// Open stream and die-group assembly
module cfl_alloc_stream
  import cfl_pkg::*;
#(
    parameter int STREAM = 0,
    parameter int SUMMARY_MSLOT = 16,
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int MAP_PAGE_UNITS = 4,
    parameter int TRACKERS = 4,
    parameter int PAD_WAIT = 0,
    localparam int DG_UNITS = PLANES * UNITS_PER_PAGE,
    localparam int TRACKER_W = $clog2(TRACKERS),
    localparam int OPEN_UNITS_W = $clog2(DG_UNITS + 1),
    localparam int RETIRE_END_W = $clog2(PAGES * DIES * DG_UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Superblock from the pool
    output logic            o_open_req,
    input  logic            i_open_grant,
    input  logic [SB_W-1:0] i_open_sb,

    // Data units
    input  logic                      i_unit_valid,
    output logic                      o_unit_ready,
    input  logic   [       WBI_W-1:0] i_unit_reference,
    input  logic   [       LBA_W-1:0] i_unit_lba,
    input  bslot_t                    i_unit_slot,
    input  logic                      i_unit_pad,
    input  logic                      i_unit_hold,
    input  logic                      i_unit_pad_fill,
    input  logic                      i_unit_redo,
    output ppa_t                      o_unit_ppa,
    output logic   [   TRACKER_W-1:0] o_unit_tracker,
    output logic   [OPEN_UNITS_W-1:0] o_open_data_units,
    output logic                      o_placed,
    output logic                      o_placed_data,

    // Map pages
    input  logic                   i_map_valid,
    output logic                   o_map_ready,
    input  logic [      SEG_W-1:0] i_map_segment,
    input  logic [META_SLOT_W-1:0] i_map_mslot,
    input  logic                   i_map_pad,
    input  logic                   i_map_forced,
    output logic                   o_placed_forced,
    output logic                   o_map_place_valid,
    output logic [      SEG_W-1:0] o_map_place_segment,
    output logic [META_SLOT_W-1:0] o_map_place_mslot,
    output logic                   o_map_place_forced,
    output ppa_t                   o_map_place_ppa,

    // Pad requests
    input logic              i_pad_open_group,
    input logic              i_pad_valid,
    input logic [  SB_W-1:0] i_pad_sb,
    input logic [PAGE_W-1:0] i_pad_page,
    input logic [ DIE_W-1:0] i_pad_die,

    // Full die group
    output logic                              o_group_valid,
    output logic   [     SB_W-1:0]            o_group_sb,
    output logic   [   PAGE_W-1:0]            o_group_page,
    output logic   [    DIE_W-1:0]            o_group_die,
    output logic   [TRACKER_W-1:0]            o_group_tracker,
    output oob_t   [ DG_UNITS-1:0]            o_group_oob,
    output bslot_t [ DG_UNITS-1:0]            o_group_slot,
    output logic   [ DG_UNITS-1:0][WBI_W-1:0] o_group_reference,
    output logic                              o_group_discard,
    input  logic                              i_group_pop,
    input  logic                              i_group_issue,

    // Summary stream
    output logic                   o_summary_valid,
    input  logic                   i_summary_ready,
    output logic [     BEAT_W-1:0] o_summary_data,
    output logic                   o_summary_last,
    output logic [META_SLOT_W-1:0] o_summary_mslot,
    input  logic                   i_summary_accepted,

    // Program done and CAS bookkeeping
    input  logic                 i_done_valid,
    input  logic [TRACKER_W-1:0] i_done_tracker,
    input  logic                 i_done_summary,
    input  logic                 i_done_park,
    input  logic                 i_done_failed,
    input  logic [ DGROUP_W-1:0] i_done_group,
    input  logic                 i_replayed_valid,
    input  logic [TRACKER_W-1:0] i_replayed_tracker,
    input  logic                 i_cas_owed_valid,
    input  logic [TRACKER_W-1:0] i_cas_owed_tracker,
    input  logic                 i_cas_answered_valid,
    input  logic [TRACKER_W-1:0] i_cas_answered_tracker,
    input  logic                 i_dir_owed_valid,
    input  logic [TRACKER_W-1:0] i_dir_owed_tracker,
    input  logic                 i_dir_answered_valid,
    input  logic [     SB_W-1:0] i_dir_answered_sb,
    output logic                 o_dir_answered_match,

    // Program failure
    input  logic                 i_fail_valid,
    input  logic [TRACKER_W-1:0] i_fail_tracker,
    output logic [ TRACKERS-1:0] o_drained,

    // Closing and retiring
    output logic                                  o_close_valid,
    output logic [        SB_W-1:0]               o_close_sb,
    input  logic                                  i_close_ready,
    output logic                                  o_retire_valid,
    output logic [        SB_W-1:0]               o_retire_sb,
    output logic [RETIRE_END_W-1:0]               o_retire_end,
    output logic [RETIRE_FAILS-1:0]               o_retire_fail_valid,
    output logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] o_retire_fail_group,
    input  logic                                  i_retire_ready
);

  localparam int UNITS = PAGES * DIES * PLANES * UNITS_PER_PAGE;
  localparam int GROUP_OFS_W = $clog2(SUMMARY_WORDS);
  localparam int SUMMARY_WORD_W = BEAT_W * SUMMARY_BEATS / SUMMARY_WORDS;
  localparam int OFFSET_W = ($clog2(UNITS) > GROUP_OFS_W) ? $clog2(UNITS) : GROUP_OFS_W + 1;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(UNITS - 1);
  localparam int POSITION_W = $clog2(DG_UNITS);
  localparam logic [SLOT_IDX_W-1:0] SUMMARY_SLOT = SLOT_IDX_W'(SUMMARY_MSLOT * UNITS_PER_PAGE);
  localparam bit MAP_PAGE_WHOLE = MAP_PAGE_UNITS == UNITS_PER_PAGE;
  localparam logic [SLOT_IDX_W-1:0] PAD_SLOT = SLOT_IDX_W'(MSLOT_PAD * UNITS_PER_PAGE);
  localparam int PAD_WAIT_W = $clog2(PAD_WAIT + 2);

  // Write point
  logic open_r;
  logic open_nxt;
  logic [SB_W-1:0] sb_r;
  logic [SB_W-1:0] sb_nxt;
  logic [TRACKER_W-1:0] tracker_r;
  logic [TRACKER_W-1:0] tracker_nxt;
  logic [OFFSET_W-1:0] offset_r;
  logic [OFFSET_W-1:0] offset_nxt;
  logic [PAGE_W-1:0] page_r;
  logic [PAGE_W-1:0] page_nxt;
  logic [DIE_W-1:0] die_r;
  logic [DIE_W-1:0] die_nxt;
  logic [PLANE_W-1:0] plane_r;
  logic [PLANE_W-1:0] plane_nxt;
  logic [UNIT_W-1:0] unit_r;
  logic [UNIT_W-1:0] unit_nxt;
  logic [POSITION_W-1:0] position;
  logic [GROUP_OFS_W-1:0] group_index;
  logic group_end;
  logic sb_end;
  logic at_summary;
  logic plane_page_summary;
  logic group_started;

  // Placement choice
  logic moving;
  logic room;
  logic write_failed;
  logic live_room;
  logic place_void;
  logic void_close;
  logic data_slot;
  logic place_real;
  logic map_needs_pad;
  logic place_summary;
  logic place_map_rest;
  logic place_pad;
  logic unit_held;
  logic data_waiting;
  logic place_map_first;
  logic place_data;
  logic place_any;
  oob_t unit_oob;
  bslot_t unit_slot;
  logic [WBI_W-1:0] unit_reference;
  logic [SUMMARY_WORD_W-1:0] unit_word;

  // Assembly and ready group
  oob_t assembly_oob_r[DG_UNITS];
  bslot_t assembly_slot_r[DG_UNITS];
  logic [WBI_W-1:0] assembly_reference_r[DG_UNITS];
  logic assembly_full_r;
  logic [SB_W-1:0] assembly_sb_r;
  logic [PAGE_W-1:0] assembly_page_r;
  logic [DIE_W-1:0] assembly_die_r;
  logic [TRACKER_W-1:0] assembly_tracker_r;
  logic assembly_summary_r;
  logic [OPEN_UNITS_W-1:0] assembly_data_r;
  logic ready_valid_r;
  logic ready_summary_r;
  logic [SB_W-1:0] ready_sb_r;
  logic [PAGE_W-1:0] ready_page_r;
  logic [DIE_W-1:0] ready_die_r;
  logic [TRACKER_W-1:0] ready_tracker_r;
  oob_t ready_oob_r[DG_UNITS];
  bslot_t ready_slot_r[DG_UNITS];
  logic [WBI_W-1:0] ready_reference_r[DG_UNITS];

  // Padding and map pages
  logic pad_pending_r;
  logic [PAD_WAIT_W-1:0] pad_wait_r;
  logic pad_due;
  logic pad_hit;
  logic pad_ppa_match;
  logic map_active_r;
  logic map_forced_r;
  logic [UNIT_W-1:0] map_unit_r;
  logic [SEG_W-1:0] map_segment_r;
  logic [META_SLOT_W-1:0] map_mslot_r;
  logic map_place_valid_r;
  logic [SEG_W-1:0] map_place_segment_r;
  logic [META_SLOT_W-1:0] map_place_mslot_r;
  logic map_place_forced_r;
  ppa_t map_place_ppa_r;

  // Trackers
  logic tracker_available;
  logic [TRACKER_W-1:0] free_tracker;
  logic [TRACKERS-1:0] failed;

  // Summary streaming
  logic summary_reading;
  logic summary_wait_r;
  logic summary_busy_r;

  if ((MAP_PAGE_UNITS != 1) && !MAP_PAGE_WHOLE) begin : g_bad_map_page
    $error("cfl_alloc_stream takes map pages of one unit or of one plane page");
  end

  // Form a summary word from a unit's kind and LBA
  function automatic logic [SUMMARY_WORD_W-1:0] summary_word(input oob_kind_e kind,
                                                             input logic [LBA_W-1:0] lba);
    summary_word = {kind, (SUMMARY_WORD_W - $bits(oob_t))'(0), lba};
  endfunction

  // Locate the write point
  assign position = POSITION_W'(int'(plane_r) * UNITS_PER_PAGE + int'(unit_r));
  assign group_index = GROUP_OFS_W'(offset_r >> GROUP_OFS_W);
  assign group_end = (plane_r == PLANE_W'(PLANES - 1)) && (unit_r == UNIT_W'(UNITS_PER_PAGE - 1));
  assign sb_end = offset_r == LAST_OFFSET;
  assign at_summary = (offset_r[GROUP_OFS_W-1:0] == '1) || sb_end;
  assign plane_page_summary = (offset_r[GROUP_OFS_W-1:UNIT_W] == '1) ||
      (offset_r[OFFSET_W-1:UNIT_W] == LAST_OFFSET[OFFSET_W-1:UNIT_W]);
  assign group_started = open_r && ({plane_r, unit_r} != '0);

  // Choose what to place. A die group asked to be padded takes the units
  // that are ready first and pad units only while none is, because a pad
  // placed ahead of a waiting unit only adds write amplification and pacing
  // credit. For the same reason a held host unit may fill such a group, as
  // long as the pool lies above GC_LOW. Pad units wait until no unit has
  // come for PAD_WAIT cycles, because host writes that wait on map misses
  // arrive in bursts and would otherwise find their group already padded.
  assign unit_held = i_unit_hold && !(pad_pending_r && i_unit_pad_fill);
  assign moving = assembly_full_r && !ready_valid_r;
  assign room = i_active && open_r && (!assembly_full_r || moving) && !summary_reading;
  assign map_needs_pad = MAP_PAGE_WHOLE && ((unit_r != '0) || plane_page_summary);
  assign write_failed = open_r && failed[tracker_r];
  assign live_room = room && !write_failed;
  assign place_summary = live_room && at_summary && !summary_busy_r;
  assign place_map_rest = live_room && !at_summary && map_active_r;
  assign data_waiting = i_unit_valid && !unit_held;
  assign pad_due = pad_wait_r == PAD_WAIT_W'(PAD_WAIT);
  assign place_pad = live_room && !at_summary && !map_active_r &&
      ((i_map_valid && map_needs_pad) ||
       (pad_pending_r && pad_due && !i_map_valid && !data_waiting));
  assign place_map_first = live_room && !at_summary && !map_active_r && i_map_valid &&
      !map_needs_pad;
  assign data_slot = live_room && !at_summary && !map_active_r && !i_map_valid && !unit_held &&
      (!pad_pending_r || i_unit_valid);
  assign place_data = data_slot && i_unit_valid;
  assign place_real = place_summary || place_map_rest || place_pad || place_map_first || place_data;
  assign o_map_ready = place_map_first;
  assign o_unit_ready = data_slot;
  assign o_placed = place_real;
  assign o_placed_data = place_data;
  assign o_placed_forced = (place_map_first && i_map_forced) || (place_map_rest && map_forced_r);
  assign o_summary_mslot = META_SLOT_W'(SUMMARY_MSLOT);

  // Stop at once in a superblock marked for retirement. The open die group is
  // completed with void units so that it can be dropped whole, and the void
  // units never reach the flash.
  assign place_void = room && write_failed && group_started;
  assign void_close = i_active && write_failed && !group_started;
  assign place_any = place_real || place_void;
  assign o_unit_ppa = '{sb: sb_r, page: page_r, die: die_r, plane: plane_r, unit: unit_r};
  assign o_unit_tracker = tracker_r;
  assign o_open_data_units = assembly_data_r;

  // Form the placed unit
  always_comb begin
    unit_oob       = '{kind: OOB_PAD, lba: '0};
    unit_slot      = '{pool: POOL_META, index: PAD_SLOT};
    unit_reference = '0;
    if (place_summary) begin
      unit_oob  = '{kind: OOB_SUMMARY, lba: LBA_W'({sb_r, group_index})};
      unit_slot = '{pool: POOL_META, index: SUMMARY_SLOT};
    end else if (place_map_rest) begin
      unit_oob       = '{kind: OOB_MAP, lba: LBA_W'(map_segment_r)};
      unit_slot      = '{pool: POOL_META, index: SLOT_IDX_W'({map_mslot_r, map_unit_r})};
      unit_reference = WBI_W'(map_mslot_r);
    end else if (place_map_first) begin
      unit_oob       = '{kind: OOB_MAP, lba: LBA_W'(i_map_segment)};
      unit_slot      = '{pool: POOL_META, index: SLOT_IDX_W'({i_map_mslot, UNIT_W'(0)})};
      unit_reference = WBI_W'(i_map_mslot);
    end else if (place_data) begin
      unit_oob       = '{kind: OOB_DATA, lba: i_unit_lba};
      unit_slot      = i_unit_slot;
      unit_reference = i_unit_reference;
    end
  end

  assign unit_word = summary_word(unit_oob.kind, unit_oob.lba);

  // Open a superblock when there is work for it
  assign o_open_req = i_active && !open_r && tracker_available &&
      ((i_unit_valid && !i_unit_hold) || i_map_valid);

  // Advance the write point in multi-plane order
  always_comb begin
    open_nxt    = open_r;
    sb_nxt      = sb_r;
    tracker_nxt = tracker_r;
    offset_nxt  = offset_r;
    page_nxt    = page_r;
    die_nxt     = die_r;
    plane_nxt   = plane_r;
    unit_nxt    = unit_r;
    if (i_open_grant) begin
      open_nxt    = 1'b1;
      sb_nxt      = i_open_sb;
      tracker_nxt = free_tracker;
      offset_nxt  = '0;
      page_nxt    = '0;
      die_nxt     = '0;
      plane_nxt   = '0;
      unit_nxt    = '0;
    end else if (place_any) begin
      offset_nxt = offset_r + 1'b1;
      unit_nxt   = unit_r + 1'b1;
      if (unit_r == UNIT_W'(UNITS_PER_PAGE - 1)) begin
        plane_nxt = (plane_r == PLANE_W'(PLANES - 1)) ? '0 : plane_r + 1'b1;
      end
      if (group_end) begin
        if (die_r == DIE_W'(DIES - 1)) begin
          die_nxt  = '0;
          page_nxt = page_r + 1'b1;
        end else begin
          die_nxt = die_r + 1'b1;
        end
      end
      if (sb_end || (place_void && group_end)) begin
        open_nxt   = 1'b0;
        offset_nxt = '0;
        page_nxt   = '0;
        die_nxt    = '0;
        plane_nxt  = '0;
        unit_nxt   = '0;
      end
    end else if (void_close) begin
      open_nxt   = 1'b0;
      offset_nxt = '0;
      page_nxt   = '0;
      die_nxt    = '0;
      plane_nxt  = '0;
      unit_nxt   = '0;
    end
  end

  // Fill the assembly and hand full groups on
  always_ff @(posedge i_clk) begin
    if (place_any) begin
      assembly_oob_r[position]       <= unit_oob;
      assembly_slot_r[position]      <= unit_slot;
      assembly_reference_r[position] <= unit_reference;
    end
    if (place_any && group_end) begin
      assembly_sb_r      <= sb_r;
      assembly_page_r    <= page_r;
      assembly_die_r     <= die_r;
      assembly_tracker_r <= tracker_r;
    end
    if (moving) begin
      ready_oob_r       <= assembly_oob_r;
      ready_slot_r      <= assembly_slot_r;
      ready_reference_r <= assembly_reference_r;
      ready_sb_r        <= assembly_sb_r;
      ready_page_r      <= assembly_page_r;
      ready_die_r       <= assembly_die_r;
      ready_tracker_r   <= assembly_tracker_r;
    end
  end

  // A group that carries a summary waits until the summary stream has been accepted
  assign o_group_valid = ready_valid_r && !(ready_summary_r && summary_wait_r);
  assign o_group_sb = ready_sb_r;
  assign o_group_page = ready_page_r;
  assign o_group_die = ready_die_r;
  assign o_group_tracker = ready_tracker_r;
  assign o_group_discard = failed[ready_tracker_r];

  for (genvar u = 0; u < DG_UNITS; u++) begin : g_group_unit
    assign o_group_oob[u]       = ready_oob_r[u];
    assign o_group_slot[u]      = ready_slot_r[u];
    assign o_group_reference[u] = ready_reference_r[u];
  end

  // Pad the open die group on request
  assign pad_ppa_match = i_pad_valid && (i_pad_sb == sb_r) && (i_pad_page == page_r) &&
      (i_pad_die == die_r);
  assign pad_hit = !write_failed && ((group_started && (i_pad_open_group || pad_ppa_match)) ||
      (place_data && i_unit_pad) || (place_map_first && i_map_pad));

  // Report placed map pages
  always_ff @(posedge i_clk) begin
    if (place_map_first) begin
      map_segment_r       <= i_map_segment;
      map_mslot_r         <= i_map_mslot;
      map_place_segment_r <= i_map_segment;
      map_place_mslot_r   <= i_map_mslot;
      map_place_forced_r  <= i_map_forced;
      map_place_ppa_r     <= o_unit_ppa;
    end
  end

  assign o_map_place_valid   = map_place_valid_r;
  assign o_map_place_segment = map_place_segment_r;
  assign o_map_place_mslot   = map_place_mslot_r;
  assign o_map_place_forced  = map_place_forced_r;
  assign o_map_place_ppa     = map_place_ppa_r;

  // Keep one tracker per superblock until it closes or retires
  cfl_alloc_track #(
      .STREAM  (STREAM),
      .TRACKERS(TRACKERS),
      .UNITS   (UNITS),
      .DG_UNITS(DG_UNITS)
  ) u_track (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_open_grant          (i_open_grant),
      .i_open_sb             (i_open_sb),
      .o_free_valid          (tracker_available),
      .o_free_tracker        (free_tracker),
      .i_write_open          (open_r),
      .i_write_tracker       (tracker_r),
      .i_place               (place_any),
      .i_group_end           (place_any && group_end),
      .i_sb_end              (place_any && sb_end),
      .i_issue_valid         (i_group_pop && i_group_issue),
      .i_issue_tracker       (ready_tracker_r),
      .i_done_valid          (i_done_valid),
      .i_done_tracker        (i_done_tracker),
      .i_done_park           (i_done_park),
      .i_done_failed         (i_done_failed),
      .i_done_group          (i_done_group),
      .i_replayed_valid      (i_replayed_valid),
      .i_replayed_tracker    (i_replayed_tracker),
      .i_cas_owed_valid      (i_cas_owed_valid),
      .i_cas_owed_tracker    (i_cas_owed_tracker),
      .i_cas_answered_valid  (i_cas_answered_valid),
      .i_cas_answered_tracker(i_cas_answered_tracker),
      .i_dir_owed_valid      (i_dir_owed_valid),
      .i_dir_owed_tracker    (i_dir_owed_tracker),
      .i_dir_answered_valid  (i_dir_answered_valid),
      .i_dir_answered_sb     (i_dir_answered_sb),
      .o_dir_answered_match  (o_dir_answered_match),
      .i_fail_valid          (i_fail_valid),
      .i_fail_tracker        (i_fail_tracker),
      .o_failed              (failed),
      .o_drained             (o_drained),
      .o_close_valid         (o_close_valid),
      .o_close_sb            (o_close_sb),
      .i_close_ready         (i_close_ready),
      .o_retire_valid        (o_retire_valid),
      .o_retire_sb           (o_retire_sb),
      .o_retire_end          (o_retire_end),
      .o_retire_fail_valid   (o_retire_fail_valid),
      .o_retire_fail_group   (o_retire_fail_group),
      .i_retire_ready        (i_retire_ready)
  );

  // Keep the P2L words of the open summary group
  cfl_alloc_p2l #(
      .STREAM(STREAM)
  ) u_p2l (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (place_real && !place_summary),
      .i_write_offset  (offset_r[GROUP_OFS_W-1:0]),
      .i_write_word    (unit_word),
      .i_start         (place_summary),
      .i_start_position(offset_r[GROUP_OFS_W-1:0]),
      .i_start_word    (summary_word(OOB_SUMMARY, LBA_W'({sb_r, group_index}))),
      .o_reading       (summary_reading),
      .o_summary_valid (o_summary_valid),
      .i_summary_ready (i_summary_ready),
      .o_summary_data  (o_summary_data),
      .o_summary_last  (o_summary_last)
  );

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r             <= 1'b0;
      sb_r               <= '0;
      tracker_r          <= '0;
      offset_r           <= '0;
      page_r             <= '0;
      die_r              <= '0;
      plane_r            <= '0;
      unit_r             <= '0;
      assembly_full_r    <= 1'b0;
      assembly_summary_r <= 1'b0;
      assembly_data_r    <= '0;
      ready_valid_r      <= 1'b0;
      ready_summary_r    <= 1'b0;
      pad_pending_r      <= 1'b0;
      pad_wait_r         <= '0;
      map_active_r       <= 1'b0;
      map_forced_r       <= 1'b0;
      map_unit_r         <= '0;
      map_place_valid_r  <= 1'b0;
      summary_wait_r     <= 1'b0;
      summary_busy_r     <= 1'b0;
    end else begin
      open_r    <= open_nxt;
      sb_r      <= sb_nxt;
      tracker_r <= tracker_nxt;
      offset_r  <= offset_nxt;
      page_r    <= page_nxt;
      die_r     <= die_nxt;
      plane_r   <= plane_nxt;
      unit_r    <= unit_nxt;

      // Assembly and ready register
      if (place_any && group_end) begin
        assembly_full_r    <= 1'b1;
        assembly_summary_r <= place_summary;
        assembly_data_r    <= '0;
      end else begin
        if (moving) begin
          assembly_full_r <= 1'b0;
        end
        assembly_data_r <= assembly_data_r + OPEN_UNITS_W'(place_data && !i_unit_redo);
      end
      if (moving) begin
        ready_valid_r   <= 1'b1;
        ready_summary_r <= assembly_summary_r;
      end else if (i_group_pop) begin
        ready_valid_r <= 1'b0;
      end

      // Padding ends with the die group
      pad_pending_r <= (pad_pending_r || pad_hit) && !(place_any && group_end) && !void_close;
      if (!pad_pending_r || place_data) begin
        pad_wait_r <= '0;
      end else if (!pad_due) begin
        pad_wait_r <= pad_wait_r + 1'b1;
      end

      // Units 1 to 3 of a map page follow unit 0
      if (place_void || void_close) begin
        map_active_r <= 1'b0;
      end else if (place_map_first && MAP_PAGE_WHOLE) begin
        map_active_r <= 1'b1;
        map_forced_r <= i_map_forced;
        map_unit_r   <= UNIT_W'(1);
      end else if (place_map_rest) begin
        map_unit_r <= map_unit_r + 1'b1;
        if (map_unit_r == UNIT_W'(UNITS_PER_PAGE - 1)) begin
          map_active_r <= 1'b0;
        end
      end
      map_place_valid_r <= place_map_first;

      // Summary
      if (place_summary) begin
        summary_wait_r <= 1'b1;
        summary_busy_r <= 1'b1;
      end
      if (i_summary_accepted) begin
        summary_wait_r <= 1'b0;
      end
      if (i_done_valid && i_done_summary) begin
        summary_busy_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [SB_W-1:0] issued_sb_r;
  int issued_group_r;
  logic issued_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_any_r <= 1'b0;
    end else if (i_group_pop) begin
      issued_any_r   <= 1'b1;
      issued_sb_r    <= ready_sb_r;
      issued_group_r <= int'(ready_page_r) * DIES + int'(ready_die_r);
    end
  end

  // Programs of one superblock leave in placement order
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_group_pop && issued_any_r && ready_sb_r ==
      issued_sb_r |-> int'(ready_page_r) * DIES + int'(ready_die_r) == issued_group_r + 1)
  else $error("cfl_alloc_stream %0d: die group issued out of placement order", STREAM);

  a_group_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_group_pop &&
      (!issued_any_r || ready_sb_r != issued_sb_r) |-> ready_page_r == '0 && ready_die_r == '0)
  else $error("cfl_alloc_stream %0d: superblock starts past its first die group", STREAM);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_group_pop |-> o_group_valid)
  else $error("cfl_alloc_stream %0d: pop without a ready group", STREAM);

  // Summary stream and P2L buffer
  a_open_on_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_open_grant |-> o_open_req)
  else $error("cfl_alloc_stream %0d: superblock granted without a request", STREAM);

  // Superblocks marked for retirement
  a_no_place_in_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) place_real |-> !failed[tracker_r])
  else
    $error(
        "cfl_alloc_stream %0d: unit placed in superblock %0d marked for retirement", STREAM, sb_r
    );

  a_void_only_when_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) place_void |-> failed[tracker_r] && !place_real)
  else $error("cfl_alloc_stream %0d: void unit in a live superblock", STREAM);

  // Padding
  a_pad_after_ready_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) place_pad && !(i_map_valid && map_needs_pad) |-> !i_map_valid && !data_waiting)
  else $error("cfl_alloc_stream %0d: pad placed ahead of a waiting unit", STREAM);

  a_pad_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(pad_wait_r) <= PAD_WAIT)
  else $error("cfl_alloc_stream %0d: pad wait count past its limit", STREAM);

  a_held_unit_fills_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) place_data && i_unit_hold |-> pad_pending_r && i_unit_pad_fill)
  else $error("cfl_alloc_stream %0d: held unit placed outside a padded die group", STREAM);

  // Map pages
  a_map_page_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) place_map_first && MAP_PAGE_WHOLE |-> unit_r == '0 && !plane_page_summary)
  else $error("cfl_alloc_stream %0d: map page not aligned to a plane page", STREAM);

  if (MAP_PAGE_WHOLE) begin : g_map_page_rest
    a_map_page_rest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) place_map_rest |-> unit_r == map_unit_r && unit_r != '0 && !sb_end)
    else $error("cfl_alloc_stream %0d: map page split across plane pages", STREAM);
  end else begin : g_map_page_unit
    a_map_page_unit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) !place_map_rest)
    else $error("cfl_alloc_stream %0d: map page of one unit placed in parts", STREAM);
  end

  a_map_page_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) map_active_r && !place_map_rest |-> !place_real && !i_open_grant)
  else $error("cfl_alloc_stream %0d: other unit placed inside a map page", STREAM);
`endif

endmodule
