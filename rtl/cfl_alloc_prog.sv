// Program issue
module cfl_alloc_prog
  import cfl_pkg::*;
#(
    parameter int STREAMS_USED = 4,
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int TRACKER_W = 2,
    localparam int DG_UNITS = PLANES * UNITS_PER_PAGE
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Full die groups from the streams
    input  logic   [STREAMS_USED-1:0]                           i_group_valid,
    input  logic   [STREAMS_USED-1:0]                           i_group_discard,
    input  logic   [STREAMS_USED-1:0][     SB_W-1:0]            i_group_sb,
    input  logic   [STREAMS_USED-1:0][   PAGE_W-1:0]            i_group_page,
    input  logic   [STREAMS_USED-1:0][    DIE_W-1:0]            i_group_die,
    input  logic   [STREAMS_USED-1:0][TRACKER_W-1:0]            i_group_tracker,
    input  oob_t   [STREAMS_USED-1:0][ DG_UNITS-1:0]            i_group_oob,
    input  bslot_t [STREAMS_USED-1:0][ DG_UNITS-1:0]            i_group_slot,
    input  logic   [STREAMS_USED-1:0][ DG_UNITS-1:0][WBI_W-1:0] i_group_reference,
    output logic   [STREAMS_USED-1:0]                           o_group_pop,
    output logic                                                o_group_discard,

    // Programs to the scheduler
    output logic                 o_prog_valid,
    input  logic                 i_prog_ready,
    output prog_req_t            o_prog,
    input  logic      [DIES-1:0] i_prog_credit,

    // Group record for the completion side
    output logic                                 o_record_valid,
    output logic                                 o_record_discard,
    output logic      [    GID_W-1:0]            o_record_gid,
    output logic      [ STREAM_W-1:0]            o_record_stream,
    output logic      [TRACKER_W-1:0]            o_record_tracker,
    output logic      [     SB_W-1:0]            o_record_sb,
    output logic      [   PAGE_W-1:0]            o_record_page,
    output logic      [    DIE_W-1:0]            o_record_die,
    output oob_kind_e [ DG_UNITS-1:0]            o_record_kind,
    output logic      [ DG_UNITS-1:0][WBI_W-1:0] o_record_reference,
    input  logic                                 i_gid_free_valid,
    input  logic      [    GID_W-1:0]            i_gid_free
);

  localparam int GIDS = 2 ** GID_W;
  localparam int GID_COUNT_W = GID_W + 1;
  localparam int POSITION_W = $clog2(DG_UNITS);
  localparam int SELECT_W = (STREAMS_USED > 1) ? $clog2(STREAMS_USED) : 1;

  // A program never takes the last group IDs. A stream holds at most two
  // groups that can be dropped after a failure, so these always find an ID
  // and the superblock can drain.
  localparam int GID_RESERVE = 2 * STREAMS_USED;

  // Issue
  logic busy_r;
  logic [SELECT_W-1:0] select_r;
  logic [STREAM_W-1:0] select_stream;
  logic [STREAM_W-1:0] pick_stream;
  logic select_is_map;
  logic [PLANE_W-1:0] beat_r;
  logic [GID_W-1:0] gid_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SELECT_W-1:0] turn_r;
  logic [GIDS-1:0] gid_free_r;
  logic [GID_COUNT_W-1:0] gid_count_r;
  logic [GID_W-1:0] free_gid;
  logic gid_any;
  logic gid_spare;
  logic [STREAMS_USED-1:0] eligible;
  logic [SELECT_W-1:0] pick;
  logic pick_discard;
  logic selected_valid;
  logic [SB_W-1:0] selected_sb;
  logic [PAGE_W-1:0] selected_page;
  logic [DIE_W-1:0] selected_die;
  bslot_t [DG_UNITS-1:0] selected_slot;
  oob_t [DG_UNITS-1:0] selected_oob;
  logic start;
  logic issue;
  logic discard;
  logic load;
  logic last_beat;
  logic [UNITS_PER_PAGE-1:0][PLANE_W+UNIT_W-1:0] unit_index;
  logic prog_valid_r;
  prog_req_t prog_r;
  logic [DIES-1:0] credit_r;
  logic [DIES-1:0] credit_take;
  logic [STREAMS_USED-1:0] group_credit;
  logic [DIES-1:0] record_die_hit;

  // Pick a stream in turn among those that can start. A program starts only
  // on a die that holds a credit, so that its beats never wait for queue room
  // and a busy die holds back no other die.
  assign gid_any   = gid_count_r != '0;
  assign gid_spare = int'(gid_count_r) > GID_RESERVE;

  always_comb begin
    for (int s = 0; s < STREAMS_USED; s++) begin
      group_credit[s] = 1'b0;
      for (int die = 0; die < DIES; die++) begin
        if (i_group_die[s] == DIE_W'(die)) begin
          group_credit[s] = credit_r[die];
        end
      end
      eligible[s] = i_group_valid[s] &&
          (i_group_discard[s] ? gid_any : gid_spare && group_credit[s]);
    end
  end

  always_comb begin
    logic [SELECT_W-1:0] pick_any;
    logic [SELECT_W-1:0] pick_after;
    logic after_valid;
    pick_any = '0;
    pick_after = '0;
    after_valid = 1'b0;
    for (int s = STREAMS_USED - 1; s >= 0; s--) begin
      if (eligible[s]) begin
        pick_any = SELECT_W'(s);
      end
      if (eligible[s] && (s >= int'(turn_r))) begin
        pick_after  = SELECT_W'(s);
        after_valid = 1'b1;
      end
    end
    pick = after_valid ? pick_after : pick_any;
  end

  always_comb begin
    free_gid = '0;
    for (int g = GIDS - 1; g >= 0; g--) begin
      if (gid_free_r[g]) begin
        free_gid = GID_W'(g);
      end
    end
  end

  // Widen stream numbers for the record and the beats
  always_comb begin
    pick_stream = '0;
    pick_stream[SELECT_W-1:0] = pick;
    select_stream = '0;
    select_stream[SELECT_W-1:0] = select_r;
  end

  // A group of a superblock marked for retirement is dropped instead of sent
  always_comb begin
    pick_discard = 1'b0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (pick == SELECT_W'(s)) begin
        pick_discard = i_group_discard[s];
      end
    end
  end

  assign start   = i_active && !busy_r && (|eligible);
  assign issue   = start && !pick_discard;
  assign discard = start && pick_discard;

  // Take the die credit at issue
  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      record_die_hit[die] = o_record_die == DIE_W'(die);
      credit_take[die] = issue && record_die_hit[die];
    end
  end

  // Record the group under its ID
  always_comb begin
    o_record_tracker   = '0;
    o_record_sb        = '0;
    o_record_page      = '0;
    o_record_die       = '0;
    o_record_kind      = '0;
    o_record_reference = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (pick == SELECT_W'(s)) begin
        o_record_tracker = i_group_tracker[s];
        o_record_sb      = i_group_sb[s];
        o_record_page    = i_group_page[s];
        o_record_die     = i_group_die[s];
        for (int u = 0; u < DG_UNITS; u++) begin
          o_record_kind[u]      = i_group_oob[s][u].kind;
          o_record_reference[u] = i_group_reference[s][u];
        end
      end
    end
  end

  assign o_record_valid   = start;
  assign o_record_discard = pick_discard;
  assign o_record_gid     = free_gid;
  assign o_record_stream  = pick_stream;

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

  // Number the map stream 3 on its programs, with or without the cold stream
  assign select_is_map = int'(select_r) == STREAMS_USED - 1;

  // Send one beat per plane page
  always_comb begin
    for (int u = 0; u < UNITS_PER_PAGE; u++) begin
      unit_index[u] = {beat_r, UNIT_W'(u)};
    end
  end

  assign load = busy_r && (!prog_valid_r || i_prog_ready);
  assign last_beat = beat_r == PLANE_W'(PLANES - 1);
  assign o_prog_valid = prog_valid_r;
  assign o_prog = prog_r;

  always_comb begin
    for (int s = 0; s < STREAMS_USED; s++) begin
      o_group_pop[s] = (load && last_beat && (select_r == SELECT_W'(s))) ||
          (discard && (pick == SELECT_W'(s)));
    end
  end

  assign o_group_discard = discard;

  always_ff @(posedge i_clk) begin
    if (load) begin
      prog_r.gid    <= gid_r;
      prog_r.stream <= select_is_map ? STREAM_W'(STREAMS - 1) : select_stream;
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

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      select_r     <= '0;
      beat_r       <= '0;
      gid_r        <= '0;
      seq_r        <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      turn_r       <= '0;
      gid_free_r   <= '1;
      gid_count_r  <= GID_COUNT_W'(GIDS);
      prog_valid_r <= 1'b0;
      credit_r     <= '1;
    end else begin
      credit_r <= (credit_r & ~credit_take) | i_prog_credit;
      if (start) begin
        turn_r <= (int'(pick) == STREAMS_USED - 1) ? '0 : pick + 1'b1;
      end
      if (issue) begin
        busy_r   <= 1'b1;
        select_r <= pick;
        beat_r   <= '0;
        gid_r    <= free_gid;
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

      // Group IDs
      for (int g = 0; g < GIDS; g++) begin
        if (start && free_gid == GID_W'(g)) begin
          gid_free_r[g] <= 1'b0;
        end else if (i_gid_free_valid && i_gid_free == GID_W'(g)) begin
          gid_free_r[g] <= 1'b1;
        end
      end
      gid_count_r <= gid_count_r + GID_COUNT_W'(i_gid_free_valid) - GID_COUNT_W'(start);
    end
  end

`ifndef SYNTHESIS
  logic [  SB_W-1:0] held_sb_r;
  logic [PAGE_W-1:0] held_page_r;
  logic [ DIE_W-1:0] held_die_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      held_sb_r   <= o_record_sb;
      held_page_r <= o_record_page;
      held_die_r  <= o_record_die;
    end
  end

  // Group IDs
  a_gid_free_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gid_free_valid |-> !gid_free_r[i_gid_free])
  else $error("cfl_alloc_prog: group ID %0d freed while free", i_gid_free);

  a_gid_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) start |-> gid_free_r[free_gid])
  else $error("cfl_alloc_prog: group started without a free ID");

  a_gid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(gid_count_r) == $countones(
      gid_free_r
  ))
  else $error("cfl_alloc_prog: free group ID count %0d is wrong", gid_count_r);

  a_gid_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) issue |-> int'(gid_count_r) > GID_RESERVE)
  else $error("cfl_alloc_prog: program took a group ID held for dropped groups");

  // Groups and beats
  a_group_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) busy_r |-> selected_valid && selected_sb == held_sb_r && selected_page == held_page_r &&
      selected_die == held_die_r)
  else $error("cfl_alloc_prog: stream %0d changed its group mid-issue", select_r);

  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      o_group_pop
  ))
  else $error("cfl_alloc_prog: two groups popped in one cycle");

  // Die credits
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_prog_credit & credit_r) == '0)
  else $error("cfl_alloc_prog: credit returned to a die that holds one");

  a_credit_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) issue |-> |(credit_r & record_die_hit))
  else $error("cfl_alloc_prog: program group started on die %0d without its credit", o_record_die);

  logic [DIES-1:0] beat_die_hit;

  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      beat_die_hit[die] = o_prog.die == DIE_W'(die);
    end
  end

  a_credit_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_prog_valid |-> (credit_r & beat_die_hit) == '0)
  else $error("cfl_alloc_prog: program beat for die %0d outside a credit", o_prog.die);

  a_credit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_prog_valid |-> i_prog_ready)
  else $error("cfl_alloc_prog: credited program beat for die %0d not taken", o_prog.die);

  a_prog_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_prog_valid && !i_prog_ready |=> o_prog_valid && $stable(
      o_prog
  ))
  else $error("cfl_alloc_prog: program beat changed before it was taken");
`endif

endmodule
