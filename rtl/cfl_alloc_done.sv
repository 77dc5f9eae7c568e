// Program completion, failure recovery and relocation events
module cfl_alloc_done
  import cfl_pkg::*;
#(
    parameter int STREAMS_USED = 4,
    parameter int PLANES = 4,
    parameter int MAP_PAGE_UNITS = 4,
    parameter int TRACKERS = 4,
    localparam int TRACKER_W = $clog2(TRACKERS),
    localparam int DG_UNITS = PLANES * UNITS_PER_PAGE,
    localparam int PAD_UNITS_W = $clog2(MAX_PLANES * UNITS_PER_PAGE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Group records from issue
    input  logic                                 i_record_valid,
    input  logic                                 i_record_discard,
    input  logic      [    GID_W-1:0]            i_record_gid,
    input  logic      [ STREAM_W-1:0]            i_record_stream,
    input  logic      [TRACKER_W-1:0]            i_record_tracker,
    input  logic      [     SB_W-1:0]            i_record_sb,
    input  logic      [   PAGE_W-1:0]            i_record_page,
    input  logic      [    DIE_W-1:0]            i_record_die,
    input  oob_kind_e [ DG_UNITS-1:0]            i_record_kind,
    input  logic      [ DG_UNITS-1:0][WBI_W-1:0] i_record_reference,
    output logic                                 o_gid_free_valid,
    output logic      [    GID_W-1:0]            o_gid_free,

    // Program events
    input logic      i_prog_evt_valid,
    input prog_evt_t i_prog_evt,

    // Superblocks marked for retirement
    output logic                             o_fail_valid,
    output logic [             STREAM_W-1:0] o_fail_stream,
    output logic [            TRACKER_W-1:0] o_fail_tracker,
    input  logic [STREAMS_USED*TRACKERS-1:0] i_drained,

    // Host units programmed
    output logic                 o_host_valid,
    input  logic                 i_host_ready,
    output logic [    WBI_W-1:0] o_host_wbi,
    output logic                 o_cas_owed_valid,
    output logic [TRACKER_W-1:0] o_cas_owed_tracker,

    // Map pages programmed, each owing a directory update
    output logic                 o_dir_owed_valid,
    output logic [ STREAM_W-1:0] o_dir_owed_stream,
    output logic [TRACKER_W-1:0] o_dir_owed_tracker,

    // Groups finished
    output logic                 o_done_valid,
    output logic [ STREAM_W-1:0] o_done_stream,
    output logic [TRACKER_W-1:0] o_done_tracker,
    output logic                 o_done_summary,
    output logic                 o_done_park,
    output logic                 o_done_failed,
    output logic [   PAGE_W-1:0] o_done_page,
    output logic [    DIE_W-1:0] o_done_die,
    output logic                 o_replayed_valid,
    output logic [ STREAM_W-1:0] o_replayed_stream,
    output logic [TRACKER_W-1:0] o_replayed_tracker,

    // Map pages programmed
    output logic                   o_map_done_valid,
    output logic [META_SLOT_W-1:0] o_map_done_mslot,
    output ppa_t                   o_map_done_ppa,

    // Units to place again
    output logic                   o_redo_host_valid,
    output logic [      WBI_W-1:0] o_redo_host_wbi,
    output logic                   o_redo_host_last,
    output logic                   o_redo_map_valid,
    output logic [META_SLOT_W-1:0] o_redo_map_mslot,
    output logic                   o_redo_map_last,

    // Relocation events
    input  logic                       i_placed_valid,
    input  logic       [GC_PEND_W-1:0] i_placed_tag,
    input  ppa_t                       i_placed_ppa,
    output logic                       o_reloc_evt_valid,
    output reloc_evt_t                 o_reloc_evt,

    // Events
    output logic                   o_evt_prog_host,
    output logic                   o_evt_prog_gc,
    output logic                   o_evt_prog_map,
    output logic                   o_evt_prog_summary,
    output logic [PAD_UNITS_W-1:0] o_evt_prog_pad_units,
    output logic                   o_evt_prog_fail
);

  localparam int GIDS = 2 ** GID_W;
  localparam int POSITION_W = $clog2(DG_UNITS);
  localparam int QUEUE_DEPTH = 2 * GIDS;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int EVT_DEPTH = 4;
  localparam int EVT_PTR_W = $clog2(EVT_DEPTH) + 1;
  localparam logic [STREAM_W-1:0] HOST_STREAM = '0;

  typedef struct packed {
    logic [STREAM_W-1:0]            stream;
    logic [TRACKER_W-1:0]           tracker;
    logic [SB_W-1:0]                sb;
    logic [PAGE_W-1:0]              page;
    logic [DIE_W-1:0]               die;
    oob_kind_e [DG_UNITS-1:0]       kind;
    logic [DG_UNITS-1:0][WBI_W-1:0] references;
  } group_entry_t;

  // Work on one group: data taken, program done, a failed or dropped group
  // set aside, or a set-aside group placed again
  typedef enum logic [1:0] {
    OP_TAKEN  = 2'd0,
    OP_DONE   = 2'd1,
    OP_PARK   = 2'd2,
    OP_REPLAY = 2'd3
  } op_e;

  typedef struct packed {
    logic [GID_W-1:0] gid;
    op_e              op;
    logic             discard;
  } queue_entry_t;

  // Per group ID
  logic [GIDS-1:0] has_reloc_r;
  logic [GIDS-1:0] taken_seen_r;
  logic [GIDS-1:0] parked_r;
  logic [STREAM_W-1:0] gid_stream_r[GIDS];
  logic [TRACKER_W-1:0] gid_tracker_r[GIDS];
  group_entry_t record_entry;
  logic record_reloc;

  // Event queue
  queue_entry_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic event_push;
  logic discard_push;
  logic [QUEUE_PTR_W-2:0] discard_index;
  queue_entry_t event_entry;
  queue_entry_t queue_head;

  // Read and staging
  logic [GIDS-1:0] replay_candidate;
  logic [GID_W-1:0] replay_gid;
  logic slot_free;
  logic replay_go;
  logic event_go;
  logic [GID_W-1:0] read_gid;
  logic read_valid_r;
  logic [GID_W-1:0] read_gid_r;
  op_e read_op_r;
  logic read_discard_r;
  group_entry_t read_entry;
  logic next_valid_r;
  group_entry_t next_entry_r;
  logic [GID_W-1:0] next_gid_r;
  op_e next_op_r;
  logic next_discard_r;
  logic [DG_UNITS-1:0] next_reloc;
  logic [DG_UNITS-1:0] next_main;
  logic next_taken_known;
  logic next_taken_pass;
  logic next_take;

  // Current group
  logic current_valid_r;
  group_entry_t current_r;
  logic [GID_W-1:0] current_gid_r;
  op_e current_op_r;
  logic current_discard_r;
  logic phase_taken_r;
  logic [DG_UNITS-1:0] work_r;
  logic [DG_UNITS-1:0] main_work_r;
  logic [DG_UNITS-1:0] work_after;
  logic [DG_UNITS-1:0] host_mask;
  logic [DG_UNITS-1:0] map_mask;
  logic [POSITION_W-1:0] work_position;
  oob_kind_e work_kind;
  logic work_host;
  logic work_reloc;
  logic work_map;
  logic work_map_first;
  logic emits_event;
  logic host_wait;
  logic step;
  logic pass_end;
  logic set_taken;
  logic finish;
  logic current_summary;
  logic [PAD_UNITS_W-1:0] current_pads;

  // Relocation event queue
  reloc_evt_t evt_r[EVT_DEPTH];
  logic [EVT_PTR_W-1:0] evt_wr_r;
  logic [EVT_PTR_W-1:0] evt_rd_r;
  logic [EVT_PTR_W-1:0] evt_count;
  logic evt_room;
  logic evt_push;
  logic evt_pop;
  reloc_evt_t evt_new;

  // Output registers
  logic fail_valid_r;
  logic [STREAM_W-1:0] fail_stream_r;
  logic [TRACKER_W-1:0] fail_tracker_r;
  logic map_done_valid_r;
  logic [META_SLOT_W-1:0] map_mslot_r;
  ppa_t map_done_ppa_r;
  logic redo_host_valid_r;
  logic [WBI_W-1:0] redo_host_wbi_r;
  logic redo_host_last_r;
  logic redo_map_valid_r;
  logic redo_map_last_r;
  logic evt_host_r;
  logic evt_gc_r;
  logic evt_map_r;
  logic evt_summary_r;
  logic [PAD_UNITS_W-1:0] evt_pads_r;
  logic evt_fail_r;

  if (GC_PEND_W > WBI_W) begin : g_bad_tag
    $error("cfl_alloc_done keeps relocation tags in write-buffer index fields");
  end

  // Record each group under its ID
  always_comb begin
    record_entry.stream     = i_record_stream;
    record_entry.tracker    = i_record_tracker;
    record_entry.sb         = i_record_sb;
    record_entry.page       = i_record_page;
    record_entry.die        = i_record_die;
    record_entry.kind       = i_record_kind;
    record_entry.references = i_record_reference;
    record_reloc            = 1'b0;
    for (int u = 0; u < DG_UNITS; u++) begin
      if ((i_record_kind[u] == OOB_DATA) && (i_record_stream != HOST_STREAM)) begin
        record_reloc = 1'b1;
      end
    end
  end

  cfl_ram_1r1w #(
      .DEPTH(GIDS),
      .WIDTH($bits(group_entry_t))
  ) u_group_ram (
      .i_clk  (i_clk),
      .i_re   (replay_go || event_go),
      .i_raddr(read_gid),
      .o_rdata(read_entry),
      .i_we   (i_record_valid),
      .i_waddr(i_record_gid),
      .i_wdata(record_entry)
  );

  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      gid_stream_r[i_record_gid]  <= i_record_stream;
      gid_tracker_r[i_record_gid] <= i_record_tracker;
    end
  end

  // Mark the superblock of a failed program at once
  always_ff @(posedge i_clk) begin
    fail_stream_r  <= gid_stream_r[i_prog_evt.gid];
    fail_tracker_r <= gid_tracker_r[i_prog_evt.gid];
  end

  assign o_fail_valid = fail_valid_r;
  assign o_fail_stream = fail_stream_r;
  assign o_fail_tracker = fail_tracker_r;

  // Queue program events and dropped groups. Data taken matters only to
  // groups with relocations.
  assign event_push = i_prog_evt_valid && (i_prog_evt.done || has_reloc_r[i_prog_evt.gid]);
  assign discard_push = i_record_valid && i_record_discard;
  assign discard_index = queue_wr_r[QUEUE_PTR_W-2:0] + (QUEUE_PTR_W - 1)'(event_push);

  always_comb begin
    event_entry.gid = i_prog_evt.gid;
    event_entry.discard = 1'b0;
    if (!i_prog_evt.done) begin
      event_entry.op = OP_TAKEN;
    end else if (i_prog_evt.fail) begin
      event_entry.op = OP_PARK;
    end else begin
      event_entry.op = OP_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_push) begin
      queue_r[queue_wr_r[QUEUE_PTR_W-2:0]] <= event_entry;
    end
    if (discard_push) begin
      queue_r[discard_index] <= '{gid: i_record_gid, op: OP_PARK, discard: 1'b1};
    end
  end

  assign queue_head = queue_r[queue_rd_r[QUEUE_PTR_W-2:0]];

  // Replay a set-aside group once its superblock has drained
  always_comb begin
    for (int g = 0; g < GIDS; g++) begin
      replay_candidate[g] = 1'b0;
      for (int s = 0; s < STREAMS_USED; s++) begin
        if (gid_stream_r[g] == STREAM_W'(s)) begin
          replay_candidate[g] = parked_r[g] && i_drained[s*TRACKERS+int'(gid_tracker_r[g])];
        end
      end
    end
  end

  always_comb begin
    replay_gid = '0;
    for (int g = GIDS - 1; g >= 0; g--) begin
      if (replay_candidate[g]) begin
        replay_gid = GID_W'(g);
      end
    end
  end

  assign slot_free = !read_valid_r && !next_valid_r;
  assign replay_go = slot_free && (|replay_candidate);
  assign event_go  = slot_free && !(|replay_candidate) && (queue_rd_r != queue_wr_r);
  assign read_gid  = replay_go ? replay_gid : queue_head.gid;

  always_ff @(posedge i_clk) begin
    if (replay_go || event_go) begin
      read_gid_r     <= read_gid;
      read_op_r      <= replay_go ? OP_REPLAY : queue_head.op;
      read_discard_r <= !replay_go && queue_head.discard;
    end
    if (read_valid_r) begin
      next_entry_r   <= read_entry;
      next_gid_r     <= read_gid_r;
      next_op_r      <= read_op_r;
      next_discard_r <= read_discard_r;
    end
  end

  // Choose the units of the next group that need work
  always_comb begin
    for (int u = 0; u < DG_UNITS; u++) begin
      logic data;
      logic map;
      data = next_entry_r.kind[u] == OOB_DATA;
      map = next_entry_r.kind[u] == OOB_MAP;
      next_reloc[u] = data && (next_entry_r.stream != HOST_STREAM);
      case (next_op_r)
        OP_TAKEN: next_main[u] = next_reloc[u];
        OP_DONE: next_main[u] = data || map;
        OP_REPLAY:
        next_main[u] = data || (map && ((MAP_PAGE_UNITS == 1) || (u % UNITS_PER_PAGE == 0)));
        default: next_main[u] = 1'b0;
      endcase
    end
  end

  // A program done without data taken first reports its relocations taken
  assign next_taken_known = taken_seen_r[next_gid_r] || (set_taken && (current_gid_r == next_gid_r));
  assign next_taken_pass = (next_op_r == OP_TAKEN) ||
      (((next_op_r == OP_DONE) || (next_op_r == OP_REPLAY)) && (|next_reloc) && !next_taken_known);

  always_ff @(posedge i_clk) begin
    if (next_take) begin
      current_r         <= next_entry_r;
      current_gid_r     <= next_gid_r;
      current_op_r      <= next_op_r;
      current_discard_r <= next_discard_r;
      main_work_r       <= next_main;
    end
  end

  // Step through the current group one unit a cycle
  always_comb begin
    for (int u = 0; u < DG_UNITS; u++) begin
      host_mask[u] = (current_r.kind[u] == OOB_DATA) && (current_r.stream == HOST_STREAM);
      map_mask[u]  = current_r.kind[u] == OOB_MAP;
    end
  end

  always_comb begin
    work_position = '0;
    for (int u = DG_UNITS - 1; u >= 0; u--) begin
      if (work_r[u]) begin
        work_position = POSITION_W'(u);
      end
    end
  end

  assign work_kind = current_r.kind[work_position];
  assign work_host = (work_kind == OOB_DATA) && (current_r.stream == HOST_STREAM);
  assign work_reloc = (work_kind == OOB_DATA) && (current_r.stream != HOST_STREAM);
  assign work_map = work_kind == OOB_MAP;
  assign work_map_first = work_map && ((MAP_PAGE_UNITS == 1) || (work_position[UNIT_W-1:0] == '0));

  assign emits_event = phase_taken_r ||
      (work_reloc && ((current_op_r == OP_DONE) || (current_op_r == OP_REPLAY)));
  assign host_wait = !phase_taken_r && (current_op_r == OP_DONE) && work_host && !i_host_ready;
  assign step = current_valid_r && (work_r != '0) && !(emits_event && !evt_room) && !host_wait;
  assign work_after = step ? (work_r & ~(DG_UNITS'(1) << work_position)) : work_r;
  assign pass_end = current_valid_r && (work_after == '0);
  assign set_taken = pass_end && phase_taken_r;
  assign finish = pass_end && (!phase_taken_r || (current_op_r == OP_TAKEN));
  assign next_take = next_valid_r && (!current_valid_r || finish);

  assign o_host_valid = current_valid_r && (work_r != '0) && !phase_taken_r &&
      (current_op_r == OP_DONE) && work_host;
  assign o_host_wbi = current_r.references[work_position];
  assign o_cas_owed_valid = step && !phase_taken_r && (current_op_r == OP_DONE) && work_host;
  assign o_cas_owed_tracker = current_r.tracker;
  assign o_dir_owed_valid = step && !phase_taken_r && (current_op_r == OP_DONE) && work_map_first;
  assign o_dir_owed_stream = current_r.stream;
  assign o_dir_owed_tracker = current_r.tracker;

  // Report finished groups
  assign o_done_valid = finish && ((current_op_r == OP_DONE) || (current_op_r == OP_PARK));
  assign o_done_stream = current_r.stream;
  assign o_done_tracker = current_r.tracker;
  assign o_done_summary = current_summary;
  assign o_done_park = current_op_r == OP_PARK;
  assign o_done_failed = !current_discard_r;
  assign o_done_page = current_r.page;
  assign o_done_die = current_r.die;
  assign o_replayed_valid = finish && (current_op_r == OP_REPLAY);
  assign o_replayed_stream = current_r.stream;
  assign o_replayed_tracker = current_r.tracker;
  assign o_gid_free_valid = finish && ((current_op_r == OP_DONE) || (current_op_r == OP_REPLAY));
  assign o_gid_free = current_gid_r;

  // Count pads and find the summary of the current group
  always_comb begin
    current_summary = 1'b0;
    current_pads = '0;
    for (int u = 0; u < DG_UNITS; u++) begin
      if (current_r.kind[u] == OOB_SUMMARY) begin
        current_summary = 1'b1;
      end
      if (current_r.kind[u] == OOB_PAD) begin
        current_pads = current_pads + 1'b1;
      end
    end
  end

  // Queue relocation events behind placements, which go out first
  assign evt_new = '{
          tag: current_r.references[work_position],
          kind: phase_taken_r ? RELOC_TAKEN : RELOC_DONE,
          ppa: '0,
          fail: !phase_taken_r && (current_op_r == OP_REPLAY)
      };

  assign evt_count = evt_wr_r - evt_rd_r;
  assign evt_room = int'(evt_count) < EVT_DEPTH;
  assign evt_push = step && emits_event;
  assign evt_pop = !i_placed_valid && (evt_count != '0);
  assign o_reloc_evt_valid = i_placed_valid || (evt_count != '0);

  always_comb begin
    o_reloc_evt = evt_r[evt_rd_r[EVT_PTR_W-2:0]];
    if (i_placed_valid) begin
      o_reloc_evt = '{tag: i_placed_tag, kind: RELOC_PLACED, ppa: i_placed_ppa, fail: 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_push) begin
      evt_r[evt_wr_r[EVT_PTR_W-2:0]] <= evt_new;
    end
  end

  // Report map pages and units to place again
  always_ff @(posedge i_clk) begin
    if (step && work_map_first) begin
      map_mslot_r <= current_r.references[work_position][META_SLOT_W-1:0];
      map_done_ppa_r <= '{
          sb: current_r.sb,
          page: current_r.page,
          die: current_r.die,
          plane: PLANE_W'(work_position >> UNIT_W),
          unit: UNIT_W'(work_position)
      };
      redo_map_last_r <= (work_after & map_mask) == '0;
    end
    if (step && work_host) begin
      redo_host_wbi_r  <= current_r.references[work_position];
      redo_host_last_r <= (work_after & host_mask) == '0;
    end
  end

  assign o_map_done_valid = map_done_valid_r;
  assign o_map_done_mslot = map_mslot_r;
  assign o_map_done_ppa = map_done_ppa_r;
  assign o_redo_host_valid = redo_host_valid_r;
  assign o_redo_host_wbi = redo_host_wbi_r;
  assign o_redo_host_last = redo_host_last_r;
  assign o_redo_map_valid = redo_map_valid_r;
  assign o_redo_map_mslot = map_mslot_r;
  assign o_redo_map_last = redo_map_last_r;
  assign o_evt_prog_host = evt_host_r;
  assign o_evt_prog_gc = evt_gc_r;
  assign o_evt_prog_map = evt_map_r;
  assign o_evt_prog_summary = evt_summary_r;
  assign o_evt_prog_pad_units = evt_pads_r;
  assign o_evt_prog_fail = evt_fail_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_reloc_r       <= '0;
      taken_seen_r      <= '0;
      parked_r          <= '0;
      queue_wr_r        <= '0;
      queue_rd_r        <= '0;
      read_valid_r      <= 1'b0;
      next_valid_r      <= 1'b0;
      current_valid_r   <= 1'b0;
      phase_taken_r     <= 1'b0;
      work_r            <= '0;
      evt_wr_r          <= '0;
      evt_rd_r          <= '0;
      fail_valid_r      <= 1'b0;
      map_done_valid_r  <= 1'b0;
      redo_host_valid_r <= 1'b0;
      redo_map_valid_r  <= 1'b0;
      evt_host_r        <= 1'b0;
      evt_gc_r          <= 1'b0;
      evt_map_r         <= 1'b0;
      evt_summary_r     <= 1'b0;
      evt_pads_r        <= '0;
      evt_fail_r        <= 1'b0;
    end else begin
      // Per group ID
      for (int g = 0; g < GIDS; g++) begin
        if (i_record_valid && (i_record_gid == GID_W'(g))) begin
          has_reloc_r[g]  <= record_reloc;
          taken_seen_r[g] <= 1'b0;
        end else if (set_taken && (current_gid_r == GID_W'(g))) begin
          taken_seen_r[g] <= 1'b1;
        end
        if (finish && (current_op_r == OP_PARK) && (current_gid_r == GID_W'(g))) begin
          parked_r[g] <= 1'b1;
        end else if (replay_go && (replay_gid == GID_W'(g))) begin
          parked_r[g] <= 1'b0;
        end
      end
      fail_valid_r <= i_prog_evt_valid && i_prog_evt.done && i_prog_evt.fail;

      // Queue and staging
      queue_wr_r   <= queue_wr_r + QUEUE_PTR_W'(event_push) + QUEUE_PTR_W'(discard_push);
      queue_rd_r   <= queue_rd_r + QUEUE_PTR_W'(event_go);
      read_valid_r <= replay_go || event_go;
      if (read_valid_r) begin
        next_valid_r <= 1'b1;
      end else if (next_take) begin
        next_valid_r <= 1'b0;
      end

      // Current group
      if (next_take) begin
        current_valid_r <= 1'b1;
        phase_taken_r   <= next_taken_pass;
        work_r          <= next_taken_pass ? next_reloc : next_main;
      end else begin
        if (finish) begin
          current_valid_r <= 1'b0;
        end
        if (set_taken && !finish) begin
          phase_taken_r <= 1'b0;
          work_r        <= main_work_r;
        end else begin
          work_r <= work_after;
        end
      end

      // Relocation events
      evt_wr_r <= evt_wr_r + EVT_PTR_W'(evt_push);
      evt_rd_r <= evt_rd_r + EVT_PTR_W'(evt_pop);

      // Follow-up work and counted events
      map_done_valid_r <= step && !phase_taken_r && (current_op_r == OP_DONE) && work_map_first;
      redo_host_valid_r <= step && !phase_taken_r && (current_op_r == OP_REPLAY) && work_host;
      redo_map_valid_r <= step && !phase_taken_r && (current_op_r == OP_REPLAY) && work_map_first;
      evt_host_r <= step && !phase_taken_r && (current_op_r == OP_DONE) && work_host;
      evt_gc_r <= step && !phase_taken_r && (current_op_r == OP_DONE) && work_reloc;
      evt_map_r <= step && !phase_taken_r && (current_op_r == OP_DONE) && work_map;
      evt_summary_r <= finish && (current_op_r == OP_DONE) && current_summary;
      evt_pads_r <= (finish && (current_op_r == OP_DONE)) ? current_pads : '0;
      evt_fail_r <= finish && (current_op_r == OP_PARK) && !current_discard_r;
    end
  end

`ifndef SYNTHESIS
  logic [GIDS-1:0] in_flight_r;
  logic [GIDS-1:0] done_seen_r;
  logic [GIDS-1:0] taken_event_r;
  logic [QUEUE_PTR_W-1:0] queue_count;

  assign queue_count = queue_wr_r - queue_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r   <= '0;
      done_seen_r   <= '0;
      taken_event_r <= '0;
    end else begin
      for (int g = 0; g < GIDS; g++) begin
        if (i_record_valid && (i_record_gid == GID_W'(g))) begin
          in_flight_r[g]   <= !i_record_discard;
          done_seen_r[g]   <= 1'b0;
          taken_event_r[g] <= 1'b0;
        end else if (i_prog_evt_valid && (i_prog_evt.gid == GID_W'(g))) begin
          if (i_prog_evt.done) begin
            in_flight_r[g] <= 1'b0;
            done_seen_r[g] <= 1'b1;
          end else begin
            taken_event_r[g] <= 1'b1;
          end
        end
      end
    end
  end

  // Program events
  a_event_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_evt_valid |-> in_flight_r[i_prog_evt.gid])
  else $error("cfl_alloc_done: program event for group %0d not in flight", i_prog_evt.gid);

  a_single_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_evt_valid && i_prog_evt.done |-> !done_seen_r[i_prog_evt.gid])
  else $error("cfl_alloc_done: second program done for group %0d", i_prog_evt.gid);

  a_single_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_evt_valid && !i_prog_evt.done |-> !taken_event_r[i_prog_evt.gid])
  else $error("cfl_alloc_done: second data taken for group %0d", i_prog_evt.gid);

  // Queues
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(queue_count) <= QUEUE_DEPTH)
  else $error("cfl_alloc_done: event queue overflow");

  a_evt_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(evt_count) <= EVT_DEPTH)
  else $error("cfl_alloc_done: relocation event queue overflow");

  // Recovery
  a_park_not_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) finish && current_op_r == OP_PARK |-> !parked_r[current_gid_r])
  else $error("cfl_alloc_done: group %0d set aside twice", current_gid_r);

  a_replay_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) replay_go |-> parked_r[replay_gid])
  else $error("cfl_alloc_done: replay of group %0d that was not set aside", replay_gid);

  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) set_taken |-> !taken_seen_r[current_gid_r])
  else $error("cfl_alloc_done: relocations of group %0d reported taken twice", current_gid_r);

  a_no_work_in_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) current_valid_r && current_op_r == OP_PARK |-> work_r == '0)
  else $error("cfl_alloc_done: set-aside group %0d has unit work", current_gid_r);

  a_host_done_in_host_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_host_valid |-> current_r.stream == HOST_STREAM)
  else $error("cfl_alloc_done: host unit in stream %0d", current_r.stream);
`endif

endmodule
