// Collector reads and GC slots
module cfl_gc_read
  import cfl_pkg::*;
#(
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    localparam int K_W = $clog2(SUMMARY_WORDS),
    localparam int PP_W = K_W - UNIT_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,
    output logic o_slot_wait,
    output logic o_drained,
    output logic o_walk_lost,
    output logic o_evt_read_fail,

    // Plane pages with live units from a summary
    input  logic                                 i_page_valid,
    output logic                                 o_page_ready,
    input  ppa_t                                 i_page_ppa,
    input  logic                                 i_page_bank,
    input  logic [          PP_W-1:0]            i_page_index,
    input  logic [UNITS_PER_PAGE-1:0]            i_page_mask,
    input  logic [UNITS_PER_PAGE-1:0][LBA_W-1:0] i_page_lba,

    // Plane pages of a walk
    input  logic i_walk_valid,
    output logic o_walk_ready,
    input  ppa_t i_walk_ppa,

    // Units read again after a failed program
    input  logic                 i_reread_valid,
    output logic                 o_reread_ready,
    input  logic [GC_PEND_W-1:0] i_reread_tag,
    input  logic [    LBA_W-1:0] i_reread_lba,
    input  ppa_t                 i_reread_ppa,

    // Pending table
    output logic                 o_alloc_valid,
    input  logic                 i_alloc_ready,
    output logic [    LBA_W-1:0] o_alloc_lba,
    output ppa_t                 o_alloc_ppa,
    output logic                 o_alloc_summary,
    output logic                 o_alloc_bank,
    output logic [      K_W-1:0] o_alloc_k,
    input  logic [GC_PEND_W-1:0] i_alloc_tag,
    output logic                 o_relq_valid,
    input  logic                 i_relq_ready,
    output logic [GC_PEND_W-1:0] o_relq_tag,
    output logic [GC_SLOT_W-1:0] o_relq_slot,
    output logic                 o_lost_valid,
    input  logic                 i_lost_ready,
    output logic [GC_PEND_W-1:0] o_lost_tag,
    input  logic                 i_slot_free_valid,
    input  logic [GC_SLOT_W-1:0] i_slot_free,

    // Checks of walked units
    output logic                 o_wchk_valid,
    input  logic                 i_wchk_ready,
    output logic [GC_SLOT_W-1:0] o_wchk_slot,
    output logic [    LBA_W-1:0] o_wchk_lba,
    output ppa_t                 o_wchk_ppa,
    output logic                 o_wmap_valid,
    input  logic                 i_wmap_ready,
    output logic [    SEG_W-1:0] o_wmap_segment,
    output ppa_t                 o_wmap_ppa,
    input  logic                 i_wres_valid,
    input  logic [GC_SLOT_W-1:0] i_wres_slot,
    input  logic                 i_wres_live,

    // Flash scheduler
    output logic      o_grd_valid,
    input  logic      i_grd_ready,
    output grd_req_t  o_grd,
    input  logic      i_grd_done_valid,
    input  grd_done_t i_grd_done
);

  localparam int UNITS = UNITS_PER_PAGE;
  localparam int RIDS = GC_SLOTS;
  localparam int RID_IDX_W = $clog2(RIDS);
  localparam int GRD_DEPTH = 2;
  localparam int DONE_W = RID_IDX_W + UNITS + UNITS * $bits(oob_t);
  localparam int GRD_W = $bits(grd_req_t);
  localparam int CHECK_DEPTH = 2;
  localparam int WCHK_W = GC_SLOT_W + LBA_W + PPA_W;
  localparam int WMAP_W = SEG_W + PPA_W;
  localparam int REQUESTS = 4;
  localparam int REQUEST_W = $clog2(REQUESTS);

  typedef enum logic [REQUEST_W-1:0] {
    REQ_NONE,
    REQ_REREAD,
    REQ_WALK,
    REQ_PAGE
  } request_e;

  // Read table, one entry per read in flight
  typedef struct packed {
    logic                            walk;
    ppa_t                            ppa;
    logic [UNITS-1:0]                mask;
    logic [UNITS-1:0][GC_SLOT_W-1:0] slot;
    logic [UNITS-1:0][GC_PEND_W-1:0] tag;
    logic [UNITS-1:0][LBA_W-1:0]     lba;
  } read_entry_t;

  // Slots and read IDs
  logic [GC_SLOTS-1:0] slot_busy_r;
  logic [RIDS-1:0] rid_busy_r;
  logic [GC_SLOTS-1:0] slot_alloc;
  logic [GC_SLOTS-1:0] slot_free;
  logic [RIDS-1:0] rid_alloc;
  logic [RIDS-1:0] rid_free;
  logic [$clog2(GC_SLOTS+1)-1:0] free_slots;
  logic any_rid;
  logic [RID_IDX_W-1:0] free_rid;
  read_entry_t table_r[RIDS];

  // Page builder
  logic page_valid_r;
  ppa_t page_ppa_r;
  logic page_bank_r;
  logic [PP_W-1:0] page_index_r;
  logic [UNITS-1:0] page_mask_r;
  logic [UNITS-1:0] page_todo_r;
  logic [UNITS-1:0][LBA_W-1:0] page_lba_r;
  logic [UNITS-1:0][GC_PEND_W-1:0] page_tag_r;
  logic [UNIT_W-1:0] page_unit;
  logic page_wants_tag;
  logic page_gets_tag;

  // Walked units found live
  logic live_empty;
  logic [GC_SLOT_W-1:0] live_slot;
  logic live_pop;
  logic [$clog2(GC_SLOTS+1)-1:0] live_count;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic live_full;
  logic grd_full;
  logic done_full;
  logic wchk_full;
  logic wmap_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GC_SLOTS-1:0][LBA_W-1:0] walk_lba_r;
  ppa_t [GC_SLOTS-1:0] walk_ppa_r;

  // Read issue
  request_e request;
  ppa_t issue_ppa;
  logic [UNITS-1:0] issue_mask;
  logic [UNITS-1:0][GC_PEND_W-1:0] issue_tag;
  logic [UNITS-1:0][LBA_W-1:0] issue_lba;
  logic [UNITS-1:0][GC_SLOT_W-1:0] issue_slot;
  logic [$clog2(GC_SLOTS+1)-1:0] issue_need;
  logic issue;
  logic grd_room;
  logic [$clog2(GRD_DEPTH+1)-1:0] grd_count;
  logic grd_empty;
  logic [GRD_W-1:0] grd_head;
  grd_req_t grd_push;

  // Completions and their units
  logic done_empty;
  logic [$clog2(RIDS+1)-1:0] done_count;
  logic [DONE_W-1:0] done_head;
  logic [RID_IDX_W-1:0] done_rid;
  logic [UNITS-1:0] done_fail;
  oob_t [UNITS-1:0] done_oob;
  read_entry_t done_entry;
  logic remain_valid_r;
  logic [UNITS-1:0] remain_r;
  logic [UNITS-1:0] remain;
  logic [UNIT_W-1:0] unit;
  logic [GC_SLOT_W-1:0] unit_slot;
  ppa_t unit_ppa;
  oob_t unit_oob;
  logic unit_bad;
  logic unit_walk_data;
  logic unit_walk_map;
  logic disp_relq;
  logic wchk_push;
  logic wchk_room;
  logic wchk_empty;
  logic [$clog2(CHECK_DEPTH+1)-1:0] wchk_count;
  logic [WCHK_W-1:0] wchk_head;
  logic wmap_push;
  logic wmap_room;
  logic wmap_empty;
  logic [$clog2(CHECK_DEPTH+1)-1:0] wmap_count;
  logic [WMAP_W-1:0] wmap_head;
  logic step;
  logic step_free;
  logic last_unit;

  // Find the lowest set unit of a page mask
  function automatic logic [UNIT_W-1:0] first_unit(input logic [UNITS-1:0] mask);
    first_unit = '0;
    for (int index = UNITS - 1; index >= 0; index--) begin
      if (mask[index]) begin
        first_unit = UNIT_W'(index);
      end
    end
  endfunction

  // Take pages one at a time and give each live unit a pending tag
  assign o_page_ready = !page_valid_r;
  assign page_unit = first_unit(page_todo_r);
  assign page_wants_tag = page_valid_r && (page_todo_r != '0);

  // Serve walked live units first, because they hold slots
  assign live_pop = !live_empty && i_relq_ready && i_alloc_ready;
  assign page_gets_tag = page_wants_tag && i_alloc_ready && !(!live_empty && i_relq_ready);
  assign o_alloc_valid = (!live_empty && i_relq_ready) || page_wants_tag;
  assign o_alloc_lba = (!live_empty && i_relq_ready) ? walk_lba_r[live_slot] :
      page_lba_r[page_unit];

  always_comb begin
    o_alloc_ppa = page_ppa_r;
    o_alloc_ppa.unit = page_unit;
    if (!live_empty && i_relq_ready) begin
      o_alloc_ppa = walk_ppa_r[live_slot];
    end
  end

  // Name the summary group entry of a page unit, for its commit
  assign o_alloc_summary = !(!live_empty && i_relq_ready);
  assign o_alloc_bank = page_bank_r;
  assign o_alloc_k = {page_index_r, page_unit};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_valid_r <= 1'b0;
    end else if (i_page_valid && o_page_ready) begin
      page_valid_r <= 1'b1;
    end else if (issue && (request == REQ_PAGE)) begin
      page_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_page_valid && o_page_ready) begin
      page_ppa_r   <= i_page_ppa;
      page_bank_r  <= i_page_bank;
      page_index_r <= i_page_index;
      page_mask_r  <= i_page_mask;
      page_todo_r  <= i_page_mask;
      page_lba_r   <= i_page_lba;
    end else if (page_gets_tag) begin
      page_todo_r[page_unit] <= 1'b0;
      page_tag_r[page_unit]  <= i_alloc_tag;
    end
  end

  cfl_fifo #(
      .DEPTH(GC_SLOTS),
      .WIDTH(GC_SLOT_W)
  ) u_walk_live (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_wres_valid && i_wres_live),
      .i_push_data(i_wres_slot),
      .i_pop      (live_pop),
      .o_head     (live_slot),
      .o_empty    (live_empty),
      .o_full     (live_full),
      .o_count    (live_count)
  );

  // Pick a read: retries, then walks, then summary pages. Slots go to
  // units in ascending order.
  always_comb begin
    logic [GC_SLOTS-1:0] available;
    free_slots = '0;
    for (int slot = 0; slot < GC_SLOTS; slot++) begin
      free_slots = free_slots + $bits(free_slots)'(!slot_busy_r[slot]);
    end

    any_rid  = 1'b0;
    free_rid = '0;
    for (int rid = RIDS - 1; rid >= 0; rid--) begin
      if (!rid_busy_r[rid]) begin
        any_rid  = 1'b1;
        free_rid = RID_IDX_W'(rid);
      end
    end

    request = REQ_NONE;
    issue_ppa = '0;
    issue_mask = '0;
    issue_tag = '0;
    issue_lba = '0;
    if (i_reread_valid && (free_slots >= 1)) begin
      request = REQ_REREAD;
      issue_ppa = i_reread_ppa;
      issue_ppa.unit = '0;
      issue_mask[i_reread_ppa.unit] = 1'b1;
      issue_tag[i_reread_ppa.unit] = i_reread_tag;
      issue_lba[i_reread_ppa.unit] = i_reread_lba;
    end else if (i_walk_valid && (int'(free_slots) >= UNITS)) begin
      request = REQ_WALK;
      issue_ppa = i_walk_ppa;
      issue_mask = '1;
    end else if (page_valid_r && (page_todo_r == '0) && (int'(free_slots) >= $countones(
            page_mask_r
        ))) begin
      request = REQ_PAGE;
      issue_ppa = page_ppa_r;
      issue_mask = page_mask_r;
      issue_tag = page_tag_r;
      issue_lba = page_lba_r;
    end
    issue_need = $bits(issue_need)'($countones(issue_mask));

    available  = ~slot_busy_r;
    slot_alloc = '0;
    issue_slot = '0;
    for (int index = 0; index < UNITS; index++) begin
      if (issue_mask[index]) begin
        for (int slot = GC_SLOTS - 1; slot >= 0; slot--) begin
          if (available[slot]) begin
            issue_slot[index] = GC_SLOT_W'(slot);
          end
        end
        available[issue_slot[index]]  = 1'b0;
        slot_alloc[issue_slot[index]] = 1'b1;
      end
    end
  end

  assign grd_room = (int'(grd_count) < GRD_DEPTH);
  assign issue = (request != REQ_NONE) && grd_room && any_rid;
  assign o_reread_ready = grd_room && any_rid && (free_slots >= 1);
  assign o_walk_ready = issue && (request == REQ_WALK);

  always_comb begin
    grd_push = '0;
    grd_push.rid = GC_RID_W'(free_rid);
    grd_push.ppa = issue_ppa;
    grd_push.unit_mask = issue_mask;
    for (int index = 0; index < UNITS; index++) begin
      if (issue_mask[index]) begin
        grd_push.gslot[index] = issue_slot[index];
      end
    end
  end

  cfl_fifo #(
      .DEPTH(GRD_DEPTH),
      .WIDTH(GRD_W)
  ) u_grd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (issue),
      .i_push_data(grd_push),
      .i_pop      (o_grd_valid && i_grd_ready),
      .o_head     (grd_head),
      .o_empty    (grd_empty),
      .o_full     (grd_full),
      .o_count    (grd_count)
  );

  assign o_grd_valid = !grd_empty;
  assign o_grd = grd_req_t'(grd_head);

  always_ff @(posedge i_clk) begin
    if (issue) begin
      table_r[free_rid].walk <= (request == REQ_WALK);
      table_r[free_rid].ppa  <= issue_ppa;
      table_r[free_rid].mask <= issue_mask;
      table_r[free_rid].slot <= issue_slot;
      table_r[free_rid].tag  <= issue_tag;
      table_r[free_rid].lba  <= issue_lba;
    end
  end

  // Queue completions, which arrive without a ready
  cfl_fifo #(
      .DEPTH(RIDS),
      .WIDTH(DONE_W)
  ) u_done (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_grd_done_valid),
      .i_push_data({i_grd_done.rid[RID_IDX_W-1:0], i_grd_done.fail, i_grd_done.oob}),
      .i_pop      (step && last_unit),
      .o_head     (done_head),
      .o_empty    (done_empty),
      .o_full     (done_full),
      .o_count    (done_count)
  );

  assign done_rid = done_head[DONE_W-1-:RID_IDX_W];
  assign done_fail = done_head[UNITS*$bits(oob_t)+:UNITS];
  assign done_oob = done_head[UNITS*$bits(oob_t)-1:0];
  assign done_entry = table_r[done_rid];

  // Hand out the units of the oldest completion, one per cycle
  assign remain = remain_valid_r ? remain_r : done_entry.mask;
  assign unit = first_unit(remain);
  assign last_unit = (remain & ~(UNITS'(1) << unit)) == '0;
  assign unit_slot = done_entry.slot[unit];
  assign unit_oob = done_oob[unit];

  always_comb begin
    unit_ppa = done_entry.ppa;
    unit_ppa.unit = unit;
  end

  // Fail a relocated unit that comes back as anything but data of its own LBA
  assign unit_bad = done_fail[unit] || (unit_oob.kind != OOB_DATA) ||
      (unit_oob.lba != done_entry.lba[unit]);
  assign unit_walk_data = !done_fail[unit] && (unit_oob.kind == OOB_DATA) &&
      (int'(unit_oob.lba) < USER_LBAS);
  assign unit_walk_map = !done_fail[unit] && (unit_oob.kind == OOB_MAP) &&
      (int'(unit_oob.lba) < SEGMENTS) && ((int'(unit) & (MAP_PAGE_UNITS - 1)) == 0);

  always_comb begin
    disp_relq = 1'b0;
    o_lost_valid = 1'b0;
    wchk_push = 1'b0;
    wmap_push = 1'b0;
    step = 1'b0;
    step_free = 1'b0;
    if (!done_empty) begin
      if (!done_entry.walk) begin
        if (unit_bad) begin
          o_lost_valid = 1'b1;
          step = i_lost_ready;
          step_free = step;
        end else begin
          disp_relq = live_empty;
          step = live_empty && i_relq_ready;
        end
      end else if (unit_walk_data) begin
        wchk_push = wchk_room;
        step = wchk_room;
      end else if (unit_walk_map) begin
        wmap_push = wmap_room;
        step = wmap_room;
        step_free = step;
      end else begin
        step = 1'b1;
        step_free = 1'b1;
      end
    end
  end

  // Flag walked units that cannot be read, whose LBA is unknown
  assign o_walk_lost = step && done_entry.walk && done_fail[unit];

  // Count every unit whose read failed, walked or relocated
  assign o_evt_read_fail = step && done_fail[unit];

  assign o_relq_valid = live_pop || disp_relq;
  assign o_relq_tag = live_pop ? i_alloc_tag : done_entry.tag[unit];
  assign o_relq_slot = live_pop ? live_slot : unit_slot;
  assign o_lost_tag = done_entry.tag[unit];

  // Queue checks of walked units, which keeps the check port off this path
  assign wchk_room = (int'(wchk_count) < CHECK_DEPTH);
  assign wmap_room = (int'(wmap_count) < CHECK_DEPTH);

  cfl_fifo #(
      .DEPTH(CHECK_DEPTH),
      .WIDTH(WCHK_W)
  ) u_wchk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (wchk_push),
      .i_push_data({unit_slot, unit_oob.lba, unit_ppa}),
      .i_pop      (o_wchk_valid && i_wchk_ready),
      .o_head     (wchk_head),
      .o_empty    (wchk_empty),
      .o_full     (wchk_full),
      .o_count    (wchk_count)
  );

  assign o_wchk_valid = !wchk_empty;
  assign o_wchk_slot  = wchk_head[WCHK_W-1-:GC_SLOT_W];
  assign o_wchk_lba   = wchk_head[PPA_W+:LBA_W];
  assign o_wchk_ppa   = wchk_head[PPA_W-1:0];

  cfl_fifo #(
      .DEPTH(CHECK_DEPTH),
      .WIDTH(WMAP_W)
  ) u_wmap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (wmap_push),
      .i_push_data({unit_oob.lba[SEG_W-1:0], unit_ppa}),
      .i_pop      (o_wmap_valid && i_wmap_ready),
      .o_head     (wmap_head),
      .o_empty    (wmap_empty),
      .o_full     (wmap_full),
      .o_count    (wmap_count)
  );

  assign o_wmap_valid = !wmap_empty;
  assign o_wmap_segment = wmap_head[WMAP_W-1-:SEG_W];
  assign o_wmap_ppa = wmap_head[PPA_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remain_valid_r <= 1'b0;
    end else if (step) begin
      remain_valid_r <= !last_unit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      remain_r <= remain & ~(UNITS'(1) << unit);
    end
  end

  // Keep what a walked data unit needs once it is found live
  always_ff @(posedge i_clk) begin
    if (wchk_push) begin
      walk_lba_r[unit_slot] <= unit_oob.lba;
      walk_ppa_r[unit_slot] <= unit_ppa;
    end
  end

  // Account for slots and read IDs
  always_comb begin
    slot_free = '0;
    if (i_slot_free_valid) begin
      slot_free[i_slot_free] = 1'b1;
    end
    if (step_free) begin
      slot_free[unit_slot] = 1'b1;
    end
    if (i_wres_valid && !i_wres_live) begin
      slot_free[i_wres_slot] = 1'b1;
    end
    rid_alloc = '0;
    rid_free  = '0;
    if (issue) begin
      rid_alloc[free_rid] = 1'b1;
    end
    if (step && last_unit) begin
      rid_free[done_rid] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      rid_busy_r  <= '0;
    end else begin
      slot_busy_r <= (slot_busy_r & ~slot_free) | (issue ? slot_alloc : '0);
      rid_busy_r  <= (rid_busy_r & ~rid_free) | rid_alloc;
    end
  end

  assign o_idle = (slot_busy_r == '0) && (rid_busy_r == '0) && !page_valid_r && live_empty &&
      done_empty && grd_empty && wchk_empty && wmap_empty;

  // Report reads held for slots, and a read side left holding only slots
  // whose units wait for their programs. A read held for slots reports only
  // once no unit is still being read or checked, because those units may yet
  // fill the open die group, and a pad asked for earlier stays asserted and
  // pads every group that the following relocations start.
  assign o_slot_wait = (slot_busy_r != '0) && (request == REQ_NONE) &&
      ((page_valid_r && (page_todo_r == '0)) || i_walk_valid || i_reread_valid) &&
      (rid_busy_r == '0) && live_empty && done_empty && wchk_empty && wmap_empty;
  assign o_drained = (slot_busy_r != '0) && (rid_busy_r == '0) && !page_valid_r && live_empty &&
      done_empty && grd_empty && wchk_empty && wmap_empty;

`ifndef SYNTHESIS
  // Every slot is freed by exactly one of its owners
  a_slot_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) ((i_slot_free_valid && step_free && (i_slot_free == unit_slot)) ||
      (i_slot_free_valid && i_wres_valid && !i_wres_live && (i_slot_free == i_wres_slot)) ||
      (step_free && i_wres_valid && !i_wres_live && (unit_slot == i_wres_slot))) == 1'b0)
  else $error("cfl_gc_read: one slot freed twice in a cycle");

  a_slot_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (slot_free & ~slot_busy_r) == '0)
  else $error("cfl_gc_read: free of an idle GC slot (%b)", slot_free & ~slot_busy_r);

  a_slot_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) issue |-> ((slot_alloc & slot_busy_r) == '0) && ($countones(
      slot_alloc
  ) == int'(issue_need)))
  else $error("cfl_gc_read: GC slot handed out twice");

  a_rid_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (rid_free & ~rid_busy_r) == '0)
  else $error("cfl_gc_read: completion of read %0d, which is not in flight", done_rid);

  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_grd_done_valid |-> (int'(i_grd_done.rid) < RIDS) &&
      rid_busy_r[i_grd_done.rid[RID_IDX_W-1:0]])
  else $error("cfl_gc_read: completion for read ID %0d not in flight", i_grd_done.rid);

  a_read_has_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) issue |-> (issue_mask != '0))
  else $error("cfl_gc_read: read without units");

  a_walk_live_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wres_valid |-> slot_busy_r[i_wres_slot])
  else $error("cfl_gc_read: walk result for idle slot %0d", i_wres_slot);

  a_queues_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (int'(live_count) <= $countones(
      slot_busy_r
  )) && (int'(done_count) <= $countones(
      rid_busy_r
  )))
  else $error("cfl_gc_read: queued units or completions exceed those in flight");

  a_grd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_grd_valid && !i_grd_ready |=> o_grd_valid && $stable(
      o_grd
  ))
  else $error("cfl_gc_read: GC read changed before it was taken");

  a_relq_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(live_pop && disp_relq))
  else $error("cfl_gc_read: two relocations queued in one cycle");
`endif

endmodule
