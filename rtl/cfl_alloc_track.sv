// Superblock trackers of one stream
module cfl_alloc_track
  import cfl_pkg::*;
#(
    parameter int STREAM = 0,
    parameter int TRACKERS = 4,
    parameter int UNITS = 512,
    parameter int DG_UNITS = 8,
    localparam int TRACKER_W = $clog2(TRACKERS),
    localparam int RETIRE_END_W = $clog2(UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Opening
    input  logic                 i_open_grant,
    input  logic [     SB_W-1:0] i_open_sb,
    output logic                 o_free_valid,
    output logic [TRACKER_W-1:0] o_free_tracker,

    // Write point
    input logic                 i_write_open,
    input logic [TRACKER_W-1:0] i_write_tracker,
    input logic                 i_place,
    input logic                 i_group_end,
    input logic                 i_sb_end,

    // Issue and completion
    input logic                 i_issue_valid,
    input logic [TRACKER_W-1:0] i_issue_tracker,
    input logic                 i_done_valid,
    input logic [TRACKER_W-1:0] i_done_tracker,
    input logic                 i_done_park,
    input logic                 i_done_failed,
    input logic [ DGROUP_W-1:0] i_done_group,
    input logic                 i_replayed_valid,
    input logic [TRACKER_W-1:0] i_replayed_tracker,
    input logic                 i_cas_owed_valid,
    input logic [TRACKER_W-1:0] i_cas_owed_tracker,
    input logic                 i_cas_answered_valid,
    input logic [TRACKER_W-1:0] i_cas_answered_tracker,
    input logic                 i_dir_owed_valid,
    input logic [TRACKER_W-1:0] i_dir_owed_tracker,

    // Directory updates of map pages, by superblock
    input  logic            i_dir_answered_valid,
    input  logic [SB_W-1:0] i_dir_answered_sb,
    output logic            o_dir_answered_match,

    // Program failure
    input  logic                 i_fail_valid,
    input  logic [TRACKER_W-1:0] i_fail_tracker,
    output logic [ TRACKERS-1:0] o_failed,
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

  localparam int PENDING_W = $clog2(UNITS / DG_UNITS + 1);
  localparam int OWED_W = WBI_W + 1;
  localparam int PARKED_W = GID_W + 1;
  localparam int ISSUED_W = $clog2(UNITS / DG_UNITS + 1);

  logic [TRACKERS-1:0] valid_r;
  logic [TRACKERS-1:0] full_r;
  logic [TRACKERS-1:0] failed_r;
  logic [SB_W-1:0] sb_r[TRACKERS];
  logic [PENDING_W-1:0] pending_r[TRACKERS];
  logic [OWED_W-1:0] owed_r[TRACKERS];
  logic [PARKED_W-1:0] parked_r[TRACKERS];
  logic [ISSUED_W-1:0] issued_r[TRACKERS];
  logic [RETIRE_FAILS-1:0] fail_listed_r[TRACKERS];
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] fail_group_r[TRACKERS];
  logic [TRACKERS-1:0] fail_record;
  logic [TRACKERS-1:0] dir_answered;
  logic [TRACKERS-1:0] writing;
  logic [TRACKERS-1:0] close_candidate;
  logic [TRACKERS-1:0] retire_candidate;
  logic [TRACKER_W-1:0] close_tracker;
  logic [TRACKER_W-1:0] retire_tracker;
  logic close_take;
  logic retire_take;

  function automatic logic [TRACKER_W-1:0] first_set(input logic [TRACKERS-1:0] bits);
    first_set = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        first_set = TRACKER_W'(i);
      end
    end
  endfunction

  assign o_free_valid   = |(~valid_r);
  assign o_free_tracker = first_set(~valid_r);

  // Classify trackers
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      writing[t] = i_write_open && (i_write_tracker == TRACKER_W'(t));
      close_candidate[t] = valid_r[t] && full_r[t] && !failed_r[t] && (pending_r[t] == '0) &&
          (owed_r[t] == '0);
      o_drained[t] = valid_r[t] && failed_r[t] && !writing[t] && (pending_r[t] == '0);
      retire_candidate[t] = o_drained[t] && (owed_r[t] == '0) && (parked_r[t] == '0);
    end
  end

  assign o_failed = failed_r;

  // Match a directory update to the tracker of its superblock
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      dir_answered[t] = i_dir_answered_valid && valid_r[t] && (sb_r[t] == i_dir_answered_sb);
    end
  end

  assign o_dir_answered_match = |dir_answered;

  // Report one closed and one retired superblock at a time
  assign close_tracker = first_set(close_candidate);
  assign o_close_valid = |close_candidate;
  assign o_close_sb = sb_r[close_tracker];
  assign close_take = o_close_valid && i_close_ready;

  assign retire_tracker = first_set(retire_candidate);
  assign o_retire_valid = |retire_candidate;
  assign o_retire_sb = sb_r[retire_tracker];
  assign o_retire_end = RETIRE_END_W'(issued_r[retire_tracker]) * RETIRE_END_W'(DG_UNITS);
  assign o_retire_fail_valid = fail_listed_r[retire_tracker];
  assign o_retire_fail_group = fail_group_r[retire_tracker];

  // List the first die groups whose program failed, in the order their
  // failures are handled
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      fail_record[t] = i_done_valid && i_done_park && i_done_failed &&
          (i_done_tracker == TRACKER_W'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      for (int k = 0; k < RETIRE_FAILS; k++) begin
        if (fail_record[t] && !fail_listed_r[t][k] &&
            ((k == 0) || fail_listed_r[t][(k > 0) ? k - 1 : 0])) begin
          fail_group_r[t][k] <= i_done_group;
        end
      end
    end
  end
  assign retire_take = o_retire_valid && i_retire_ready;

  always_ff @(posedge i_clk) begin
    if (i_open_grant) begin
      sb_r[o_free_tracker] <= i_open_sb;
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      full_r   <= '0;
      failed_r <= '0;
      for (int t = 0; t < TRACKERS; t++) begin
        fail_listed_r[t] <= '0;
        pending_r[t] <= '0;
        owed_r[t]    <= '0;
        parked_r[t]  <= '0;
        issued_r[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        pending_r[t] <= pending_r[t] + PENDING_W'(i_group_end && writing[t]) -
            PENDING_W'(i_done_valid && (i_done_tracker == TRACKER_W'(t)));
        owed_r[t] <= owed_r[t] +
            OWED_W'(i_cas_owed_valid && (i_cas_owed_tracker == TRACKER_W'(t))) +
            OWED_W'(i_dir_owed_valid && (i_dir_owed_tracker == TRACKER_W'(t))) -
            OWED_W'(i_cas_answered_valid && (i_cas_answered_tracker == TRACKER_W'(t))) -
            OWED_W'(dir_answered[t]);
        parked_r[t] <= parked_r[t] +
            PARKED_W'(i_done_valid && i_done_park && (i_done_tracker == TRACKER_W'(t))) -
            PARKED_W'(i_replayed_valid && (i_replayed_tracker == TRACKER_W'(t)));
        if (i_issue_valid && (i_issue_tracker == TRACKER_W'(t))) begin
          issued_r[t] <= issued_r[t] + 1'b1;
        end
        if (i_sb_end && writing[t]) begin
          full_r[t] <= 1'b1;
        end
        if (i_fail_valid && (i_fail_tracker == TRACKER_W'(t))) begin
          failed_r[t] <= 1'b1;
        end
        if (fail_record[t]) begin
          fail_listed_r[t] <= {fail_listed_r[t][RETIRE_FAILS-2:0], 1'b1};
        end
        if ((close_take && (close_tracker == TRACKER_W'(t))) ||
            (retire_take && (retire_tracker == TRACKER_W'(t)))) begin
          valid_r[t] <= 1'b0;
        end
        if (i_open_grant && (o_free_tracker == TRACKER_W'(t))) begin
          valid_r[t] <= 1'b1;
          full_r[t] <= 1'b0;
          failed_r[t] <= 1'b0;
          issued_r[t] <= '0;
          fail_listed_r[t] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  int placed_units_r[TRACKERS];
  int done_groups_r [TRACKERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TRACKERS; t++) begin
        placed_units_r[t] <= '0;
        done_groups_r[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (i_open_grant && (o_free_tracker == TRACKER_W'(t))) begin
          placed_units_r[t] <= '0;
          done_groups_r[t]  <= '0;
        end else begin
          placed_units_r[t] <= placed_units_r[t] + int'(i_place && writing[t]);
          done_groups_r[t]  <= done_groups_r[t] + int'(i_done_valid && (i_done_tracker == TRACKER_W'(t)));
        end
      end
    end
  end

  // Closing
  a_close_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) close_take |-> placed_units_r[close_tracker] == UNITS &&
      done_groups_r[close_tracker] * DG_UNITS == UNITS && owed_r[close_tracker] == '0)
  else
    $error("cfl_alloc_track %0d: superblock %0d closed with work outstanding", STREAM, o_close_sb);

  a_retire_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) retire_take |-> done_groups_r[retire_tracker] * DG_UNITS == placed_units_r[retire_tracker] &&
      int'(issued_r[retire_tracker]) != 0 &&
      int'(issued_r[retire_tracker]) * DG_UNITS <= placed_units_r[retire_tracker])
  else
    $error(
        "cfl_alloc_track %0d: superblock %0d retired with work outstanding", STREAM, o_retire_sb
    );

  logic fails_issued;

  always_comb begin
    fails_issued = 1'b1;
    for (int k = 0; k < RETIRE_FAILS; k++) begin
      if (o_retire_fail_valid[k] && (int'(o_retire_fail_group[k]) >= int'(issued_r[retire_tracker])))
      begin
        fails_issued = 1'b0;
      end
    end
  end

  a_retire_fails_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) retire_take |-> fails_issued)
  else $error("cfl_alloc_track %0d: failed die group listed past the issued ones", STREAM);

  a_retire_fails_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) retire_take |-> failed_r[retire_tracker] && o_retire_fail_valid[0])
  else
    $error(
        "cfl_alloc_track %0d: superblock %0d retired without a failed group", STREAM, o_retire_sb
    );

  // Counts
  a_pending_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_done_valid |-> valid_r[i_done_tracker] && pending_r[i_done_tracker] != '0)
  else $error("cfl_alloc_track %0d: program done without a pending group", STREAM);

  a_owed_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_cas_answered_valid |-> valid_r[i_cas_answered_tracker] &&
      (owed_r[i_cas_answered_tracker] != '0 ||
       (i_cas_owed_valid && i_cas_owed_tracker == i_cas_answered_tracker)))
  else $error("cfl_alloc_track %0d: CAS answer without an owed CAS", STREAM);

  a_dir_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_dir_answered_valid |-> $countones(
      dir_answered
  ) <= 1 && (dir_answered == '0 || owed_r[first_set(
      dir_answered
  )] != '0))
  else
    $error(
        "cfl_alloc_track %0d: directory update of superblock %0d with none owed",
        STREAM,
        i_dir_answered_sb
    );

  a_dir_owed_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_dir_owed_valid |-> valid_r[i_dir_owed_tracker])
  else $error("cfl_alloc_track %0d: directory update owed by a free tracker", STREAM);

  a_parked_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_replayed_valid |-> valid_r[i_replayed_tracker] && failed_r[i_replayed_tracker] &&
      parked_r[i_replayed_tracker] != '0)
  else $error("cfl_alloc_track %0d: replay of a group that was not parked", STREAM);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_write_open |-> !(&pending_r[i_write_tracker]) && !(&owed_r[i_write_tracker]))
  else $error("cfl_alloc_track %0d: tracker count overflow", STREAM);

  // Failures
  a_fail_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_fail_valid |-> valid_r[i_fail_tracker] && pending_r[i_fail_tracker] != '0)
  else $error("cfl_alloc_track %0d: failure of a superblock with no program pending", STREAM);

  a_park_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_done_valid && i_done_park |-> failed_r[i_done_tracker])
  else $error("cfl_alloc_track %0d: group parked in a superblock not marked", STREAM);

  a_issue_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_issue_valid |-> valid_r[i_issue_tracker] && pending_r[i_issue_tracker] != '0)
  else $error("cfl_alloc_track %0d: program issued for a free tracker", STREAM);
`endif

endmodule
