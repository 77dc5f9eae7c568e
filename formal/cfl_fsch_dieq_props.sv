// Die queue class choice properties
module cfl_fsch_dieq_props
  import cfl_pkg::*;
#(
    parameter int PLANES = 2,
    parameter int AGING_W = 2,
    localparam int CLASS_COUNT = 6,
    localparam int CLASS_W = $clog2(CLASS_COUNT)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [AGING_W-1:0] i_aging_limit,

    input logic                        i_hrd_push,
    input hrd_req_t                    i_hrd,
    input logic                        i_mrd_push,
    input ppa_t                        i_mrd_ppa,
    input logic      [META_SLOT_W-1:0] i_mrd_mslot,
    input logic                        i_grd_push,
    input grd_req_t                    i_grd,
    input logic                        i_srd_push,
    input srd_req_t                    i_srd,
    input logic                        i_prog_push,
    input prog_req_t                   i_prog,
    input logic                        i_erase_push,
    input logic      [       SB_W-1:0] i_erase_sb,
    input logic                        i_grant,
    input logic                        i_take,
    input logic                        i_done
);

  localparam int MAP_PAGE_UNITS = 1;
  localparam int CLASSES = 5;
  localparam int CLASS_GREAD = 2;
  localparam int CLASS_SREAD = 5;
  localparam int OUT_W = 3;

  logic                                   hrd_room;
  logic                                   mrd_room;
  logic                                   grd_room;
  logic                                   srd_room;
  logic                                   prog_room;
  logic                                   erase_room;
  logic                                   request;
  logic   [       CLASS_W-1:0]            class_index;
  logic   [       CLASS_W-1:0]            granted_class;
  logic   [          SB_W-1:0]            tag;
  logic   [        PLANES-1:0]            planes;
  fdesc_t                                 beat;
  logic   [UNITS_PER_PAGE-1:0]            beat_units;
  logic   [UNITS_PER_PAGE-1:0][UID_W-1:0] beat_route;

  logic                                   started_r = 1'b0;
  logic                                   busy_r;
  logic   [         OUT_W-1:0]            outstanding_r;
  logic                                   group_open_r;
  logic   [         GID_W-1:0]            group_gid_r;
  logic   [       AGING_W-1:0]            limit_r;

  cfl_fsch_dieq #(
      .PLANES        (PLANES),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .DIE           (0),
      .HREAD_DEPTH   (2),
      .GREAD_DEPTH   (2),
      .SREAD_DEPTH   (2),
      .MREAD_DEPTH   (2),
      .PROG_DEPTH    (PLANES),
      .ERASE_DEPTH   (2),
      .AGING_W       (AGING_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aging_limit(i_aging_limit),
      .i_hrd_push   (i_hrd_push),
      .i_hrd        (i_hrd),
      .o_hrd_room   (hrd_room),
      .i_mrd_push   (i_mrd_push),
      .i_mrd_ppa    (i_mrd_ppa),
      .i_mrd_mslot  (i_mrd_mslot),
      .o_mrd_room   (mrd_room),
      .i_grd_push   (i_grd_push),
      .i_grd        (i_grd),
      .o_grd_room   (grd_room),
      .i_srd_push   (i_srd_push),
      .i_srd        (i_srd),
      .o_srd_room   (srd_room),
      .i_prog_push  (i_prog_push),
      .i_prog       (i_prog),
      .o_prog_room  (prog_room),
      .i_erase_push (i_erase_push),
      .i_erase_sb   (i_erase_sb),
      .o_erase_room (erase_room),
      .o_request    (request),
      .i_grant      (i_grant),
      .o_class      (class_index),
      .o_tag        (tag),
      .o_planes     (planes),
      .o_beat       (beat),
      .o_beat_units (beat_units),
      .o_beat_route (beat_route),
      .i_take       (i_take),
      .i_done       (i_done)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Track the operation being sent, the operations on the die and program groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      outstanding_r <= '0;
      group_open_r  <= 1'b0;
      group_gid_r   <= '0;
      limit_r       <= i_aging_limit;
    end else begin
      if (i_grant) begin
        busy_r <= 1'b1;
      end else if (i_take && beat.last) begin
        busy_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUT_W'(i_grant) - OUT_W'(i_done);
      if (i_prog_push) begin
        group_open_r <= !i_prog.last;
        group_gid_r  <= i_prog.gid;
      end
    end
  end

  // Take pushes with room, well-formed requests, and grants, beats and
  // completions of operations the die has
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_hrd_push || (hrd_room && int'(i_hrd.ppa.plane) < PLANES && !i_hrd.zero));
      assume (!i_mrd_push || (mrd_room && int'(i_mrd_ppa.plane) < PLANES
          && int'(i_mrd_ppa.unit) + MAP_PAGE_UNITS <= UNITS_PER_PAGE));
      assume (!i_grd_push || (grd_room && int'(i_grd.ppa.plane) < PLANES && i_grd.unit_mask != '0));
      assume (!i_srd_push || (srd_room && int'(i_srd.ppa.plane) < PLANES));
      assume (!i_prog_push || (prog_room && int'(i_prog.plane) < PLANES
          && i_prog.die == '0 && int'(i_prog.stream) < STREAMS));
      assume (!(i_prog_push && group_open_r) || i_prog.gid == group_gid_r);
      assume (!i_erase_push || erase_room);
      assume (!i_grant || request);
      assume (!i_take || (busy_r && !i_grant));
      assume (!i_done || outstanding_r != '0);
      assume (i_aging_limit == limit_r);
    end
  end

  // Check the skip counts and the class choice against the aging rule
  logic planned_r;

  assign granted_class = (class_index == CLASS_W'(CLASS_SREAD)) ? CLASS_W'(CLASS_GREAD) : class_index;

  cfl_fsch_dieq_aging #(
      .CLASSES(CLASSES),
      .CLASS_W(CLASS_W),
      .AGING_W(AGING_W)
  ) u_aging (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aging_limit(limit_r),
      .i_waiting    (u_dut.waiting),
      .i_grant      (i_grant),
      .i_grant_class(granted_class),
      .i_skip       (u_dut.skip_r)
  );

  always_ff @(posedge i_clk) begin
    planned_r <= i_rst_n && !busy_r && !i_grant;
  end

  // Follow the die's busy state, and check that a plan made while the die
  // was free takes the class that the rule chose in the cycle before it
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (busy_r == u_dut.busy_r);
      assert (!(planned_r && u_dut.plan_valid_r) || u_dut.plan_class_r == u_aging.choice_r);
    end
  end

endmodule
