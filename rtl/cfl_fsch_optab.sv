// Operation table and completion routing
module cfl_fsch_optab
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int ZERO_OPS = 64,
    localparam int DIE_OPS = 2 * DIES,
    localparam int DIE_OP_W = $clog2(DIE_OPS),
    localparam int ZERO_OP_W = (ZERO_OPS > 1) ? $clog2(ZERO_OPS) : 1,
    localparam int PLANE_SEL_W = (PLANES > 1) ? $clog2(PLANES) : 1,
    localparam int CLASS_COUNT = 6,
    localparam int CLASS_W = $clog2(CLASS_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    input logic   i_fcomp_valid,
    input fcomp_t i_fcomp,

    input logic                   i_alloc_valid,
    input logic [     OPID_W-1:0] i_alloc_id,
    input logic [    CLASS_W-1:0] i_alloc_class,
    input logic [      DIE_W-1:0] i_alloc_die,
    input logic [       SB_W-1:0] i_alloc_tag,
    input logic [     PLANES-1:0] i_alloc_planes,
    input logic [      UID_W-1:0] i_alloc_uid,
    input logic                   i_alloc_slot_read,
    input logic [META_SLOT_W-1:0] i_alloc_mslot,

    input logic                                 i_route_valid,
    input logic [      DIE_OP_W-1:0]            i_route_index,
    input logic [   PLANE_SEL_W-1:0]            i_route_plane,
    input logic [UNITS_PER_PAGE-1:0]            i_route_units,
    input logic [UNITS_PER_PAGE-1:0][UID_W-1:0] i_route_uid,

    output logic                 o_free_die_valid,
    output logic [ DIE_OP_W-1:0] o_free_die_index,
    output logic [    DIE_W-1:0] o_free_die,
    output logic                 o_free_zero_valid,
    output logic [ZERO_OP_W-1:0] o_free_zero_index,

    output logic [UNITS_PER_PAGE-1:0]            o_hdone_mask,
    output logic [UNITS_PER_PAGE-1:0][UID_W-1:0] o_hdone_uid,
    output logic [UNITS_PER_PAGE-1:0]            o_hdone_fail,
    output oob_t [UNITS_PER_PAGE-1:0]            o_hdone_oob,

    output logic        o_mrd_done_valid,
    output mrd_done_t   o_mrd_done,
    output logic        o_grd_done_valid,
    output grd_done_t   o_grd_done,
    output logic        o_srd_done_valid,
    output srd_done_t   o_srd_done,
    output logic        o_prog_evt_valid,
    output prog_evt_t   o_prog_evt,
    output logic        o_erase_done_valid,
    output erase_done_t o_erase_done,
    output logic        o_evt_unknown,
    output logic        o_evt_stale
);

  localparam int CLASS_HREAD = 0;
  localparam int CLASS_MREAD = 1;
  localparam int CLASS_GREAD = 2;
  localparam int CLASS_PROG = 3;
  localparam int CLASS_ERASE = 4;
  localparam int CLASS_SREAD = 5;

  // Die operations
  logic [DIE_OPS-1:0] op_valid_r;
  logic [DIE_OPS-1:0][CLASS_W-1:0] op_class_r;
  logic [DIE_OPS-1:0][DIE_W-1:0] op_die_r;
  logic [DIE_OPS-1:0][SB_W-1:0] op_tag_r;
  logic [DIE_OPS-1:0][PLANES-1:0] op_pending_r;
  logic [DIE_OPS-1:0] op_taken_r;
  logic [DIE_OPS-1:0] op_fail_r;
  logic [DIE_OPS-1:0][PLANES-1:0][UNITS_PER_PAGE-1:0] op_units_r;
  logic [DIE_OPS-1:0][PLANES-1:0][UNITS_PER_PAGE-1:0][UID_W-1:0] op_route_r;

  // Operations that bypass the dies: zero fills and slot reads
  logic [ZERO_OPS-1:0] zero_valid_r;
  logic [ZERO_OPS-1:0][UID_W-1:0] zero_uid_r;
  logic [ZERO_OPS-1:0] zero_sread_r;
  logic [ZERO_OPS-1:0][META_SLOT_W-1:0] zero_mslot_r;

  // Completion beat
  logic comp_valid_r;
  logic comp_stale_r;
  // The sequence number of a completion has no consumer
  /* verilator lint_off UNUSEDSIGNAL */
  fcomp_t comp_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_valid_r <= 1'b0;
      comp_stale_r <= 1'b0;
    end else begin
      comp_valid_r <= i_fcomp_valid;
      comp_stale_r <= !i_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fcomp_valid) begin
      comp_r <= i_fcomp;
    end
  end

  // Look up the operation
  logic [OPID_W-2:0] id_low;
  logic is_zero_id;
  logic [DIE_OP_W-1:0] die_index;
  logic [ZERO_OP_W-1:0] zero_index;
  logic die_in_range;
  logic zero_in_range;
  logic live_beat;
  logic die_known;
  logic zero_known;
  logic [CLASS_W-1:0] entry_class;
  logic [PLANES-1:0] entry_pending;
  logic [PLANES-1:0] plane_bit;
  logic [PLANE_SEL_W-1:0] plane_index;
  logic [UNITS_PER_PAGE-1:0] entry_units;
  logic [UNITS_PER_PAGE-1:0][UID_W-1:0] entry_route;
  logic [UNITS_PER_PAGE-1:0] unit_fail;
  logic class_read;
  logic match_read;
  logic match_taken;
  logic match_done;
  logic match_zero;
  logic match_slot;
  logic routed;
  logic die_free;

  assign id_low = comp_r.id[OPID_W-2:0];
  assign is_zero_id = comp_r.id[OPID_W-1];
  assign die_index = id_low[DIE_OP_W-1:0];
  assign zero_index = id_low[ZERO_OP_W-1:0];
  assign die_in_range = !is_zero_id && (int'(id_low) < DIE_OPS);
  assign zero_in_range = is_zero_id && (int'(id_low) < ZERO_OPS);
  assign live_beat = comp_valid_r && !comp_stale_r;
  assign die_known = live_beat && die_in_range && op_valid_r[die_index];
  assign zero_known = live_beat && zero_in_range && zero_valid_r[zero_index];
  assign entry_class = op_class_r[die_index];
  assign entry_pending = op_pending_r[die_index];
  assign plane_bit = PLANES'(1) << comp_r.plane;
  assign plane_index = comp_r.plane[PLANE_SEL_W-1:0];
  assign entry_units = op_units_r[die_index][plane_index];
  assign entry_route = op_route_r[die_index][plane_index];
  assign unit_fail = comp_r.fail & entry_units;

  // Match the beat kind to the operation
  assign class_read = (entry_class == CLASS_W'(CLASS_HREAD))
      || (entry_class == CLASS_W'(CLASS_MREAD)) || (entry_class == CLASS_W'(CLASS_GREAD))
      || (entry_class == CLASS_W'(CLASS_SREAD));
  assign match_read = die_known && (comp_r.kind == FCK_READ) && class_read
      && ((entry_pending & plane_bit) != '0);
  assign match_taken = die_known && (comp_r.kind == FCK_TAKEN)
      && (entry_class == CLASS_W'(CLASS_PROG)) && !op_taken_r[die_index];
  assign match_done = die_known && (comp_r.kind == FCK_DONE)
      && ((entry_class == CLASS_W'(CLASS_PROG)) || (entry_class == CLASS_W'(CLASS_ERASE)));
  assign match_zero = zero_known && (comp_r.kind == FCK_READ);
  assign match_slot = match_zero && zero_sread_r[zero_index];
  assign routed = match_read || match_taken || match_done || match_zero;
  assign die_free = (match_read && comp_r.last) || match_done;

  // Update die operations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r   <= '0;
      op_class_r   <= '0;
      op_die_r     <= '0;
      op_tag_r     <= '0;
      op_pending_r <= '0;
      op_taken_r   <= '0;
      op_fail_r    <= '0;
    end else begin
      for (int entry = 0; entry < DIE_OPS; entry++) begin
        if (i_alloc_valid && !i_alloc_id[OPID_W-1]
            && (i_alloc_id[DIE_OP_W-1:0] == DIE_OP_W'(entry))) begin
          op_valid_r[entry]   <= 1'b1;
          op_class_r[entry]   <= i_alloc_class;
          op_die_r[entry]     <= i_alloc_die;
          op_tag_r[entry]     <= i_alloc_tag;
          op_pending_r[entry] <= i_alloc_planes;
          op_taken_r[entry]   <= 1'b0;
          op_fail_r[entry]    <= 1'b0;
        end else if (die_known && (die_index == DIE_OP_W'(entry))) begin
          if (die_free) begin
            op_valid_r[entry] <= 1'b0;
          end
          if (match_read) begin
            op_pending_r[entry] <= entry_pending & ~plane_bit;
            op_fail_r[entry]    <= op_fail_r[entry] || (unit_fail != '0);
          end
          if (match_taken) begin
            op_taken_r[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Record the units of each beat as it leaves
  always_ff @(posedge i_clk) begin
    if (i_route_valid) begin
      op_units_r[i_route_index][i_route_plane] <= i_route_units;
      op_route_r[i_route_index][i_route_plane] <= i_route_uid;
    end
  end

  // Update zero-fill operations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_valid_r <= '0;
    end else begin
      for (int entry = 0; entry < ZERO_OPS; entry++) begin
        if (i_alloc_valid && i_alloc_id[OPID_W-1]
            && (i_alloc_id[ZERO_OP_W-1:0] == ZERO_OP_W'(entry))) begin
          zero_valid_r[entry] <= 1'b1;
        end else if (match_zero && (zero_index == ZERO_OP_W'(entry))) begin
          zero_valid_r[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && i_alloc_id[OPID_W-1]) begin
      zero_uid_r[i_alloc_id[ZERO_OP_W-1:0]]   <= i_alloc_uid;
      zero_sread_r[i_alloc_id[ZERO_OP_W-1:0]] <= i_alloc_slot_read;
      zero_mslot_r[i_alloc_id[ZERO_OP_W-1:0]] <= i_alloc_mslot;
    end
  end

  // Route the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdone_mask       <= '0;
      o_mrd_done_valid   <= 1'b0;
      o_grd_done_valid   <= 1'b0;
      o_srd_done_valid   <= 1'b0;
      o_prog_evt_valid   <= 1'b0;
      o_erase_done_valid <= 1'b0;
      o_free_die_valid   <= 1'b0;
      o_free_zero_valid  <= 1'b0;
      o_evt_unknown      <= 1'b0;
      o_evt_stale        <= 1'b0;
    end else begin
      o_hdone_mask <= '0;
      if (match_read && (entry_class == CLASS_W'(CLASS_HREAD))) begin
        o_hdone_mask <= entry_units;
      end else if (match_zero && !match_slot) begin
        o_hdone_mask <= UNITS_PER_PAGE'(1);
      end
      o_mrd_done_valid   <= (match_read && comp_r.last && (entry_class == CLASS_W'(CLASS_MREAD)))
          || match_slot;
      o_grd_done_valid <= match_read && (entry_class == CLASS_W'(CLASS_GREAD));
      o_srd_done_valid <= match_read && comp_r.last && (entry_class == CLASS_W'(CLASS_SREAD));
      o_prog_evt_valid <= match_taken || (match_done && (entry_class == CLASS_W'(CLASS_PROG)));
      o_erase_done_valid <= match_done && (entry_class == CLASS_W'(CLASS_ERASE));
      o_free_die_valid <= die_known && die_free;
      o_free_zero_valid <= match_zero;
      o_evt_unknown <= live_beat && !routed;
      o_evt_stale <= comp_valid_r && comp_stale_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp_valid_r) begin
      o_hdone_uid  <= entry_route;
      o_hdone_fail <= comp_r.fail;
      o_hdone_oob  <= comp_r.oob;
      if (is_zero_id) begin
        o_hdone_uid[0] <= zero_uid_r[zero_index];
      end

      // A slot read fails on any fail bit, because it has no unit mask
      o_mrd_done.mslot <= op_tag_r[die_index][META_SLOT_W-1:0];
      o_mrd_done.fail  <= op_fail_r[die_index] || (unit_fail != '0);
      if (is_zero_id) begin
        o_mrd_done.mslot <= zero_mslot_r[zero_index];
        o_mrd_done.fail  <= comp_r.fail != '0;
      end

      o_srd_done.mslot  <= op_tag_r[die_index][META_SLOT_W-1:0];
      o_srd_done.fail   <= op_fail_r[die_index] || (unit_fail != '0);

      o_grd_done.rid    <= entry_route[0][GC_RID_W-1:0];
      o_grd_done.fail   <= unit_fail;
      o_grd_done.oob    <= comp_r.oob;

      o_prog_evt.gid    <= op_tag_r[die_index][GID_W-1:0];
      o_prog_evt.done   <= (comp_r.kind == FCK_DONE);
      o_prog_evt.fail   <= (comp_r.kind == FCK_DONE) && comp_r.fail[0];

      o_erase_done.sb   <= op_tag_r[die_index];
      o_erase_done.die  <= op_die_r[die_index];
      o_erase_done.fail <= comp_r.fail[0];

      o_free_die_index  <= die_index;
      o_free_die        <= op_die_r[die_index];
      o_free_zero_index <= zero_index;
    end
  end

`ifndef SYNTHESIS
  a_alloc_die_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc_valid && !i_alloc_id[OPID_W-1] |-> int'(i_alloc_id[OPID_W-2:0]) < DIE_OPS &&
      !op_valid_r[i_alloc_id[DIE_OP_W-1:0]]);
  a_alloc_zero_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc_valid && i_alloc_id[OPID_W-1] |-> int'(i_alloc_id[OPID_W-2:0]) < ZERO_OPS &&
      !zero_valid_r[i_alloc_id[ZERO_OP_W-1:0]]);
  a_route_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_route_valid |-> op_valid_r[i_route_index]);
  a_route_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      {match_read, match_taken, match_done, match_zero}
  ));
  a_beat_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) comp_valid_r |-> $onehot(
      {routed, live_beat && !routed, comp_stale_r}
  ));
  a_read_beats_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) match_read && comp_r.last |-> (entry_pending & ~plane_bit) == '0);
  a_host_read_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) match_read && entry_class == CLASS_W'(CLASS_HREAD) |-> entry_units != '0);
`endif

endmodule
