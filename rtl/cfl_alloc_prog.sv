// Program issue and completion follow-up
module cfl_alloc_prog
  import cfl_pkg::*;
#(
    parameter int STREAMS_USED = 3,
    parameter int PLANES = 4,
    parameter int MAP_PAGE_UNITS = 4,
    parameter int TRACKER_W = 2,
    localparam int DG_UNITS = PLANES * UNITS_PER_PAGE
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Full die groups from the streams
    input  logic   [STREAMS_USED-1:0]                           i_group_valid,
    input  logic   [STREAMS_USED-1:0][     SB_W-1:0]            i_group_sb,
    input  logic   [STREAMS_USED-1:0][   PAGE_W-1:0]            i_group_page,
    input  logic   [STREAMS_USED-1:0][    DIE_W-1:0]            i_group_die,
    input  logic   [STREAMS_USED-1:0][TRACKER_W-1:0]            i_group_tracker,
    input  oob_t   [STREAMS_USED-1:0][ DG_UNITS-1:0]            i_group_oob,
    input  bslot_t [STREAMS_USED-1:0][ DG_UNITS-1:0]            i_group_slot,
    input  logic   [STREAMS_USED-1:0][ DG_UNITS-1:0][WBI_W-1:0] i_group_reference,
    output logic   [STREAMS_USED-1:0]                           o_group_pop,

    // Programs to the scheduler
    output logic      o_prog_valid,
    input  logic      i_prog_ready,
    output prog_req_t o_prog,
    input  logic      i_prog_evt_valid,
    input  prog_evt_t i_prog_evt,

    // Follow-up work
    output logic                   o_host_valid,
    input  logic                   i_host_ready,
    output logic [      WBI_W-1:0] o_host_wbi,
    output logic                   o_cas_owed_valid,
    output logic [  TRACKER_W-1:0] o_cas_owed_tracker,
    output logic                   o_done_valid,
    output logic [   STREAM_W-1:0] o_done_stream,
    output logic [  TRACKER_W-1:0] o_done_tracker,
    output logic                   o_done_summary,
    output logic                   o_map_done_valid,
    output logic [META_SLOT_W-1:0] o_map_done_mslot,
    output ppa_t                   o_map_done_ppa,
    output logic                   o_map_done_fail,

    // Events
    output logic       o_evt_prog_host,
    output logic       o_evt_prog_map,
    output logic       o_evt_prog_summary,
    output logic [4:0] o_evt_prog_pad_units,
    output logic       o_evt_prog_fail
);

  localparam int GIDS = 2 ** GID_W;
  localparam int POSITION_W = $clog2(DG_UNITS);
  localparam int DONE_PTR_W = GID_W + 1;
  localparam int SELECT_W = (STREAMS_USED > 1) ? $clog2(STREAMS_USED) : 1;

  typedef struct packed {
    logic [STREAM_W-1:0]            stream;
    logic [TRACKER_W-1:0]           tracker;
    logic [SB_W-1:0]                sb;
    logic [PAGE_W-1:0]              page;
    logic [DIE_W-1:0]               die;
    oob_kind_e [DG_UNITS-1:0]       kind;
    logic [DG_UNITS-1:0][WBI_W-1:0] references;
  } group_entry_t;

  typedef struct packed {
    logic [GID_W-1:0] gid;
    logic             fail;
  } done_entry_t;

  // Issue
  logic busy_r;
  logic [SELECT_W-1:0] select_r;
  logic [STREAM_W-1:0] select_stream;
  logic [STREAM_W-1:0] pick_stream;
  logic [PLANE_W-1:0] beat_r;
  logic [GID_W-1:0] gid_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SELECT_W-1:0] turn_r;
  logic [GIDS-1:0] gid_free_r;
  logic [GID_W-1:0] free_gid;
  logic [SELECT_W-1:0] pick;
  logic pick_valid;
  logic selected_valid;
  logic [SB_W-1:0] selected_sb;
  logic [PAGE_W-1:0] selected_page;
  logic [DIE_W-1:0] selected_die;
  bslot_t [DG_UNITS-1:0] selected_slot;
  oob_t [DG_UNITS-1:0] selected_oob;
  logic start;
  logic load;
  logic last_beat;
  logic [UNITS_PER_PAGE-1:0][PLANE_W+UNIT_W-1:0] unit_index;
  logic prog_valid_r;
  prog_req_t prog_r;
  group_entry_t start_entry;

  // Completion
  done_entry_t done_mem_r[GIDS];
  logic [DONE_PTR_W-1:0] done_wr_r;
  logic [DONE_PTR_W-1:0] done_rd_r;
  logic done_push;
  logic done_pop;
  done_entry_t done_head;
  logic read_valid_r;
  logic [GID_W-1:0] read_gid_r;
  logic read_fail_r;
  group_entry_t read_entry;
  logic next_valid_r;
  group_entry_t next_entry_r;
  logic [GID_W-1:0] next_gid_r;
  logic next_fail_r;
  logic next_take;
  logic current_valid_r;
  group_entry_t current_r;
  logic [GID_W-1:0] current_gid_r;
  logic current_fail_r;
  logic [DG_UNITS-1:0] work_r;
  logic [DG_UNITS-1:0] next_work;
  logic [DG_UNITS-1:0] work_after;
  logic [POSITION_W-1:0] work_position;
  logic work_host;
  logic work_map;
  logic step;
  logic finish;
  logic current_summary;
  logic [4:0] current_pads;

  // Event registers
  logic evt_host_r;
  logic evt_map_r;
  logic evt_summary_r;
  logic [4:0] evt_pads_r;
  logic evt_fail_r;
  logic map_done_valid_r;
  logic [META_SLOT_W-1:0] map_done_mslot_r;
  ppa_t map_done_ppa_r;
  logic map_done_fail_r;

  // Pick a stream in turn and a free group ID
  always_comb begin
    logic [SELECT_W-1:0] pick_any;
    logic [SELECT_W-1:0] pick_after;
    logic after_valid;
    pick_any = '0;
    pick_after = '0;
    after_valid = 1'b0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (i_group_valid[s]) begin
        pick_any = SELECT_W'(s);
      end
      if (i_group_valid[s] && (s >= int'(turn_r))) begin
        pick_after  = SELECT_W'(s);
        after_valid = 1'b1;
      end
    end
    pick = after_valid ? pick_after : pick_any;
  end

  assign pick_valid = |i_group_valid;

  always_comb begin
    free_gid = '0;
    for (int g = GIDS - 1; g >= 0; g--) begin
      if (gid_free_r[g]) begin
        free_gid = GID_W'(g);
      end
    end
  end

  // Widen stream numbers for the group table and the beats
  always_comb begin
    pick_stream = '0;
    pick_stream[SELECT_W-1:0] = pick;
    select_stream = '0;
    select_stream[SELECT_W-1:0] = select_r;
  end

  assign start = i_active && !busy_r && pick_valid && (|gid_free_r);

  // Record the group under its ID
  always_comb begin
    start_entry = '0;
    start_entry.stream = pick_stream;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (pick == SELECT_W'(s)) begin
        start_entry.tracker = i_group_tracker[s];
        start_entry.sb      = i_group_sb[s];
        start_entry.page    = i_group_page[s];
        start_entry.die     = i_group_die[s];
        for (int u = 0; u < DG_UNITS; u++) begin
          start_entry.kind[u]       = i_group_oob[s][u].kind;
          start_entry.references[u] = i_group_reference[s][u];
        end
      end
    end
  end

  // Follow the group being sent
  always_comb begin
    selected_valid = 1'b0;
    selected_sb    = '0;
    selected_page  = '0;
    selected_die   = '0;
    selected_slot  = '0;
    selected_oob   = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (select_r == SELECT_W'(s)) begin
        selected_valid = i_group_valid[s];
        selected_sb    = i_group_sb[s];
        selected_page  = i_group_page[s];
        selected_die   = i_group_die[s];
        selected_slot  = i_group_slot[s];
        selected_oob   = i_group_oob[s];
      end
    end
  end

  cfl_ram_1r1w #(
      .DEPTH(GIDS),
      .WIDTH($bits(group_entry_t))
  ) u_group_ram (
      .i_clk  (i_clk),
      .i_re   (done_pop),
      .i_raddr(done_head.gid),
      .o_rdata(read_entry),
      .i_we   (start),
      .i_waddr(free_gid),
      .i_wdata(start_entry)
  );

  // Send one beat per plane page
  always_comb begin
    for (int u = 0; u < UNITS_PER_PAGE; u++) begin
      unit_index[u] = {beat_r, 2'(u)};
    end
  end

  assign load = busy_r && (!prog_valid_r || i_prog_ready);
  assign last_beat = beat_r == PLANE_W'(PLANES - 1);
  assign o_prog_valid = prog_valid_r;
  assign o_prog = prog_r;

  always_comb begin
    for (int s = 0; s < STREAMS_USED; s++) begin
      o_group_pop[s] = load && last_beat && (select_r == SELECT_W'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      prog_r.gid    <= gid_r;
      prog_r.stream <= select_stream;
      prog_r.last   <= last_beat;
      prog_r.die    <= selected_die;
      prog_r.plane  <= beat_r;
      prog_r.sb     <= selected_sb;
      prog_r.page   <= selected_page;
      prog_r.seq    <= seq_r;
      for (int u = 0; u < UNITS_PER_PAGE; u++) begin
        prog_r.slot[u] <= selected_slot[unit_index[u][POSITION_W-1:0]];
        prog_r.oob[u]  <= selected_oob[unit_index[u][POSITION_W-1:0]];
      end
    end
  end

  // Queue program-done events
  assign done_push = i_prog_evt_valid && i_prog_evt.done;
  assign done_head = done_mem_r[done_rd_r[GID_W-1:0]];
  assign done_pop  = (done_rd_r != done_wr_r) && !read_valid_r && !next_valid_r;

  always_ff @(posedge i_clk) begin
    if (done_push) begin
      done_mem_r[done_wr_r[GID_W-1:0]] <= '{gid: i_prog_evt.gid, fail: i_prog_evt.fail};
    end
    if (done_pop) begin
      read_gid_r  <= done_head.gid;
      read_fail_r <= done_head.fail;
    end
    if (read_valid_r) begin
      next_entry_r <= read_entry;
      next_gid_r   <= read_gid_r;
      next_fail_r  <= read_fail_r;
    end
    if (next_take) begin
      current_r      <= next_entry_r;
      current_gid_r  <= next_gid_r;
      current_fail_r <= next_fail_r;
    end
  end

  // Host and map units need work of their own, one per cycle
  always_comb begin
    for (int u = 0; u < DG_UNITS; u++) begin
      next_work[u] = (next_entry_r.kind[u] == OOB_DATA) || (next_entry_r.kind[u] == OOB_MAP);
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

  assign work_host = (work_r != '0) && (current_r.kind[work_position] == OOB_DATA);
  assign work_map = (work_r != '0) && (current_r.kind[work_position] == OOB_MAP);
  assign o_host_valid = current_valid_r && work_host;
  assign o_host_wbi = current_r.references[work_position];
  assign step = current_valid_r && (work_r != '0) && (!work_host || i_host_ready);
  assign work_after = step ? (work_r & ~(DG_UNITS'(1) << work_position)) : work_r;
  assign finish = current_valid_r && (work_after == '0);
  assign next_take = next_valid_r && (!current_valid_r || finish);

  assign o_cas_owed_valid = step && work_host;
  assign o_cas_owed_tracker = current_r.tracker;
  assign o_done_valid = finish;
  assign o_done_stream = current_r.stream;
  assign o_done_tracker = current_r.tracker;
  assign o_done_summary = current_summary;

  // Count pads and find the summary of the finished group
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

  // Report map pages and events
  always_ff @(posedge i_clk) begin
    if (step && work_map) begin
      map_done_mslot_r <= current_r.references[work_position][META_SLOT_W-1:0];
      map_done_ppa_r <= '{
          sb: current_r.sb,
          page: current_r.page,
          die: current_r.die,
          plane: PLANE_W'(work_position >> UNIT_W),
          unit: UNIT_W'(work_position)
      };
      map_done_fail_r <= current_fail_r;
    end
  end

  assign o_map_done_valid = map_done_valid_r;
  assign o_map_done_mslot = map_done_mslot_r;
  assign o_map_done_ppa = map_done_ppa_r;
  assign o_map_done_fail = map_done_fail_r;
  assign o_evt_prog_host = evt_host_r;
  assign o_evt_prog_map = evt_map_r;
  assign o_evt_prog_summary = evt_summary_r;
  assign o_evt_prog_pad_units = evt_pads_r;
  assign o_evt_prog_fail = evt_fail_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= 1'b0;
      select_r         <= '0;
      beat_r           <= '0;
      gid_r            <= '0;
      seq_r            <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      turn_r           <= '0;
      gid_free_r       <= '1;
      prog_valid_r     <= 1'b0;
      done_wr_r        <= '0;
      done_rd_r        <= '0;
      read_valid_r     <= 1'b0;
      next_valid_r     <= 1'b0;
      current_valid_r  <= 1'b0;
      work_r           <= '0;
      evt_host_r       <= 1'b0;
      evt_map_r        <= 1'b0;
      evt_summary_r    <= 1'b0;
      evt_pads_r       <= '0;
      evt_fail_r       <= 1'b0;
      map_done_valid_r <= 1'b0;
    end else begin
      // Issue
      if (start) begin
        busy_r   <= 1'b1;
        select_r <= pick;
        beat_r   <= '0;
        gid_r    <= free_gid;
        turn_r   <= (32'(pick) == STREAMS_USED - 1) ? '0 : pick + 1'b1;
      end else if (load) begin
        beat_r <= beat_r + 1'b1;
        if (last_beat) begin
          busy_r <= 1'b0;
          seq_r  <= seq_r + 1'b1;
        end
      end
      if (load) begin
        prog_valid_r <= 1'b1;
      end else if (i_prog_ready) begin
        prog_valid_r <= 1'b0;
      end
      for (int g = 0; g < GIDS; g++) begin
        if (start && free_gid == GID_W'(g)) begin
          gid_free_r[g] <= 1'b0;
        end else if (finish && current_gid_r == GID_W'(g)) begin
          gid_free_r[g] <= 1'b1;
        end
      end

      // Completion
      done_wr_r <= done_wr_r + DONE_PTR_W'(done_push);
      done_rd_r <= done_rd_r + DONE_PTR_W'(done_pop);
      read_valid_r <= done_pop;
      if (read_valid_r) begin
        next_valid_r <= 1'b1;
      end else if (next_take) begin
        next_valid_r <= 1'b0;
      end
      if (next_take) begin
        current_valid_r <= 1'b1;
        work_r          <= next_work;
      end else begin
        if (finish) begin
          current_valid_r <= 1'b0;
        end
        work_r <= work_after;
      end

      // Events count units of programs that succeeded
      evt_host_r <= step && work_host && !current_fail_r;
      evt_map_r <= step && work_map && !current_fail_r;
      evt_summary_r <= finish && current_summary && !current_fail_r;
      evt_pads_r <= (finish && !current_fail_r) ? current_pads : '0;
      evt_fail_r <= finish && current_fail_r;
      map_done_valid_r <= step && work_map &&
          ((MAP_PAGE_UNITS == 1) || (work_position[UNIT_W-1:0] == '0));
    end
  end

`ifndef SYNTHESIS
  logic [  GIDS-1:0] done_seen_r;
  logic [  SB_W-1:0] held_sb_r;
  logic [PAGE_W-1:0] held_page_r;
  logic [ DIE_W-1:0] held_die_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r <= '0;
    end else begin
      for (int g = 0; g < GIDS; g++) begin
        if (done_push && i_prog_evt.gid == GID_W'(g)) begin
          done_seen_r[g] <= 1'b1;
        end else if (finish && current_gid_r == GID_W'(g)) begin
          done_seen_r[g] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      held_sb_r   <= start_entry.sb;
      held_page_r <= start_entry.page;
      held_die_r  <= start_entry.die;
    end
  end

  // Program events
  a_event_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prog_evt_valid |-> !gid_free_r[i_prog_evt.gid])
  else $error("cfl_alloc_prog: program event for group %0d not in flight", i_prog_evt.gid);

  a_single_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_push |-> !done_seen_r[i_prog_evt.gid])
  else $error("cfl_alloc_prog: second program done for group %0d", i_prog_evt.gid);

  // Program failure handling is not built yet, so none may occur
  a_no_program_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_push && i_prog_evt.fail))
  else $error("cfl_alloc_prog: program of group %0d failed", i_prog_evt.gid);

  a_done_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (done_wr_r - done_rd_r) <= DONE_PTR_W'(GIDS))
  else $error("cfl_alloc_prog: done queue overflow");

  // Only the host stream carries data until relocations are placed
  a_data_in_host_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      current_valid_r && work_host |-> current_r.stream == '0)
  else $error("cfl_alloc_prog: data unit in stream %0d", current_r.stream);

  // Groups and beats
  a_group_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> selected_valid && selected_sb == held_sb_r && selected_page == held_page_r &&
      selected_die == held_die_r)
  else $error("cfl_alloc_prog: stream %0d changed its group mid-issue", select_r);

  a_prog_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_valid && !i_prog_ready |=> o_prog_valid && $stable(
      o_prog
  ))
  else $error("cfl_alloc_prog: program beat changed before it was taken");
`endif

endmodule
