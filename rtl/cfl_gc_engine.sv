// Garbage-collection victim engine
module cfl_gc_engine
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEG_ENTRIES = 4096,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    localparam int OFFSET_W = PAGE_W + DIE_W + PLANE_W + UNIT_W,
    localparam int KINDS = 3,
    localparam int KIND_W = $clog2(KINDS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_sweep_done,

    // Victim from selection
    input  logic                                  i_victim_valid,
    output logic                                  o_victim_ready,
    input  logic [        SB_W-1:0]               i_victim_sb,
    input  logic [      KIND_W-1:0]               i_victim_kind,
    input  logic [    OFFSET_W-1:0]               i_victim_end,
    input  logic [RETIRE_FAILS-1:0]               i_retire_fail_valid,
    input  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] i_retire_fail_group,
    output logic                                  o_victim_done,
    output logic                                  o_engine_busy,
    output logic                                  o_gc_pad,

    // Count of the victim once its last CAS is answered
    output logic                o_vquery_valid,
    input  logic                i_vquery_ready,
    output logic [    SB_W-1:0] o_vquery_sb,
    input  logic                i_vanswer_valid,
    input  logic [    SB_W-1:0] i_vanswer_sb,
    input  logic [VCOUNT_W-1:0] i_vanswer_count,

    // Allocator
    output logic                   o_reloc_valid,
    input  logic                   i_reloc_ready,
    output reloc_req_t             o_reloc,
    input  logic                   i_reloc_evt_valid,
    input  reloc_evt_t             i_reloc_evt,
    output logic                   o_release_valid,
    input  logic                   i_release_ready,
    output sb_release_t            o_release,
    output logic                   o_clear_count_valid,
    output logic        [SB_W-1:0] o_clear_count_sb,

    // Flash scheduler
    output logic      o_grd_valid,
    input  logic      i_grd_ready,
    output grd_req_t  o_grd,
    input  logic      i_grd_done_valid,
    input  grd_done_t i_grd_done,
    output logic      o_srd_valid,
    input  logic      i_srd_ready,
    output srd_req_t  o_srd,
    input  logic      i_srd_done_valid,
    input  srd_done_t i_srd_done,

    // Summary beats
    input  logic                   i_gsum_valid,
    output logic                   o_gsum_ready,
    input  logic [     BEAT_W-1:0] i_gsum_data,
    input  logic                   i_gsum_last,
    input  logic [META_SLOT_W-1:0] i_gsum_mslot,

    // Map
    output logic                     o_gcas_valid,
    input  logic                     i_gcas_ready,
    output cas_req_t                 o_gcas,
    input  logic                     i_gcas_rsp_valid,
    input  cas_rsp_t                 i_gcas_rsp,
    output logic                     o_gchk_valid,
    input  logic                     i_gchk_ready,
    output logic     [    LBA_W-1:0] o_gchk_lba,
    output ppa_t                     o_gchk_ppa,
    output logic     [GC_PEND_W-1:0] o_gchk_id,
    input  logic                     i_gchk_rsp_valid,
    input  logic     [GC_PEND_W-1:0] i_gchk_rsp_id,
    input  logic                     i_gchk_rsp_live,
    output logic                     o_gmchk_valid,
    input  logic                     i_gmchk_ready,
    output logic     [    SEG_W-1:0] o_gmchk_segment,
    output ppa_t                     o_gmchk_ppa,
    input  logic                     i_gmchk_rsp_valid,
    input  logic                     i_gmchk_rsp_live,
    output logic                     o_gforce_valid,
    input  logic                     i_gforce_ready,
    output logic     [    SEG_W-1:0] o_gforce_segment,
    output logic                     o_eflip_valid,
    input  logic                     i_eflip_ready,
    input  logic                     i_old_epoch_empty,
    input  logic                     i_map_loss,

    // Counter events
    output logic o_evt_relocation,
    output logic o_evt_cas_fail,
    output logic o_evt_read_fail,
    output logic o_evt_map_loss_cleared
);

  localparam int UNITS_PER_SB = PAGES * DIES * PLANES * UNITS_PER_PAGE;
  localparam int K_W = $clog2(SUMMARY_WORDS);
  localparam int PP_W = K_W - UNIT_W;
  localparam int GROUP_W = OFFSET_W - K_W;
  localparam int GROUPS = (UNITS_PER_SB + SUMMARY_WORDS - 1) / SUMMARY_WORDS;
  localparam int GROUP_CNT_W = GROUP_W + 1;
  localparam int PPN_W = OFFSET_W - UNIT_W;
  localparam int PLANE_BITS = $clog2(PLANES);
  localparam int DIE_BITS = $clog2(DIES);
  localparam int DIE_GROUP_UNITS = PLANES * UNITS_PER_PAGE;
  localparam int BANKS = 2;
  localparam logic [KIND_W-1:0] KIND_WEAR = KIND_W'(1);
  localparam logic [KIND_W-1:0] KIND_RETIRE = KIND_W'(2);

  // Victim
  logic accept;
  logic [SB_W-1:0] sb_r;
  logic [KIND_W-1:0] kind_r;
  logic quiet;
  logic sweep_done;
  logic release_idle;
  logic running;

  // Summary groups
  logic [GROUP_CNT_W-1:0] group_next_r;
  logic load;
  logic load_bank;
  logic srd_valid_r;
  srd_req_t srd_r;
  logic [BANKS-1:0][GROUP_W-1:0] bank_group_r;
  logic trav_bank_r;
  logic scan_bank_r;

  // Banks
  logic [BANKS-1:0] bank_sweep_done;
  logic [BANKS-1:0] bank_idle;
  logic [BANKS-1:0] bank_start;
  logic [BANKS-1:0] bank_beat;
  logic [BANKS-1:0] bank_done;
  logic [BANKS-1:0] bank_failed;
  logic [BANKS-1:0] bank_failed_taken;
  logic [BANKS-1:0] bank_entry_valid;
  logic [BANKS-1:0] bank_entry_ready;
  logic [BANKS-1:0][K_W-1:0] bank_entry_k;
  logic [BANKS-1:0] bank_entry_map;
  logic [BANKS-1:0][LBA_W-1:0] bank_entry_value;
  logic [BANKS-1:0] bank_trav_done;
  logic [BANKS-1:0] bank_live;
  logic [BANKS-1:0] bank_answer;
  logic [BANKS-1:0] bank_page_valid;
  logic [BANKS-1:0] bank_page_ready;
  logic [BANKS-1:0][PP_W-1:0] bank_page_index;
  logic [BANKS-1:0][UNITS_PER_PAGE-1:0] bank_page_mask;
  logic [BANKS-1:0][UNITS_PER_PAGE-1:0][LBA_W-1:0] bank_page_lba;
  logic [BANKS-1:0] bank_scan_done;

  // Walks
  logic walk_idle;
  logic walk_valid;
  logic [PPN_W-1:0] walk_pp;
  logic walk_ready;

  // Between the parts
  logic entry_valid;
  logic entry_ready;
  logic [K_W-1:0] entry_k;
  logic entry_map;
  logic [LBA_W-1:0] entry_value;
  ppa_t entry_ppa;
  logic live_valid;
  logic live_bank;
  logic [K_W-1:0] live_k;
  logic answer_valid;
  logic answer_bank;
  logic page_valid;
  logic page_ready;
  ppa_t page_ppa;
  logic wchk_valid;
  logic wchk_ready;
  logic [GC_SLOT_W-1:0] wchk_slot;
  logic [LBA_W-1:0] wchk_lba;
  ppa_t wchk_ppa;
  logic wmap_valid;
  logic wmap_ready;
  logic [SEG_W-1:0] wmap_segment;
  ppa_t wmap_ppa;
  logic wres_valid;
  logic [GC_SLOT_W-1:0] wres_slot;
  logic wres_live;
  logic alloc_valid;
  logic alloc_ready;
  logic [LBA_W-1:0] alloc_lba;
  ppa_t alloc_ppa;
  logic alloc_summary;
  logic alloc_bank;
  logic [K_W-1:0] alloc_k;
  logic [GC_PEND_W-1:0] alloc_tag;
  logic order_valid;
  logic pend_sweep_done;
  logic [BANKS-1:0] group_idle;
  logic relq_valid;
  logic relq_ready;
  logic [GC_PEND_W-1:0] relq_tag;
  logic [GC_SLOT_W-1:0] relq_slot;
  logic lost_valid;
  logic lost_ready;
  logic [GC_PEND_W-1:0] lost_tag;
  logic reread_valid;
  logic reread_ready;
  logic [GC_PEND_W-1:0] reread_tag;
  logic [LBA_W-1:0] reread_lba;
  ppa_t reread_ppa;
  logic slot_free_valid;
  logic [GC_SLOT_W-1:0] slot_free;
  logic check_idle;
  logic walk_lost;
  logic read_idle;
  logic read_slot_wait;
  logic read_drained;
  logic pend_idle;
  logic pend_reloc_idle;

  // Convert a unit offset to its PPA
  function automatic ppa_t offset_ppa(input logic [SB_W-1:0] sb, input logic [OFFSET_W-1:0] offset);
    logic [PPN_W-1:0] plane_page;
    offset_ppa = '0;
    plane_page = offset[OFFSET_W-1:UNIT_W];
    offset_ppa.sb = sb;
    offset_ppa.unit = offset[UNIT_W-1:0];
    offset_ppa.plane = PLANE_W'(plane_page & PPN_W'(PLANES - 1));
    offset_ppa.die = DIE_W'((plane_page >> PLANE_BITS) & PPN_W'(DIES - 1));
    offset_ppa.page = PAGE_W'(plane_page >> (PLANE_BITS + DIE_BITS));
  endfunction

  // Find the offset of a group's summary unit
  function automatic logic [OFFSET_W-1:0] summary_offset(input logic [GROUP_CNT_W-1:0] group);
    if (int'(group) == GROUPS - 1) begin
      return OFFSET_W'(UNITS_PER_SB - 1);
    end
    return {GROUP_W'(group), K_W'(SUMMARY_WORDS - 1)};
  endfunction

  assign sweep_done = (&bank_sweep_done) && pend_sweep_done;
  assign o_sweep_done = sweep_done;

  // Take a victim
  assign o_victim_ready = release_idle && sweep_done;
  assign accept = i_victim_valid && o_victim_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_r   <= '0;
      kind_r <= '0;
    end else if (accept) begin
      sb_r   <= i_victim_sb;
      kind_r <= i_victim_kind;
    end
  end

  // Read summaries in group order into alternate banks
  assign load_bank = group_next_r[0];
  assign load = running && (kind_r != KIND_RETIRE) &&
      (int'(group_next_r) < GROUPS) && bank_idle[load_bank] && group_idle[load_bank] &&
      !srd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_next_r <= '0;
      srd_valid_r  <= 1'b0;
      trav_bank_r  <= 1'b0;
      scan_bank_r  <= 1'b0;
    end else begin
      if (accept) begin
        group_next_r <= '0;
        trav_bank_r  <= 1'b0;
        scan_bank_r  <= 1'b0;
      end else begin
        if (load) begin
          group_next_r <= group_next_r + 1'b1;
        end
        if (bank_trav_done[trav_bank_r]) begin
          trav_bank_r <= !trav_bank_r;
        end
        if (bank_scan_done[scan_bank_r]) begin
          scan_bank_r <= !scan_bank_r;
        end
      end
      if (load) begin
        srd_valid_r <= 1'b1;
      end else if (i_srd_ready) begin
        srd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      srd_r.ppa <= offset_ppa(sb_r, summary_offset(group_next_r));
      srd_r.mslot <= META_SLOT_W'(MSLOT_GC_SUMMARY_BASE) + META_SLOT_W'(load_bank);
      bank_group_r[load_bank] <= GROUP_W'(group_next_r);
    end
  end

  assign o_srd_valid = srd_valid_r;
  assign o_srd = srd_r;

  // Route beats and completions of the two summary slots
  assign o_gsum_ready = sweep_done;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_start[bank] = load && (load_bank == 1'(bank));
      bank_beat[bank] = i_gsum_valid && sweep_done &&
          (i_gsum_mslot == META_SLOT_W'(MSLOT_GC_SUMMARY_BASE + bank));
      bank_done[bank] = i_srd_done_valid &&
          (i_srd_done.mslot == META_SLOT_W'(MSLOT_GC_SUMMARY_BASE + bank));
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cfl_gc_bank #(
        .USER_LBAS     (USER_LBAS),
        .SEG_ENTRIES   (SEG_ENTRIES),
        .SEGMENTS      (SEGMENTS),
        .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_sweep_done  (bank_sweep_done[bank]),
        .o_idle        (bank_idle[bank]),
        .i_start       (bank_start[bank]),
        .i_beat_valid  (bank_beat[bank]),
        .i_beat_data   (i_gsum_data),
        .i_beat_last   (i_gsum_last),
        .i_done_valid  (bank_done[bank]),
        .i_done_fail   (i_srd_done.fail),
        .o_failed      (bank_failed[bank]),
        .i_failed_taken(bank_failed_taken[bank]),
        .i_trav_turn   (trav_bank_r == 1'(bank)),
        .o_entry_valid (bank_entry_valid[bank]),
        .i_entry_ready (bank_entry_ready[bank]),
        .o_entry_k     (bank_entry_k[bank]),
        .o_entry_map   (bank_entry_map[bank]),
        .o_entry_value (bank_entry_value[bank]),
        .o_trav_done   (bank_trav_done[bank]),
        .i_live_valid  (bank_live[bank]),
        .i_live_k      (live_k),
        .i_answer      (bank_answer[bank]),
        .i_scan_turn   (scan_bank_r == 1'(bank)),
        .o_page_valid  (bank_page_valid[bank]),
        .i_page_ready  (bank_page_ready[bank]),
        .o_page_index  (bank_page_index[bank]),
        .o_page_mask   (bank_page_mask[bank]),
        .o_page_lba    (bank_page_lba[bank]),
        .o_scan_done   (bank_scan_done[bank])
    );
  end

  // Send entries of the traversing bank to the checks
  assign entry_valid = bank_entry_valid[trav_bank_r];
  assign entry_k = bank_entry_k[trav_bank_r];
  assign entry_map = bank_entry_map[trav_bank_r];
  assign entry_value = bank_entry_value[trav_bank_r];
  assign entry_ppa = offset_ppa(sb_r, {bank_group_r[trav_bank_r], entry_k});

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_entry_ready[bank] = entry_ready && (trav_bank_r == 1'(bank));
      bank_live[bank] = live_valid && (live_bank == 1'(bank));
      bank_answer[bank] = answer_valid && (answer_bank == 1'(bank));
      bank_page_ready[bank] = page_ready && (scan_bank_r == 1'(bank));
    end
  end

  // Send pages of the scanning bank to the reads
  assign page_valid = bank_page_valid[scan_bank_r];
  assign page_ppa = offset_ppa(
      sb_r, {bank_group_r[scan_bank_r], bank_page_index[scan_bank_r], UNIT_W'(0)}
  );

  // Walk whole plane pages of a retired superblock or of a group whose
  // summary could not be read
  cfl_gc_walk #(
      .DIES  (DIES),
      .PLANES(PLANES),
      .PAGES (PAGES)
  ) u_walk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_idle             (walk_idle),
      .i_accept           (accept),
      .i_retire           (i_victim_kind == KIND_RETIRE),
      .i_victim_end       (i_victim_end),
      .i_retire_fail_valid(i_retire_fail_valid),
      .i_retire_fail_group(i_retire_fail_group),
      .i_bank_failed      (bank_failed),
      .o_bank_failed_taken(bank_failed_taken),
      .i_bank_group       (bank_group_r),
      .o_walk_valid       (walk_valid),
      .i_walk_ready       (walk_ready),
      .o_walk_pp          (walk_pp)
  );


  cfl_gc_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_idle           (check_idle),
      .i_entry_valid    (entry_valid),
      .o_entry_ready    (entry_ready),
      .i_entry_bank     (trav_bank_r),
      .i_entry_k        (entry_k),
      .i_entry_map      (entry_map),
      .i_entry_value    (entry_value),
      .i_entry_ppa      (entry_ppa),
      .i_wchk_valid     (wchk_valid),
      .o_wchk_ready     (wchk_ready),
      .i_wchk_slot      (wchk_slot),
      .i_wchk_lba       (wchk_lba),
      .i_wchk_ppa       (wchk_ppa),
      .i_wmap_valid     (wmap_valid),
      .o_wmap_ready     (wmap_ready),
      .i_wmap_segment   (wmap_segment),
      .i_wmap_ppa       (wmap_ppa),
      .o_live_valid     (live_valid),
      .o_live_bank      (live_bank),
      .o_live_k         (live_k),
      .o_answer_valid   (answer_valid),
      .o_answer_bank    (answer_bank),
      .o_wres_valid     (wres_valid),
      .o_wres_slot      (wres_slot),
      .o_wres_live      (wres_live),
      .o_gchk_valid     (o_gchk_valid),
      .i_gchk_ready     (i_gchk_ready),
      .o_gchk_lba       (o_gchk_lba),
      .o_gchk_ppa       (o_gchk_ppa),
      .o_gchk_id        (o_gchk_id),
      .i_gchk_rsp_valid (i_gchk_rsp_valid),
      .i_gchk_rsp_id    (i_gchk_rsp_id),
      .i_gchk_rsp_live  (i_gchk_rsp_live),
      .o_gmchk_valid    (o_gmchk_valid),
      .i_gmchk_ready    (i_gmchk_ready),
      .o_gmchk_segment  (o_gmchk_segment),
      .o_gmchk_ppa      (o_gmchk_ppa),
      .i_gmchk_rsp_valid(i_gmchk_rsp_valid),
      .i_gmchk_rsp_live (i_gmchk_rsp_live),
      .o_gforce_valid   (o_gforce_valid),
      .i_gforce_ready   (i_gforce_ready),
      .o_gforce_segment (o_gforce_segment)
  );

  cfl_gc_read #(
      .USER_LBAS     (USER_LBAS),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_read (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_idle           (read_idle),
      .o_slot_wait      (read_slot_wait),
      .o_drained        (read_drained),
      .o_walk_lost      (walk_lost),
      .o_evt_read_fail  (o_evt_read_fail),
      .i_page_valid     (page_valid),
      .o_page_ready     (page_ready),
      .i_page_ppa       (page_ppa),
      .i_page_bank      (scan_bank_r),
      .i_page_index     (bank_page_index[scan_bank_r]),
      .i_page_mask      (bank_page_mask[scan_bank_r]),
      .i_page_lba       (bank_page_lba[scan_bank_r]),
      .i_walk_valid     (walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk_ppa       (offset_ppa(sb_r, {walk_pp, UNIT_W'(0)})),
      .i_reread_valid   (reread_valid),
      .o_reread_ready   (reread_ready),
      .i_reread_tag     (reread_tag),
      .i_reread_lba     (reread_lba),
      .i_reread_ppa     (reread_ppa),
      .o_alloc_valid    (alloc_valid),
      .i_alloc_ready    (alloc_ready),
      .o_alloc_lba      (alloc_lba),
      .o_alloc_ppa      (alloc_ppa),
      .o_alloc_summary  (alloc_summary),
      .o_alloc_bank     (alloc_bank),
      .o_alloc_k        (alloc_k),
      .i_alloc_tag      (alloc_tag),
      .o_relq_valid     (relq_valid),
      .i_relq_ready     (relq_ready),
      .o_relq_tag       (relq_tag),
      .o_relq_slot      (relq_slot),
      .o_lost_valid     (lost_valid),
      .i_lost_ready     (lost_ready),
      .o_lost_tag       (lost_tag),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free      (slot_free),
      .o_wchk_valid     (wchk_valid),
      .i_wchk_ready     (wchk_ready),
      .o_wchk_slot      (wchk_slot),
      .o_wchk_lba       (wchk_lba),
      .o_wchk_ppa       (wchk_ppa),
      .o_wmap_valid     (wmap_valid),
      .i_wmap_ready     (wmap_ready),
      .o_wmap_segment   (wmap_segment),
      .o_wmap_ppa       (wmap_ppa),
      .i_wres_valid     (wres_valid),
      .i_wres_slot      (wres_slot),
      .i_wres_live      (wres_live),
      .o_grd_valid      (o_grd_valid),
      .i_grd_ready      (i_grd_ready),
      .o_grd            (o_grd),
      .i_grd_done_valid (i_grd_done_valid),
      .i_grd_done       (i_grd_done)
  );

  // Record the check order of each group's data entries for its commit
  assign order_valid = entry_valid && entry_ready && !entry_map;

  cfl_gc_pend u_pend (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_sweep_done     (pend_sweep_done),
      .o_idle           (pend_idle),
      .o_reloc_idle     (pend_reloc_idle),
      .i_cold           (kind_r == KIND_WEAR),
      .i_victim_start   (accept),
      .i_group_start    (bank_start),
      .i_order_valid    (order_valid),
      .i_order_bank     (trav_bank_r),
      .i_order_k        (entry_k),
      .i_live_valid     (live_valid),
      .i_live_bank      (live_bank),
      .i_group_scanned  (bank_scan_done),
      .o_group_idle     (group_idle),
      .i_alloc_valid    (alloc_valid),
      .o_alloc_ready    (alloc_ready),
      .i_alloc_lba      (alloc_lba),
      .i_alloc_ppa      (alloc_ppa),
      .i_alloc_summary  (alloc_summary),
      .i_alloc_bank     (alloc_bank),
      .i_alloc_k        (alloc_k),
      .o_alloc_tag      (alloc_tag),
      .i_relq_valid     (relq_valid),
      .o_relq_ready     (relq_ready),
      .i_relq_tag       (relq_tag),
      .i_relq_slot      (relq_slot),
      .i_lost_valid     (lost_valid),
      .o_lost_ready     (lost_ready),
      .i_lost_tag       (lost_tag),
      .o_reread_valid   (reread_valid),
      .i_reread_ready   (reread_ready),
      .o_reread_tag     (reread_tag),
      .o_reread_lba     (reread_lba),
      .o_reread_ppa     (reread_ppa),
      .o_slot_free_valid(slot_free_valid),
      .o_slot_free      (slot_free),
      .o_reloc_valid    (o_reloc_valid),
      .i_reloc_ready    (i_reloc_ready),
      .o_reloc          (o_reloc),
      .i_reloc_evt_valid(i_reloc_evt_valid),
      .i_reloc_evt      (i_reloc_evt),
      .o_gcas_valid     (o_gcas_valid),
      .i_gcas_ready     (i_gcas_ready),
      .o_gcas           (o_gcas),
      .i_gcas_rsp_valid (i_gcas_rsp_valid),
      .i_gcas_rsp       (i_gcas_rsp),
      .o_evt_relocation (o_evt_relocation),
      .o_evt_cas_fail   (o_evt_cas_fail)
  );

  // Detect the end of the victim's work
  assign quiet = (&bank_idle) && ((kind_r == KIND_RETIRE) || (int'(group_next_r) == GROUPS)) &&
      walk_idle && !srd_valid_r && check_idle && read_idle && pend_idle;

  cfl_gc_release u_release (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .o_idle                (release_idle),
      .o_running             (running),
      .o_victim_done         (o_victim_done),
      .o_engine_busy         (o_engine_busy),
      .i_accept              (accept),
      .i_retire              (i_victim_kind == KIND_RETIRE),
      .i_sb                  (sb_r),
      .i_quiet               (quiet),
      .i_walk_lost           (walk_lost),
      .i_map_loss            (i_map_loss),
      .o_vquery_valid        (o_vquery_valid),
      .i_vquery_ready        (i_vquery_ready),
      .o_vquery_sb           (o_vquery_sb),
      .i_vanswer_valid       (i_vanswer_valid),
      .i_vanswer_sb          (i_vanswer_sb),
      .i_vanswer_count       (i_vanswer_count),
      .o_eflip_valid         (o_eflip_valid),
      .i_eflip_ready         (i_eflip_ready),
      .i_old_epoch_empty     (i_old_epoch_empty),
      .o_release_valid       (o_release_valid),
      .i_release_ready       (i_release_ready),
      .o_release             (o_release),
      .o_clear_count_valid   (o_clear_count_valid),
      .o_clear_count_sb      (o_clear_count_sb),
      .o_evt_map_loss_cleared(o_evt_map_loss_cleared)
  );

  // Ask for the open GC die groups to be padded once the victim can move on
  // only when its relocations are programmed, because nothing else may fill
  // those groups. That includes a summary load that waits for the commit of
  // the bank's previous group. A pad any earlier would cost write
  // amplification.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gc_pad <= 1'b0;
    end else begin
      o_gc_pad <= running && pend_reloc_idle && (read_slot_wait || (read_drained &&
          (&bank_idle) && ((kind_r == KIND_RETIRE) || (int'(group_next_r) == GROUPS) ||
          !group_idle[load_bank]) && walk_idle && !srd_valid_r && check_idle));
    end
  end

`ifndef SYNTHESIS
  if ((DIES != 2 ** DIE_BITS) || (PLANES != 2 ** PLANE_BITS) || (GROUPS > 2 ** GROUP_W)) begin : g_bad_geometry
    $error(
        "cfl_gc_engine needs power-of-two DIES and PLANES and at most %0d summary groups",
        2 ** GROUP_W
    );
  end

  a_victim_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_valid |-> (i_victim_kind <= KIND_RETIRE))
  else $error("cfl_gc_engine: victim kind %0d", i_victim_kind);

  a_retire_end_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_valid && (i_victim_kind == KIND_RETIRE) |-> (i_victim_end[UNIT_W-1:0] == '0) &&
      (int'(i_victim_end) <= UNITS_PER_SB))
  else $error("cfl_gc_engine: retire walk end %0d", i_victim_end);

  // Find which listed die groups lie before a walk end
  function automatic logic [RETIRE_FAILS-1:0] fails_before_end(
      input logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] group, input logic [OFFSET_W-1:0] walk_end);
    for (int index = 0; index < RETIRE_FAILS; index++) begin
      fails_before_end[index] = int'(group[index]) * DIE_GROUP_UNITS < int'(walk_end);
    end
  endfunction

  // A failed die group was issued, so it lies before the end of the walk
  a_retire_fail_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_valid && (i_victim_kind == KIND_RETIRE) |-> (i_retire_fail_valid & ~fails_before_end(
      i_retire_fail_group, i_victim_end
  )) == '0)
  else $error("cfl_gc_engine: failed die group past the retire walk end %0d", i_victim_end);

  a_victim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_valid && !o_victim_ready |=> i_victim_valid && $stable(
      {i_victim_sb, i_victim_kind, i_victim_end, i_retire_fail_valid, i_retire_fail_group}
  ))
  else $error("cfl_gc_engine: victim changed before it was taken");

  a_srd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_srd_valid && !i_srd_ready |=> o_srd_valid && $stable(
      o_srd
  ))
  else $error("cfl_gc_engine: summary read changed before it was taken");

  a_summary_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gsum_valid && sweep_done |-> (bank_beat != '0))
  else $error("cfl_gc_engine: summary beat for metadata slot %0d", i_gsum_mslot);

`endif

endmodule
