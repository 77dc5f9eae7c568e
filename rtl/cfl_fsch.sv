// Flash operation scheduler
module cfl_fsch
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEG_ENTRIES = 4096,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    parameter int HREAD_DEPTH = 16,
    parameter int GREAD_DEPTH = 8,
    parameter int SREAD_DEPTH = 2,
    parameter int MREAD_DEPTH = MSHRS,
    parameter int PROG_DEPTH = PLANES,
    parameter int ERASE_DEPTH = 2,
    parameter int ZERO_DEPTH = 4,
    parameter int ZERO_OPS = 2 ** UID_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    // The scheduler reads only the aging limit of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_sweep_done,
    output logic o_flash_live,

    output logic   o_fdesc_valid,
    input  logic   i_fdesc_ready,
    output fdesc_t o_fdesc,
    input  logic   i_fcomp_valid,
    output logic   o_fcomp_ready,
    input  fcomp_t i_fcomp,
    input  logic   i_flash_idle,

    input  logic      i_hrd_valid,
    output logic      o_hrd_ready,
    input  hrd_req_t  i_hrd,
    output logic      o_hrd_done_valid,
    output hrd_done_t o_hrd_done,

    input  logic      i_mrd_valid,
    output logic      o_mrd_ready,
    input  mrd_req_t  i_mrd,
    output logic      o_mrd_done_valid,
    output mrd_done_t o_mrd_done,

    input  logic      i_grd_valid,
    output logic      o_grd_ready,
    input  grd_req_t  i_grd,
    output logic      o_grd_done_valid,
    output grd_done_t o_grd_done,

    input  logic      i_srd_valid,
    output logic      o_srd_ready,
    input  srd_req_t  i_srd,
    output logic      o_srd_done_valid,
    output srd_done_t o_srd_done,

    input  logic                   i_prog_valid,
    output logic                   o_prog_ready,
    input  prog_req_t              i_prog,
    output logic        [DIES-1:0] o_prog_credit,
    output logic                   o_prog_evt_valid,
    output prog_evt_t              o_prog_evt,
    input  logic                   i_erase_valid,
    output logic                   o_erase_ready,
    input  erase_req_t             i_erase,
    output logic                   o_erase_done_valid,
    output erase_done_t            o_erase_done,

    output logic o_evt_unknown,
    output logic o_evt_stale
);

  localparam int CLASS_COUNT = 6;
  localparam int CLASS_W = $clog2(CLASS_COUNT);
  localparam int AGING_W = $bits(i_cfg.aging_limit);
  localparam int DIE_OPS = 2 * DIES;
  localparam int DIE_OP_W = $clog2(DIE_OPS);
  localparam int ZERO_OP_W = (ZERO_OPS > 1) ? $clog2(ZERO_OPS) : 1;
  localparam int PLANE_SEL_W = (PLANES > 1) ? $clog2(PLANES) : 1;
  localparam int DIE_SEL_W = (DIES > 1) ? $clog2(DIES) : 1;
  localparam int HOST_UNITS = 2 ** UID_W;
  localparam int SOURCES = DIES + 2;
  localparam int SRC_W = $clog2(SOURCES);
  localparam int ZERO_SOURCE = DIES;
  localparam int SLOT_SOURCE = DIES + 1;
  localparam int SLOT_DEPTH = MSHRS;
  localparam logic [OPID_W-1:0] ZERO_ID_BASE = OPID_W'(1) << (OPID_W - 1);

  typedef struct packed {
    logic [UID_W-1:0]   uid;
    logic [HSLOT_W-1:0] slot;
  } zero_entry_t;

  typedef struct packed {
    logic [META_SLOT_W-1:0] dest;
    logic [META_SLOT_W-1:0] src;
  } slot_entry_t;

  // Leave the sweep and wait for an idle flash side
  logic sweep_done_r;
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      live_r       <= 1'b0;
    end else begin
      sweep_done_r <= 1'b1;
      live_r       <= live_r || (sweep_done_r && i_flash_idle);
    end
  end

  assign o_sweep_done  = sweep_done_r;
  assign o_flash_live  = live_r;
  assign o_fcomp_ready = sweep_done_r;

  // Steer requests to their die
  logic [DIES-1:0] hrd_die_hit;
  logic [DIES-1:0] mrd_die_hit;
  logic [DIES-1:0] grd_die_hit;
  logic [DIES-1:0] srd_die_hit;
  logic [DIES-1:0] prog_die_hit;
  logic [DIES-1:0] erase_die_hit;
  logic [DIES-1:0] hrd_room;
  logic [DIES-1:0] mrd_room;
  logic [DIES-1:0] grd_room;
  logic [DIES-1:0] srd_room;
  logic [DIES-1:0] prog_room;
  logic [DIES-1:0] erase_room;
  logic zero_full;
  logic zero_empty;
  logic slot_full;
  logic slot_empty;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ZERO_DEPTH+1)-1:0] zero_count;
  logic [$clog2(SLOT_DEPTH+1)-1:0] slot_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hrd_accept;
  logic mrd_accept;
  logic grd_accept;
  logic srd_accept;
  logic prog_accept;
  logic erase_accept;

  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      hrd_die_hit[die]   = (i_hrd.ppa.die == DIE_W'(die));
      mrd_die_hit[die]   = (i_mrd.ppa.die == DIE_W'(die));
      grd_die_hit[die]   = (i_grd.ppa.die == DIE_W'(die));
      srd_die_hit[die]   = (i_srd.ppa.die == DIE_W'(die));
      prog_die_hit[die]  = (i_prog.die == DIE_W'(die));
      erase_die_hit[die] = (i_erase.die == DIE_W'(die));
    end
  end

  assign o_hrd_ready = sweep_done_r && (i_hrd.zero ? !zero_full : |(hrd_die_hit & hrd_room));
  assign o_mrd_ready = sweep_done_r && (i_mrd.slot_read ? !slot_full : |(mrd_die_hit & mrd_room));
  assign o_grd_ready = sweep_done_r && |(grd_die_hit & grd_room);
  assign o_srd_ready = sweep_done_r && |(srd_die_hit & srd_room);
  assign o_prog_ready = sweep_done_r && |(prog_die_hit & prog_room);
  assign o_erase_ready = sweep_done_r && |(erase_die_hit & erase_room);

  assign hrd_accept = i_hrd_valid && o_hrd_ready;
  assign mrd_accept = i_mrd_valid && o_mrd_ready;
  assign grd_accept = i_grd_valid && o_grd_ready;
  assign srd_accept = i_srd_valid && o_srd_ready;
  assign prog_accept = i_prog_valid && o_prog_ready;
  assign erase_accept = i_erase_valid && o_erase_ready;

  // Queue zero-fill reads apart from the dies
  zero_entry_t zero_push_entry;
  zero_entry_t zero_head;
  logic zero_grant;
  logic [HSLOT_W-1:0] zero_slot_r;

  assign zero_push_entry.uid  = i_hrd.uid;
  assign zero_push_entry.slot = i_hrd.slot;

  cfl_fifo #(
      .DEPTH(ZERO_DEPTH),
      .WIDTH($bits(zero_entry_t))
  ) u_zero (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (hrd_accept && i_hrd.zero),
      .i_push_data(zero_push_entry),
      .i_pop      (zero_grant),
      .o_head     (zero_head),
      .o_empty    (zero_empty),
      .o_full     (zero_full),
      .o_count    (zero_count)
  );

  // Queue slot reads apart from the dies as well, because the flash side
  // answers them from its buffer
  slot_entry_t slot_push_entry;
  slot_entry_t slot_head;
  logic slot_grant;
  slot_entry_t slot_r;

  assign slot_push_entry.dest = i_mrd.mslot;
  assign slot_push_entry.src  = i_mrd.src_mslot;

  cfl_fifo #(
      .DEPTH(SLOT_DEPTH),
      .WIDTH($bits(slot_entry_t))
  ) u_slot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (mrd_accept && i_mrd.slot_read),
      .i_push_data(slot_push_entry),
      .i_pop      (slot_grant),
      .o_head     (slot_head),
      .o_empty    (slot_empty),
      .o_full     (slot_full),
      .o_count    (slot_count)
  );

  // Die queues
  logic [DIES-1:0] die_request;
  logic [DIES-1:0] die_grant;
  logic [DIES-1:0] die_take;
  logic [DIES-1:0] die_done;
  logic [DIES-1:0][CLASS_W-1:0] die_class;
  logic [DIES-1:0][SB_W-1:0] die_tag;
  logic [DIES-1:0][PLANES-1:0] die_planes;
  fdesc_t [DIES-1:0] die_beat;
  logic [DIES-1:0][UNITS_PER_PAGE-1:0] die_units;
  logic [DIES-1:0][UNITS_PER_PAGE-1:0][UID_W-1:0] die_route;

  for (genvar die = 0; die < DIES; die++) begin : g_die
    cfl_fsch_dieq #(
        .AGING_W       (AGING_W),
        .PLANES        (PLANES),
        .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
        .DIE           (die),
        .HREAD_DEPTH   (HREAD_DEPTH),
        .GREAD_DEPTH   (GREAD_DEPTH),
        .SREAD_DEPTH   (SREAD_DEPTH),
        .MREAD_DEPTH   (MREAD_DEPTH),
        .PROG_DEPTH    (PROG_DEPTH),
        .ERASE_DEPTH   (ERASE_DEPTH)
    ) u_dieq (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_aging_limit(i_cfg.aging_limit),
        .i_hrd_push   (hrd_accept && !i_hrd.zero && hrd_die_hit[die]),
        .i_hrd        (i_hrd),
        .o_hrd_room   (hrd_room[die]),
        .i_mrd_push   (mrd_accept && !i_mrd.slot_read && mrd_die_hit[die]),
        .i_mrd_ppa    (i_mrd.ppa),
        .i_mrd_mslot  (i_mrd.mslot),
        .o_mrd_room   (mrd_room[die]),
        .i_grd_push   (grd_accept && grd_die_hit[die]),
        .i_grd        (i_grd),
        .o_grd_room   (grd_room[die]),
        .i_srd_push   (srd_accept && srd_die_hit[die]),
        .i_srd        (i_srd),
        .o_srd_room   (srd_room[die]),
        .i_prog_push  (prog_accept && prog_die_hit[die]),
        .i_prog       (i_prog),
        .o_prog_room  (prog_room[die]),
        .i_erase_push (erase_accept && erase_die_hit[die]),
        .i_erase_sb   (i_erase.sb),
        .o_erase_room (erase_room[die]),
        .o_request    (die_request[die]),
        .i_grant      (die_grant[die]),
        .o_class      (die_class[die]),
        .o_tag        (die_tag[die]),
        .o_planes     (die_planes[die]),
        .o_beat       (die_beat[die]),
        .o_beat_units (die_units[die]),
        .o_beat_route (die_route[die]),
        .i_take       (die_take[die]),
        .i_done       (die_done[die])
    );
  end

  // Operation IDs
  logic [DIE_OP_W-1:0] die_id;
  logic die_id_any;
  logic [ZERO_OP_W-1:0] zero_id;
  logic zero_id_any;
  logic free_die_valid;
  logic [DIE_OP_W-1:0] free_die_index;
  logic [DIE_W-1:0] free_die;
  logic free_zero_valid;
  logic [ZERO_OP_W-1:0] free_zero_index;
  logic grant_valid;
  logic [SRC_W-1:0] grant_src;
  logic grant_zero;
  logic grant_slot;
  logic grant_bypass;

  assign grant_zero   = (grant_src == SRC_W'(ZERO_SOURCE));
  assign grant_slot   = (grant_src == SRC_W'(SLOT_SOURCE));
  assign grant_bypass = grant_zero || grant_slot;

  cfl_fsch_idfree #(
      .COUNT(DIE_OPS),
      .WIDTH(DIE_OP_W)
  ) u_die_ids (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_alloc  (grant_valid && !grant_bypass),
      .o_id     (die_id),
      .o_any    (die_id_any),
      .i_free   (free_die_valid),
      .i_free_id(free_die_index)
  );

  cfl_fsch_idfree #(
      .COUNT(ZERO_OPS),
      .WIDTH(ZERO_OP_W)
  ) u_zero_ids (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_alloc  (zero_grant || slot_grant),
      .o_id     (zero_id),
      .o_any    (zero_id_any),
      .i_free   (free_zero_valid),
      .i_free_id(free_zero_index)
  );

  // Round-robin over the dies, the zero-fill queue and the slot reads
  logic [SOURCES-1:0] request;
  logic [SRC_W-1:0] last_src_r;
  logic [SRC_W-1:0] high_src;
  logic [SRC_W-1:0] low_src;
  logic high_found;
  logic low_found;
  logic active_r;
  logic [SRC_W-1:0] src_r;
  logic [OPID_W-1:0] id_r;
  logic fdesc_valid_r;
  fdesc_t fdesc_r;
  fdesc_t cur_beat;
  logic load_ok;
  logic take;
  logic can_start;

  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      request[die] = live_r && die_request[die] && die_id_any;
    end
    request[ZERO_SOURCE] = live_r && !zero_empty && zero_id_any;
    request[SLOT_SOURCE] = live_r && !slot_empty && zero_id_any;
    high_src = '0;
    low_src = '0;
    high_found = 1'b0;
    low_found = 1'b0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (request[source]) begin
        low_src   = SRC_W'(source);
        low_found = 1'b1;
        if (SRC_W'(source) > last_src_r) begin
          high_src   = SRC_W'(source);
          high_found = 1'b1;
        end
      end
    end
  end

  assign load_ok = !fdesc_valid_r || i_fdesc_ready;
  assign take = active_r && load_ok;
  assign can_start = !active_r || (take && cur_beat.last);
  assign grant_valid = can_start && low_found;
  assign grant_src = high_found ? high_src : low_src;

  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      die_grant[die] = grant_valid && (grant_src == SRC_W'(die));
      die_take[die]  = take && (src_r == SRC_W'(die));
      die_done[die]  = free_die_valid && (free_die == DIE_W'(die));
    end
  end

  // Pop a bypass read at its grant, so that the next one can be granted at once
  assign zero_grant = grant_valid && grant_zero;
  assign slot_grant = grant_valid && grant_slot;

  always_ff @(posedge i_clk) begin
    if (zero_grant) begin
      zero_slot_r <= zero_head.slot;
    end
    if (slot_grant) begin
      slot_r <= slot_head;
    end
  end

  // Select the beat of the active operation
  always_comb begin
    cur_beat = '0;
    cur_beat.last = 1'b1;
    if (src_r == SRC_W'(SLOT_SOURCE)) begin
      cur_beat.op = FOP_SLOT_READ;
      cur_beat.slot[0].pool = POOL_META;
      cur_beat.slot[0].index = SLOT_IDX_W'(slot_r.dest) * SLOT_IDX_W'(UNITS_PER_PAGE);
      cur_beat.slot[1].pool = POOL_META;
      cur_beat.slot[1].index = SLOT_IDX_W'(slot_r.src) * SLOT_IDX_W'(UNITS_PER_PAGE);
    end else if (src_r == SRC_W'(ZERO_SOURCE)) begin
      cur_beat.op = FOP_ZERO;
      cur_beat.unit_mask = UNITS_PER_PAGE'(1);
      cur_beat.slot[0].pool = POOL_HOST;
      cur_beat.slot[0].index = zero_slot_r;
    end else begin
      cur_beat = die_beat[src_r[DIE_SEL_W-1:0]];
    end
    cur_beat.id = id_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      src_r         <= '0;
      id_r          <= '0;
      last_src_r    <= SRC_W'(SOURCES - 1);
      fdesc_valid_r <= 1'b0;
    end else begin
      if (grant_valid) begin
        active_r   <= 1'b1;
        src_r      <= grant_src;
        id_r       <= grant_bypass ? (ZERO_ID_BASE | OPID_W'(zero_id)) : OPID_W'(die_id);
        last_src_r <= grant_src;
      end else if (take && cur_beat.last) begin
        active_r <= 1'b0;
      end
      if (take) begin
        fdesc_valid_r <= 1'b1;
      end else if (i_fdesc_ready) begin
        fdesc_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      fdesc_r <= cur_beat;
    end
  end

  // Return a die's program credit once its queue has given up the last beat
  logic [DIES-1:0] prog_credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_credit_r <= '0;
    end else begin
      for (int die = 0; die < DIES; die++) begin
        prog_credit_r[die] <= die_take[die] && (cur_beat.op == FOP_PROGRAM) && cur_beat.last;
      end
    end
  end

  assign o_prog_credit = prog_credit_r;

  assign o_fdesc_valid = fdesc_valid_r;
  assign o_fdesc = fdesc_r;

  // Operation table
  logic [CLASS_W-1:0] alloc_class;
  logic [SB_W-1:0] alloc_tag;
  logic [PLANES-1:0] alloc_planes;
  logic [UNITS_PER_PAGE-1:0] route_units;
  logic [UNITS_PER_PAGE-1:0][UID_W-1:0] route_uid;
  logic [UNITS_PER_PAGE-1:0] hdone_mask;
  logic [UNITS_PER_PAGE-1:0][UID_W-1:0] hdone_uid;
  logic [UNITS_PER_PAGE-1:0] hdone_fail;
  oob_t [UNITS_PER_PAGE-1:0] hdone_oob;

  assign alloc_class  = die_class[grant_src[DIE_SEL_W-1:0]];
  assign alloc_tag    = die_tag[grant_src[DIE_SEL_W-1:0]];
  assign alloc_planes = die_planes[grant_src[DIE_SEL_W-1:0]];
  assign route_units  = die_units[src_r[DIE_SEL_W-1:0]];
  assign route_uid    = die_route[src_r[DIE_SEL_W-1:0]];

  cfl_fsch_optab #(
      .DIES    (DIES),
      .PLANES  (PLANES),
      .ZERO_OPS(ZERO_OPS)
  ) u_optab (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_live            (live_r),
      .i_fcomp_valid     (i_fcomp_valid && o_fcomp_ready),
      .i_fcomp           (i_fcomp),
      .i_alloc_valid     (grant_valid),
      .i_alloc_id        (grant_bypass ? (ZERO_ID_BASE | OPID_W'(zero_id)) : OPID_W'(die_id)),
      .i_alloc_class     (alloc_class),
      .i_alloc_die       (DIE_W'(grant_src)),
      .i_alloc_tag       (alloc_tag),
      .i_alloc_planes    (alloc_planes),
      .i_alloc_uid       (zero_head.uid),
      .i_alloc_slot_read (grant_slot),
      .i_alloc_mslot     (slot_head.dest),
      .i_route_valid     (take && (src_r < SRC_W'(DIES))),
      .i_route_index     (id_r[DIE_OP_W-1:0]),
      .i_route_plane     (cur_beat.plane[PLANE_SEL_W-1:0]),
      .i_route_units     (route_units),
      .i_route_uid       (route_uid),
      .o_free_die_valid  (free_die_valid),
      .o_free_die_index  (free_die_index),
      .o_free_die        (free_die),
      .o_free_zero_valid (free_zero_valid),
      .o_free_zero_index (free_zero_index),
      .o_hdone_mask      (hdone_mask),
      .o_hdone_uid       (hdone_uid),
      .o_hdone_fail      (hdone_fail),
      .o_hdone_oob       (hdone_oob),
      .o_mrd_done_valid  (o_mrd_done_valid),
      .o_mrd_done        (o_mrd_done),
      .o_grd_done_valid  (o_grd_done_valid),
      .o_grd_done        (o_grd_done),
      .o_srd_done_valid  (o_srd_done_valid),
      .o_srd_done        (o_srd_done),
      .o_prog_evt_valid  (o_prog_evt_valid),
      .o_prog_evt        (o_prog_evt),
      .o_erase_done_valid(o_erase_done_valid),
      .o_erase_done      (o_erase_done),
      .o_evt_unknown     (o_evt_unknown),
      .o_evt_stale       (o_evt_stale)
  );

  // Deliver host read units one per cycle
  cfl_fsch_hdone #(
      .DEPTH(HOST_UNITS)
  ) u_hdone (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mask      (hdone_mask),
      .i_uid       (hdone_uid),
      .i_fail      (hdone_fail),
      .i_oob       (hdone_oob),
      .o_done_valid(o_hrd_done_valid),
      .o_done      (o_hrd_done)
  );

`ifndef SYNTHESIS
  // Track host read units and map reads in flight
  logic [HOST_UNITS-1:0] uid_busy_r;
  logic [2**META_SLOT_W-1:0] mslot_busy_r;
  logic op_open_r;
  logic [OPID_W-1:0] op_open_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uid_busy_r   <= '0;
      mslot_busy_r <= '0;
      op_open_r    <= 1'b0;
      op_open_id_r <= '0;
    end else begin
      if (o_hrd_done_valid) begin
        uid_busy_r[o_hrd_done.uid] <= 1'b0;
      end
      if (hrd_accept) begin
        uid_busy_r[i_hrd.uid] <= 1'b1;
      end
      if (o_mrd_done_valid) begin
        mslot_busy_r[o_mrd_done.mslot] <= 1'b0;
      end
      if (o_srd_done_valid) begin
        mslot_busy_r[o_srd_done.mslot] <= 1'b0;
      end
      if (mrd_accept) begin
        mslot_busy_r[i_mrd.mslot] <= 1'b1;
      end
      if (srd_accept) begin
        mslot_busy_r[i_srd.mslot] <= 1'b1;
      end
      if (o_fdesc_valid && i_fdesc_ready) begin
        op_open_r    <= !o_fdesc.last;
        op_open_id_r <= o_fdesc.id;
      end
    end
  end

  // Follow each die's program group from its first beat to its credit
  logic [DIES-1:0] group_held_r;
  logic [DIES-1:0] seq_seen_r;
  logic [DIES-1:0][SEQ_W-1:0] seq_last_r;
  logic [SEQ_W-1:0] seq_step;
  logic [SEQ_W-1:0] seq_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_held_r <= '0;
      seq_seen_r   <= '0;
    end else begin
      for (int die = 0; die < DIES; die++) begin
        if (prog_accept && prog_die_hit[die] && i_prog.plane == '0) begin
          group_held_r[die] <= 1'b1;
          seq_seen_r[die]   <= 1'b1;
          seq_last_r[die]   <= i_prog.seq;
        end else if (o_prog_credit[die]) begin
          group_held_r[die] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    seq_last = '0;
    for (int die = 0; die < DIES; die++) begin
      if (prog_die_hit[die]) begin
        seq_last = seq_last_r[die];
      end
    end
  end

  assign seq_step = i_prog.seq - seq_last;

  // Check the out-of-band tags of program data
  logic prog_oob_legal;

  always_comb begin
    prog_oob_legal = 1'b1;
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      if ((i_prog.oob[unit].kind == OOB_DATA) && (int'(i_prog.oob[unit].lba) >= USER_LBAS)) begin
        prog_oob_legal = 1'b0;
      end
      if ((i_prog.oob[unit].kind == OOB_MAP) && (int'(i_prog.oob[unit].lba) >= SEGMENTS)) begin
        prog_oob_legal = 1'b0;
      end
    end
  end

  property p_held(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_uid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) hrd_accept |-> !uid_busy_r[i_hrd.uid] || (o_hrd_done_valid && (o_hrd_done.uid == i_hrd.uid)));
  a_uid_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hrd_done_valid |-> uid_busy_r[o_hrd_done.uid]);
  a_mslot_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) mrd_accept |-> !mslot_busy_r[i_mrd.mslot] ||
      (o_mrd_done_valid && (o_mrd_done.mslot == i_mrd.mslot)));
  a_slot_read_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_mrd_valid && i_mrd.slot_read |-> i_mrd.ppa == '0 && int'(i_mrd.src_mslot) >=
      MSLOT_WBT_BASE && int'(i_mrd.src_mslot) < MSLOT_WBT_BASE + WBT_ENTRIES);
  a_mslot_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mrd_done_valid |-> mslot_busy_r[o_mrd_done.mslot]);
  a_srd_mslot_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) srd_accept |-> !mslot_busy_r[i_srd.mslot] ||
      (o_srd_done_valid && (o_srd_done.mslot == i_srd.mslot)));
  a_srd_mslot_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_srd_valid |-> i_srd.mslot inside {META_SLOT_W'(MSLOT_GC_SUMMARY_BASE),
                                         META_SLOT_W'(MSLOT_GC_SUMMARY_BASE + 1)});
  a_srd_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_srd_done_valid |-> mslot_busy_r[o_srd_done.mslot]);
  a_fdesc_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) op_open_r |-> o_fdesc_valid && (o_fdesc.id == op_open_id_r));
  a_fdesc_stable :
  assert property (p_held(o_fdesc_valid, i_fdesc_ready, o_fdesc));
  a_fdesc_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_fdesc_valid |-> o_flash_live);
  a_die_id_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) |(die_request) && live_r |-> die_id_any);
  a_ready_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !o_sweep_done |-> !(o_hrd_ready || o_mrd_ready || o_grd_ready || o_srd_ready || o_prog_ready ||
                         o_erase_ready || o_fcomp_ready));
  a_hrd_stable :
  assert property (p_held(i_hrd_valid, o_hrd_ready, i_hrd));
  a_mrd_stable :
  assert property (p_held(i_mrd_valid, o_mrd_ready, i_mrd));
  a_grd_stable :
  assert property (p_held(i_grd_valid, o_grd_ready, i_grd));
  a_srd_stable :
  assert property (p_held(i_srd_valid, o_srd_ready, i_srd));
  a_prog_stable :
  assert property (p_held(i_prog_valid, o_prog_ready, i_prog));
  a_prog_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) prog_accept && i_prog.plane == '0 |-> (group_held_r & prog_die_hit) == '0);
  a_prog_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (o_prog_credit & ~group_held_r) == '0);
  a_prog_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_valid |-> o_prog_ready);
  a_prog_seq_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) prog_accept && i_prog.plane == '0 &&
      (seq_seen_r & prog_die_hit) != '0 |-> seq_step != '0 && !seq_step[SEQ_W-1]);
  a_erase_stable :
  assert property (p_held(i_erase_valid, o_erase_ready, i_erase));
  a_hrd_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_hrd_valid && !i_hrd.zero |-> int'(i_hrd.ppa.die) < DIES &&
      int'(i_hrd.ppa.sb) < SUPERBLOCKS && int'(i_hrd.ppa.page) < PAGES);
  a_mrd_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_mrd_valid && !i_mrd.slot_read |-> int'(i_mrd.ppa.die) < DIES &&
      int'(i_mrd.ppa.sb) < SUPERBLOCKS && int'(i_mrd.ppa.page) < PAGES);
  a_grd_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grd_valid |-> int'(i_grd.ppa.die) < DIES && int'(i_grd.ppa.sb) < SUPERBLOCKS &&
      int'(i_grd.ppa.page) < PAGES);
  a_srd_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_srd_valid |-> int'(i_srd.ppa.die) < DIES && int'(i_srd.ppa.sb) < SUPERBLOCKS &&
      int'(i_srd.ppa.page) < PAGES);
  a_prog_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_valid |-> int'(i_prog.die) < DIES && int'(i_prog.sb) < SUPERBLOCKS &&
      int'(i_prog.page) < PAGES);
  a_prog_oob :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_prog_valid |-> prog_oob_legal);
  a_map_page_size :
  assert property (@(posedge i_clk) SEG_ENTRIES * 4 == MAP_PAGE_UNITS * 4096);
  a_erase_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_erase_valid |-> int'(i_erase.die) < DIES && int'(i_erase.sb) < SUPERBLOCKS);
`endif

endmodule
