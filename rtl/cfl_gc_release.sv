// Collector victim release
module cfl_gc_release
  import cfl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,
    output logic o_running,
    output logic o_victim_done,
    output logic o_engine_busy,

    // Victim
    input logic            i_accept,
    input logic            i_retire,
    input logic [SB_W-1:0] i_sb,
    input logic            i_quiet,
    input logic            i_walk_lost,
    input logic            i_map_loss,

    // Count of the victim
    output logic                o_vquery_valid,
    input  logic                i_vquery_ready,
    output logic [    SB_W-1:0] o_vquery_sb,
    input  logic                i_vanswer_valid,
    input  logic [    SB_W-1:0] i_vanswer_sb,
    input  logic [VCOUNT_W-1:0] i_vanswer_count,

    // Read epoch
    output logic o_eflip_valid,
    input  logic i_eflip_ready,
    input  logic i_old_epoch_empty,

    // Allocator
    output logic                   o_release_valid,
    input  logic                   i_release_ready,
    output sb_release_t            o_release,
    output logic                   o_clear_count_valid,
    output logic        [SB_W-1:0] o_clear_count_sb,
    output logic                   o_evt_map_loss_cleared
);

  localparam int VICTIM_STATES = 8;
  localparam int STATE_W = $clog2(VICTIM_STATES);

  typedef enum logic [STATE_W-1:0] {
    V_IDLE,
    V_RUN,
    V_QUERY,
    V_ANSWER,
    V_CLEAR,
    V_FLIP,
    V_DRAIN,
    V_RELEASE
  } victim_state_e;

  victim_state_e state_r;
  victim_state_e state_nxt;
  logic answer;
  logic answer_empty;
  logic retire_r;
  logic done_r;
  logic clear_r;
  logic walk_lost_r;
  logic map_loss_seen_r;
  logic map_loss_seen;

  // Keep map loss until reset, because software may clear its flag while
  // superblocks still hold counts for the lost segment
  assign map_loss_seen = i_map_loss || map_loss_seen_r;

  // Ask for the count once every CAS is answered, judge it, flip the read
  // epoch, let the old epoch drain and release
  assign answer = (state_r == V_ANSWER) && i_vanswer_valid && (i_vanswer_sb == i_sb);
  assign answer_empty = i_vanswer_count == '0;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      V_IDLE: begin
        if (i_accept) begin
          state_nxt = V_RUN;
        end
      end
      V_RUN: begin
        if (i_quiet) begin
          state_nxt = V_QUERY;
        end
      end
      V_QUERY: begin
        if (i_vquery_ready) begin
          state_nxt = V_ANSWER;
        end
      end
      V_ANSWER: begin
        if (answer) begin
          if (!answer_empty && map_loss_seen && !walk_lost_r) begin
            state_nxt = V_CLEAR;
          end else begin
            state_nxt = V_FLIP;
          end
        end
      end
      V_CLEAR: begin
        state_nxt = V_FLIP;
      end
      V_FLIP: begin
        if (i_eflip_ready) begin
          state_nxt = V_DRAIN;
        end
      end
      V_DRAIN: begin
        if (i_old_epoch_empty) begin
          state_nxt = V_RELEASE;
        end
      end
      default: begin
        if (i_release_ready) begin
          state_nxt = V_IDLE;
        end
      end
    endcase
  end

  // A count left after a walked unit could not be read may be that unit,
  // whose LBA is unknown. The victim is then retired rather than erased, even
  // after a map loss, so later reads of the unit fail as media errors. Any
  // other count left with no map loss since reset is a design error and also
  // retires.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= V_IDLE;
      retire_r <= 1'b0;
      done_r <= 1'b0;
      walk_lost_r <= 1'b0;
      clear_r <= 1'b0;
      map_loss_seen_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_accept) begin
        retire_r <= i_retire;
      end else if (answer && !answer_empty && (walk_lost_r || !map_loss_seen)) begin
        retire_r <= 1'b1;
      end
      done_r <= (state_r == V_RELEASE) && i_release_ready;
      if (i_accept) begin
        walk_lost_r <= 1'b0;
      end else if (i_walk_lost) begin
        walk_lost_r <= 1'b1;
      end
      clear_r <= (state_r == V_ANSWER) && (state_nxt == V_CLEAR);
      if (i_map_loss) begin
        map_loss_seen_r <= 1'b1;
      end
    end
  end

  assign o_idle = (state_r == V_IDLE);
  assign o_running = (state_r == V_RUN);
  assign o_vquery_valid = (state_r == V_QUERY);
  assign o_vquery_sb = i_sb;
  assign o_engine_busy = (state_r != V_IDLE);
  assign o_victim_done = done_r;
  assign o_eflip_valid = (state_r == V_FLIP);
  assign o_release_valid = (state_r == V_RELEASE);
  assign o_release.sb = i_sb;
  assign o_release.retire = retire_r;
  assign o_clear_count_valid = clear_r;
  assign o_clear_count_sb = i_sb;
  assign o_evt_map_loss_cleared = clear_r;

`ifndef SYNTHESIS
  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ))
  else $error("cfl_gc_release: release changed before it was taken");

  a_eflip_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_eflip_valid && !i_eflip_ready |=> o_eflip_valid)
  else $error("cfl_gc_release: epoch flip dropped before it was taken");

  a_vquery_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_vquery_valid && !i_vquery_ready |=> o_vquery_valid && $stable(
      o_vquery_sb
  ))
  else $error("cfl_gc_release: count query dropped before it was taken");

  a_vanswer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_vanswer_valid |-> (state_r == V_ANSWER) && (i_vanswer_sb == i_sb))
  else $error("cfl_gc_release: count answer for superblock %0d with no query", i_vanswer_sb);

  // Once every unit is answered and every forced page has moved, only a map
  // loss since reset or an unreadable walked unit can leave a count
  a_count_explained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) answer && !answer_empty |-> map_loss_seen || walk_lost_r)
  else
    $error(
        "cfl_gc_release: victim %0d keeps %0d units with every unit answered", i_sb, i_vanswer_count
    );

  // A victim with a count is erased only after a map loss since reset, and
  // only if every walked unit was read
  a_erase_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) answer && !answer_empty && !(map_loss_seen && !walk_lost_r) |=> retire_r)
  else $error("cfl_gc_release: victim %0d would be erased with units left", i_sb);

  a_release_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_release_valid |-> i_quiet)
  else $error("cfl_gc_release: victim %0d released with work left", i_sb);

  a_quiet_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (state_r != V_IDLE) && (state_r != V_RUN) |-> i_quiet)
  else $error("cfl_gc_release: work appeared after the victim went quiet");
`endif

endmodule
