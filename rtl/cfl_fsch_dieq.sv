// Scheduler queues of one die
module cfl_fsch_dieq
  import cfl_pkg::*;
#(
    parameter int PLANES = 4,
    parameter int MAP_PAGE_UNITS = 4,
    parameter int DIE = 0,
    parameter int HREAD_DEPTH = 16,
    parameter int GREAD_DEPTH = 8,
    parameter int SREAD_DEPTH = 2,
    parameter int MREAD_DEPTH = 8,
    parameter int PROG_DEPTH = 8,
    parameter int ERASE_DEPTH = 2,
    parameter int AGING_W,
    localparam int CLASS_COUNT = 6,
    localparam int CLASS_W = $clog2(CLASS_COUNT)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [AGING_W-1:0] i_aging_limit,

    input  logic     i_hrd_push,
    input  hrd_req_t i_hrd,
    output logic     o_hrd_room,

    input  logic                   i_mrd_push,
    input  ppa_t                   i_mrd_ppa,
    input  logic [META_SLOT_W-1:0] i_mrd_mslot,
    output logic                   o_mrd_room,

    input  logic     i_grd_push,
    input  grd_req_t i_grd,
    output logic     o_grd_room,

    input  logic     i_srd_push,
    input  srd_req_t i_srd,
    output logic     o_srd_room,

    input  logic      i_prog_push,
    input  prog_req_t i_prog,
    output logic      o_prog_room,

    input  logic            i_erase_push,
    input  logic [SB_W-1:0] i_erase_sb,
    output logic            o_erase_room,

    output logic               o_request,
    input  logic               i_grant,
    output logic [CLASS_W-1:0] o_class,
    output logic [   SB_W-1:0] o_tag,
    output logic [ PLANES-1:0] o_planes,

    output fdesc_t                                 o_beat,
    output logic   [UNITS_PER_PAGE-1:0]            o_beat_units,
    output logic   [UNITS_PER_PAGE-1:0][UID_W-1:0] o_beat_route,
    input  logic                                   i_take,

    input logic i_done
);

  localparam int CLASS_HREAD = 0;
  localparam int CLASS_MREAD = 1;
  localparam int CLASS_GREAD = 2;
  localparam int CLASS_PROG = 3;
  localparam int CLASS_ERASE = 4;
  localparam int CLASSES = 5;
  localparam int CLASS_SREAD = 5;

  localparam int PLANE_SEL_W = (PLANES > 1) ? $clog2(PLANES) : 1;
  localparam int HPOS_W = PLANE_SEL_W + UNIT_W;
  localparam int PAGE_KEY_W = SB_W + PAGE_W;
  localparam int SKIP_W = AGING_W;
  localparam int MAX_OUTSTANDING = 2;
  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int GROUP_W = $clog2(PROG_DEPTH + 1);

  typedef struct packed {
    logic [UID_W-1:0]   uid;
    logic [HSLOT_W-1:0] slot;
  } hread_entry_t;

  typedef struct packed {
    logic [GC_RID_W-1:0]                      rid;
    logic [UNITS_PER_PAGE-1:0]                unit_mask;
    logic [UNITS_PER_PAGE-1:0][GC_SLOT_W-1:0] gslot;
  } gread_entry_t;

  typedef struct packed {
    logic [GID_W-1:0]            gid;
    logic                        last;
    logic [PLANE_W-1:0]          plane;
    logic [SB_W-1:0]             sb;
    logic [PAGE_W-1:0]           page;
    logic [SEQ_W-1:0]            seq;
    bslot_t [UNITS_PER_PAGE-1:0] slot;
    oob_t [UNITS_PER_PAGE-1:0]   oob;
  } prog_entry_t;

  typedef struct packed {
    ppa_t                   ppa;
    logic [META_SLOT_W-1:0] mslot;
  } mread_entry_t;

  localparam int HREAD_W = $bits(hread_entry_t);
  localparam int GREAD_W = $bits(gread_entry_t);
  localparam int MREAD_W = $bits(mread_entry_t);
  localparam int SREAD_W = $bits(srd_req_t);
  localparam int PROG_W = $bits(prog_entry_t);

  // Host read queue
  logic [HREAD_DEPTH-1:0] hr_select;
  logic [HREAD_DEPTH-1:0] hr_remove;
  logic [HREAD_DEPTH-1:0][HPOS_W-1:0] hr_pos;
  logic [HREAD_DEPTH-1:0][HREAD_W-1:0] hr_data;
  logic [PAGE_KEY_W-1:0] hr_head_key;
  logic hr_any;
  hread_entry_t hr_push_entry;

  assign hr_push_entry.uid  = i_hrd.uid;
  assign hr_push_entry.slot = i_hrd.slot;

  cfl_fsch_mergeq #(
      .DEPTH (HREAD_DEPTH),
      .KEY_W (PAGE_KEY_W),
      .POS_W (HPOS_W),
      .DATA_W(HREAD_W)
  ) u_hread (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_hrd_push),
      .i_push_key ({i_hrd.ppa.sb, i_hrd.ppa.page}),
      .i_push_pos ({i_hrd.ppa.plane[PLANE_SEL_W-1:0], i_hrd.ppa.unit}),
      .i_push_data(hr_push_entry),
      .o_room     (o_hrd_room),
      .o_any      (hr_any),
      .o_head_key (hr_head_key),
      .o_select   (hr_select),
      .o_pos      (hr_pos),
      .o_data     (hr_data),
      .i_remove   (hr_remove)
  );

  // GC read queue
  logic [GREAD_DEPTH-1:0] gr_select;
  logic [GREAD_DEPTH-1:0] gr_remove;
  logic [GREAD_DEPTH-1:0][PLANE_SEL_W-1:0] gr_pos;
  logic [GREAD_DEPTH-1:0][GREAD_W-1:0] gr_data;
  logic [PAGE_KEY_W-1:0] gr_head_key;
  logic gr_any;
  gread_entry_t gr_push_entry;

  assign gr_push_entry.rid       = i_grd.rid;
  assign gr_push_entry.unit_mask = i_grd.unit_mask;
  assign gr_push_entry.gslot     = i_grd.gslot;

  cfl_fsch_mergeq #(
      .DEPTH (GREAD_DEPTH),
      .KEY_W (PAGE_KEY_W),
      .POS_W (PLANE_SEL_W),
      .DATA_W(GREAD_W)
  ) u_gread (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_grd_push),
      .i_push_key ({i_grd.ppa.sb, i_grd.ppa.page}),
      .i_push_pos (i_grd.ppa.plane[PLANE_SEL_W-1:0]),
      .i_push_data(gr_push_entry),
      .o_room     (o_grd_room),
      .o_any      (gr_any),
      .o_head_key (gr_head_key),
      .o_select   (gr_select),
      .o_pos      (gr_pos),
      .o_data     (gr_data),
      .i_remove   (gr_remove)
  );

  // Summary read queue, part of the GC read class
  srd_req_t sr_head;
  logic sr_pop;
  logic sr_empty;
  logic sr_full;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SREAD_DEPTH+1)-1:0] sr_count;
  logic [$clog2(MREAD_DEPTH+1)-1:0] mr_count;
  logic [$clog2(PROG_DEPTH+1)-1:0] pr_count;
  logic [$clog2(ERASE_DEPTH+1)-1:0] er_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cfl_fifo #(
      .DEPTH(SREAD_DEPTH),
      .WIDTH(SREAD_W)
  ) u_sread (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_srd_push),
      .i_push_data(i_srd),
      .i_pop      (sr_pop),
      .o_head     (sr_head),
      .o_empty    (sr_empty),
      .o_full     (sr_full),
      .o_count    (sr_count)
  );

  assign o_srd_room = !sr_full;

  // Map read queue
  mread_entry_t mr_push_entry;
  mread_entry_t mr_head;
  logic mr_pop;
  logic mr_empty;
  logic mr_full;

  assign mr_push_entry.ppa   = i_mrd_ppa;
  assign mr_push_entry.mslot = i_mrd_mslot;

  cfl_fifo #(
      .DEPTH(MREAD_DEPTH),
      .WIDTH(MREAD_W)
  ) u_mread (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_mrd_push),
      .i_push_data(mr_push_entry),
      .i_pop      (mr_pop),
      .o_head     (mr_head),
      .o_empty    (mr_empty),
      .o_full     (mr_full),
      .o_count    (mr_count)
  );

  assign o_mrd_room = !mr_full;

  // Program queue, one entry per plane page
  prog_entry_t pr_push_entry;
  prog_entry_t pr_head;
  logic pr_pop;
  logic pr_empty;
  logic pr_full;
  logic [GROUP_W-1:0] groups_r;
  logic [GROUP_W-1:0] groups_nxt;

  assign pr_push_entry.gid   = i_prog.gid;
  assign pr_push_entry.last  = i_prog.last;
  assign pr_push_entry.plane = i_prog.plane;
  assign pr_push_entry.sb    = i_prog.sb;
  assign pr_push_entry.page  = i_prog.page;
  assign pr_push_entry.seq   = i_prog.seq;
  assign pr_push_entry.slot  = i_prog.slot;
  assign pr_push_entry.oob   = i_prog.oob;

  cfl_fifo #(
      .DEPTH(PROG_DEPTH),
      .WIDTH(PROG_W)
  ) u_prog (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_prog_push),
      .i_push_data(pr_push_entry),
      .i_pop      (pr_pop),
      .o_head     (pr_head),
      .o_empty    (pr_empty),
      .o_full     (pr_full),
      .o_count    (pr_count)
  );

  assign o_prog_room = !pr_full;

  // Erase queue
  logic [SB_W-1:0] er_head;
  logic er_pop;
  logic er_empty;
  logic er_full;

  cfl_fifo #(
      .DEPTH(ERASE_DEPTH),
      .WIDTH(SB_W)
  ) u_erase (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_erase_push),
      .i_push_data(i_erase_sb),
      .i_pop      (er_pop),
      .o_head     (er_head),
      .o_empty    (er_empty),
      .o_full     (er_full),
      .o_count    (er_count)
  );

  assign o_erase_room = !er_full;

  // Plan and issue state
  logic plan_valid_r;
  logic plan_valid_nxt;
  logic [CLASS_W-1:0] plan_class_r;
  logic [CLASS_W-1:0] plan_class_nxt;
  logic [HREAD_DEPTH-1:0] plan_hsel_r;
  logic [HREAD_DEPTH-1:0] plan_hsel_nxt;
  logic [GREAD_DEPTH-1:0] plan_gsel_r;
  logic [GREAD_DEPTH-1:0] plan_gsel_nxt;
  logic plan_summary_r;
  logic plan_summary_nxt;
  logic [PAGE_KEY_W-1:0] plan_key_r;
  logic [PAGE_KEY_W-1:0] plan_key_nxt;
  logic [PLANES-1:0] plan_rest_r;
  logic [PLANES-1:0] plan_rest_nxt;
  logic busy_r;
  logic busy_nxt;
  logic [OUT_W-1:0] outstanding_r;
  logic [OUT_W-1:0] outstanding_nxt;
  logic [CLASSES-1:0][SKIP_W-1:0] skip_r;
  logic [CLASSES-1:0][SKIP_W-1:0] skip_nxt;

  logic [CLASSES-1:0] waiting;
  logic [CLASSES-1:0] aged;
  logic [CLASSES-1:0] oldest;
  logic [CLASSES-1:0] first;
  logic [CLASSES-1:0] pick;
  logic [CLASS_W-1:0] pick_class;
  logic [PLANES-1:0] hr_planes;
  logic [PLANES-1:0] gr_planes;
  logic [PLANES-1:0] mr_planes;
  logic [PLANES-1:0] sr_planes;

  logic [PLANES-1:0] cur_onehot;
  logic [PLANE_W-1:0] cur_plane;
  logic rest_last;
  logic beat_last;

  // Find classes with work
  assign waiting[CLASS_HREAD] = hr_any;
  assign waiting[CLASS_MREAD] = !mr_empty;
  assign waiting[CLASS_GREAD] = gr_any || !sr_empty;
  assign waiting[CLASS_PROG]  = (groups_r != '0);
  assign waiting[CLASS_ERASE] = !er_empty;

  // Choose the class, aged ones first and among them the longest passed over
  always_comb begin
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      aged[class_index] = waiting[class_index] && (skip_r[class_index] >= i_aging_limit);
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      oldest[class_index] = aged[class_index];
      first[class_index]  = waiting[class_index];
      for (int other = 0; other < CLASSES; other++) begin
        if (other < class_index && waiting[other]) begin
          first[class_index] = 1'b0;
        end
        if (other != class_index && aged[other]
            && ((skip_r[other] > skip_r[class_index])
                || ((skip_r[other] == skip_r[class_index]) && (other < class_index)))) begin
          oldest[class_index] = 1'b0;
        end
      end
    end
    pick = (|aged) ? oldest : first;
    pick_class = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (pick[class_index]) begin
        pick_class = CLASS_W'(class_index);
      end
    end
  end

  // Collect the planes of each candidate read
  always_comb begin
    hr_planes = '0;
    for (int slot = 0; slot < HREAD_DEPTH; slot++) begin
      if (hr_select[slot]) begin
        hr_planes[hr_pos[slot][HPOS_W-1:UNIT_W]] = 1'b1;
      end
    end
    gr_planes = '0;
    for (int slot = 0; slot < GREAD_DEPTH; slot++) begin
      if (gr_select[slot]) begin
        gr_planes[gr_pos[slot]] = 1'b1;
      end
    end
    mr_planes = '0;
    mr_planes[mr_head.ppa.plane[PLANE_SEL_W-1:0]] = 1'b1;
    sr_planes = '0;
    sr_planes[sr_head.ppa.plane[PLANE_SEL_W-1:0]] = 1'b1;
  end

  // Walk the planes of the current operation in ascending order
  always_comb begin
    cur_onehot = plan_rest_r & (~plan_rest_r + 1'b1);
    cur_plane  = '0;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (cur_onehot[plane]) begin
        cur_plane = PLANE_W'(plane);
      end
    end
    rest_last = ((plan_rest_r & ~cur_onehot) == '0);
  end

  // Hold the plan from grant to the last beat
  always_comb begin
    plan_valid_nxt = plan_valid_r;
    plan_class_nxt = plan_class_r;
    plan_hsel_nxt = plan_hsel_r;
    plan_gsel_nxt = plan_gsel_r;
    plan_summary_nxt = plan_summary_r;
    plan_key_nxt = plan_key_r;
    plan_rest_nxt = plan_rest_r;
    if (i_take) begin
      if (beat_last) begin
        plan_valid_nxt = 1'b0;
      end else begin
        plan_rest_nxt = plan_rest_r & ~cur_onehot;
      end
    end else if (!busy_r && !i_grant) begin
      plan_valid_nxt = |waiting;
      plan_class_nxt = pick_class;
      plan_hsel_nxt = hr_select;
      plan_gsel_nxt = gr_select;
      plan_key_nxt = (pick_class == CLASS_W'(CLASS_HREAD)) ? hr_head_key : gr_head_key;

      // Summary reads go ahead of data reads within the GC class
      plan_summary_nxt = !sr_empty;
      case (pick_class)
        CLASS_W'(CLASS_HREAD): plan_rest_nxt = hr_planes;
        CLASS_W'(CLASS_GREAD): plan_rest_nxt = sr_empty ? gr_planes : sr_planes;
        CLASS_W'(CLASS_MREAD): plan_rest_nxt = mr_planes;
        CLASS_W'(CLASS_ERASE): plan_rest_nxt = '1;
        default:               plan_rest_nxt = '0;
      endcase
    end
  end

  assign busy_nxt = i_grant || (busy_r && !(i_take && beat_last));

  // Count operations on the die
  always_comb begin
    outstanding_nxt = outstanding_r;
    if (i_grant && !i_done) begin
      outstanding_nxt = outstanding_r + 1'b1;
    end else if (!i_grant && i_done) begin
      outstanding_nxt = outstanding_r - 1'b1;
    end
  end

  // Count complete program groups not yet granted
  assign groups_nxt = groups_r + GROUP_W'(i_prog_push && i_prog.last)
      - GROUP_W'(i_grant && (plan_class_r == CLASS_W'(CLASS_PROG)));

  // Age the classes passed over by a grant
  always_comb begin
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      skip_nxt[class_index] = skip_r[class_index];
      if (!waiting[class_index]) begin
        skip_nxt[class_index] = '0;
      end else if (i_grant) begin
        if (plan_class_r == CLASS_W'(class_index)) begin
          skip_nxt[class_index] = '0;
        end else if (skip_r[class_index] != '1) begin
          skip_nxt[class_index] = skip_r[class_index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r   <= 1'b0;
      plan_class_r   <= '0;
      plan_hsel_r    <= '0;
      plan_gsel_r    <= '0;
      plan_summary_r <= 1'b0;
      plan_key_r     <= '0;
      plan_rest_r    <= '0;
      busy_r         <= 1'b0;
      outstanding_r  <= '0;
      skip_r         <= '0;
      groups_r       <= '0;
    end else begin
      plan_valid_r   <= plan_valid_nxt;
      plan_class_r   <= plan_class_nxt;
      plan_hsel_r    <= plan_hsel_nxt;
      plan_gsel_r    <= plan_gsel_nxt;
      plan_summary_r <= plan_summary_nxt;
      plan_key_r     <= plan_key_nxt;
      plan_rest_r    <= plan_rest_nxt;
      busy_r         <= busy_nxt;
      outstanding_r  <= outstanding_nxt;
      skip_r         <= skip_nxt;
      groups_r       <= groups_nxt;
    end
  end

  assign o_request = plan_valid_r && !busy_r && (outstanding_r < OUT_W'(MAX_OUTSTANDING));
  assign o_class   = ((plan_class_r == CLASS_W'(CLASS_GREAD)) && plan_summary_r)
      ? CLASS_W'(CLASS_SREAD) : plan_class_r;
  assign o_planes = plan_rest_r;

  // Tag the operation for its completions
  always_comb begin
    case (plan_class_r)
      CLASS_W'(CLASS_MREAD): o_tag = SB_W'(mr_head.mslot);
      CLASS_W'(CLASS_GREAD): o_tag = plan_summary_r ? SB_W'(sr_head.mslot) : '0;
      CLASS_W'(CLASS_PROG):  o_tag = SB_W'(pr_head.gid);
      CLASS_W'(CLASS_ERASE): o_tag = er_head;
      default:               o_tag = '0;
    endcase
  end

  // Build the current beat
  logic [UNITS_PER_PAGE-1:0][HREAD_DEPTH-1:0] hr_hit;
  logic [GREAD_DEPTH-1:0] gr_hit;
  hread_entry_t [UNITS_PER_PAGE-1:0] hr_unit;
  gread_entry_t gr_entry;
  logic [UNITS_PER_PAGE-1:0] mr_units;
  logic [UNITS_PER_PAGE-1:0] sr_units;

  always_comb begin
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      hr_unit[unit] = '0;
      for (int slot = 0; slot < HREAD_DEPTH; slot++) begin
        hr_hit[unit][slot] = plan_hsel_r[slot]
            && (hr_pos[slot] == {cur_plane[PLANE_SEL_W-1:0], UNIT_W'(unit)});
        if (hr_hit[unit][slot]) begin
          hr_unit[unit] = hr_unit[unit] | hread_entry_t'(hr_data[slot]);
        end
      end
    end
    gr_entry = '0;
    for (int slot = 0; slot < GREAD_DEPTH; slot++) begin
      gr_hit[slot] = plan_gsel_r[slot] && (gr_pos[slot] == cur_plane[PLANE_SEL_W-1:0]);
      if (gr_hit[slot]) begin
        gr_entry = gr_entry | gread_entry_t'(gr_data[slot]);
      end
    end
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      mr_units[unit] = (unit >= int'(mr_head.ppa.unit))
          && (unit < int'(mr_head.ppa.unit) + MAP_PAGE_UNITS);
    end
    sr_units = UNITS_PER_PAGE'(1) << sr_head.ppa.unit;
  end

  always_comb begin
    o_beat       = '0;
    o_beat_units = '0;
    o_beat_route = '0;
    beat_last    = rest_last;
    o_beat.die   = DIE_W'(DIE);
    case (plan_class_r)
      CLASS_W'(CLASS_HREAD): begin
        o_beat.op    = FOP_READ;
        o_beat.plane = cur_plane;
        {o_beat.sb, o_beat.page} = plan_key_r;
        for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
          o_beat_units[unit] = |hr_hit[unit];
          o_beat_route[unit] = hr_unit[unit].uid;
          if (o_beat_units[unit]) begin
            o_beat.slot[unit].pool  = POOL_HOST;
            o_beat.slot[unit].index = hr_unit[unit].slot;
          end
        end
        o_beat.unit_mask = o_beat_units;
      end
      CLASS_W'(CLASS_GREAD): begin
        o_beat.op = FOP_READ;
        if (plan_summary_r) begin
          // A summary is one unit, read into the first unit of its metadata slot
          o_beat.plane = sr_head.ppa.plane;
          o_beat.sb    = sr_head.ppa.sb;
          o_beat.page  = sr_head.ppa.page;
          o_beat_units = sr_units;
          for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
            if (sr_units[unit]) begin
              o_beat.slot[unit].pool  = POOL_META;
              o_beat.slot[unit].index = SLOT_IDX_W'(sr_head.mslot) * SLOT_IDX_W'(UNITS_PER_PAGE);
            end
          end
          beat_last = 1'b1;
        end else begin
          o_beat.plane = cur_plane;
          {o_beat.sb, o_beat.page} = plan_key_r;
          o_beat_units = gr_entry.unit_mask;
          o_beat_route[0] = gr_entry.rid;
          for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
            if (gr_entry.unit_mask[unit]) begin
              o_beat.slot[unit].pool  = POOL_GC;
              o_beat.slot[unit].index = SLOT_IDX_W'(gr_entry.gslot[unit]);
            end
          end
        end
        o_beat.unit_mask = o_beat_units;
      end
      CLASS_W'(CLASS_MREAD): begin
        o_beat.op    = FOP_READ;
        o_beat.plane = mr_head.ppa.plane;
        o_beat.sb    = mr_head.ppa.sb;
        o_beat.page  = mr_head.ppa.page;
        o_beat_units = mr_units;
        for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
          if (mr_units[unit]) begin
            o_beat.slot[unit].pool = POOL_META;
            o_beat.slot[unit].index = SLOT_IDX_W'(mr_head.mslot) * SLOT_IDX_W'(UNITS_PER_PAGE)
                + SLOT_IDX_W'(unit) - SLOT_IDX_W'(mr_head.ppa.unit);
          end
        end
        o_beat.unit_mask = mr_units;
        beat_last = 1'b1;
      end
      CLASS_W'(CLASS_PROG): begin
        o_beat.op        = FOP_PROGRAM;
        o_beat.plane     = pr_head.plane;
        o_beat.sb        = pr_head.sb;
        o_beat.page      = pr_head.page;
        o_beat.unit_mask = '1;
        o_beat.seq       = pr_head.seq;
        o_beat.slot      = pr_head.slot;
        o_beat.oob       = pr_head.oob;
        o_beat_route[0]  = pr_head.gid;
        beat_last        = pr_head.last;
      end
      default: begin
        o_beat.op    = FOP_ERASE;
        o_beat.plane = cur_plane;
        o_beat.sb    = er_head;
      end
    endcase
    o_beat.last = beat_last;
  end

  // Retire the entries of the operation
  assign hr_remove = (i_take && beat_last && (plan_class_r == CLASS_W'(CLASS_HREAD)))
      ? plan_hsel_r : '0;
  assign gr_remove = (i_take && beat_last && (plan_class_r == CLASS_W'(CLASS_GREAD))
      && !plan_summary_r) ? plan_gsel_r : '0;
  assign sr_pop = i_take && (plan_class_r == CLASS_W'(CLASS_GREAD)) && plan_summary_r;
  assign mr_pop = i_take && (plan_class_r == CLASS_W'(CLASS_MREAD));
  assign pr_pop = i_take && (plan_class_r == CLASS_W'(CLASS_PROG));
  assign er_pop = i_take && beat_last && (plan_class_r == CLASS_W'(CLASS_ERASE));

`ifndef SYNTHESIS
  // Track the program group being received
  logic group_open_r;
  logic [GID_W-1:0] group_gid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_open_r <= 1'b0;
      group_gid_r  <= '0;
    end else if (i_prog_push) begin
      group_open_r <= !i_prog.last;
      group_gid_r  <= i_prog.gid;
    end
  end

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) outstanding_r <= OUT_W'(MAX_OUTSTANDING));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grant |-> o_request);
  a_take_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_take |-> busy_r && !i_grant);
  a_done_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_done |-> outstanding_r != '0);
  a_group_gid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_push && group_open_r |-> i_prog.gid == group_gid_r);
  a_group_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) groups_r <= GROUP_W'(PROG_DEPTH));
  a_prog_group_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grant && plan_class_r == CLASS_W'(CLASS_PROG) |-> groups_r != '0);
  a_plan_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) plan_valid_r && plan_class_r != CLASS_W'(CLASS_PROG) |-> plan_rest_r != '0);
  a_hrd_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_hrd_push |-> int'(i_hrd.ppa.plane) < PLANES);
  a_grd_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grd_push |-> int'(i_grd.ppa.plane) < PLANES && i_grd.unit_mask != '0);
  a_srd_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_srd_push |-> int'(i_srd.ppa.plane) < PLANES);
  a_summary_plan_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) busy_r && plan_class_r == CLASS_W'(CLASS_GREAD) && plan_summary_r |-> !sr_empty);
  a_mrd_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_mrd_push |-> int'(i_mrd_ppa.plane) < PLANES &&
      int'(i_mrd_ppa.unit) + MAP_PAGE_UNITS <= UNITS_PER_PAGE);
  a_prog_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_push |-> int'(i_prog.plane) < PLANES);
  a_hrd_not_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_hrd_push |-> !i_hrd.zero);
  a_prog_die :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_push |-> i_prog.die == DIE_W'(DIE) && int'(i_prog.stream) < STREAMS);
  a_prog_granted_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grant && plan_class_r == CLASS_W'(CLASS_PROG) |-> !pr_empty);
  a_group_depth :
  assert property (@(posedge i_clk) PROG_DEPTH >= PLANES);
`endif

endmodule
