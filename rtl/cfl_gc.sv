// Garbage collector
module cfl_gc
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
    localparam int POOL_COUNT_W = $clog2(SUPERBLOCKS + 1),
    localparam int RETIRE_END_W = $clog2(PAGES * DIES * PLANES * UNITS_PER_PAGE + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  cfg_t i_cfg,
    output logic o_sweep_done,

    // Superblock state from the allocator
    input  logic                    i_vcount_valid,
    input  logic [        SB_W-1:0] i_vcount_sb,
    input  logic [    VCOUNT_W-1:0] i_vcount,
    input  logic                    i_sb_closed_valid,
    input  logic [        SB_W-1:0] i_sb_closed_sb,
    input  logic [    ECOUNT_W-1:0] i_sb_closed_ecount,
    input  logic                    i_sb_retire_valid,
    input  logic [        SB_W-1:0] i_sb_retire_sb,
    input  logic [RETIRE_END_W-1:0] i_sb_retire_end,
    input  logic [POOL_COUNT_W-1:0] i_free_count,
    input  logic [CREDIT_ADD_W-1:0] i_credit_add,
    input  logic [CREDIT_SUB_W-1:0] i_credit_sub,
    output logic                    o_gc_hold_host,

    // Failed die groups of a superblock to retire
    input logic [RETIRE_FAILS-1:0]               i_sb_retire_fail_valid,
    input logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] i_sb_retire_fail_group,

    // Relocations through the allocator
    output logic                   o_reloc_valid,
    input  logic                   i_reloc_ready,
    output reloc_req_t             o_reloc,
    input  logic                   i_reloc_evt_valid,
    input  reloc_evt_t             i_reloc_evt,
    output logic                   o_release_valid,
    input  logic                   i_release_ready,
    output sb_release_t            o_release,
    input  logic                   i_release_counted,
    output logic                   o_clear_count_valid,
    output logic        [SB_W-1:0] o_clear_count_sb,

    // Count query to the allocator
    output logic                o_vquery_valid,
    input  logic                i_vquery_ready,
    output logic [    SB_W-1:0] o_vquery_sb,
    input  logic                i_vanswer_valid,
    input  logic [    SB_W-1:0] i_vanswer_sb,
    input  logic [VCOUNT_W-1:0] i_vanswer_count,

    // Reads through the flash scheduler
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

    // Summary beats forwarded by the map
    input  logic                   i_gsum_valid,
    output logic                   o_gsum_ready,
    input  logic [     BEAT_W-1:0] i_gsum_data,
    input  logic                   i_gsum_last,
    input  logic [META_SLOT_W-1:0] i_gsum_mslot,

    // Map checks and commits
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

    // Status and counter events
    output logic o_gc_active,
    output logic o_gc_pad,
    output logic o_evt_victim,
    output logic o_evt_relocation,
    output logic o_evt_cas_fail,
    output logic o_evt_read_fail,
    output logic o_evt_map_loss_cleared
);

  localparam int OFFSET_W = PPA_W - SB_W;
  localparam int KINDS = 3;
  localparam int KIND_W = $clog2(KINDS);

  logic                                  select_sweep_done;
  logic                                  engine_sweep_done;
  logic                                  victim_valid;
  logic                                  victim_ready;
  logic [        SB_W-1:0]               victim_sb;
  logic [      KIND_W-1:0]               victim_kind;
  logic [    OFFSET_W-1:0]               victim_end;
  logic [RETIRE_FAILS-1:0]               retire_fail_valid;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_fail_group;
  logic                                  victim_done;
  logic                                  engine_busy;

  assign o_sweep_done = select_sweep_done && engine_sweep_done;


  cfl_gc_select #(
      .DIES       (DIES),
      .PLANES     (PLANES),
      .PAGES      (PAGES),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_select (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .o_sweep_done          (select_sweep_done),
      .i_vcount_valid        (i_vcount_valid),
      .i_vcount_sb           (i_vcount_sb),
      .i_vcount              (i_vcount),
      .i_sb_closed_valid     (i_sb_closed_valid),
      .i_sb_closed_sb        (i_sb_closed_sb),
      .i_sb_closed_ecount    (i_sb_closed_ecount),
      .i_sb_retire_valid     (i_sb_retire_valid),
      .i_sb_retire_sb        (i_sb_retire_sb),
      .i_sb_retire_end       (i_sb_retire_end),
      .i_sb_retire_fail_valid(i_sb_retire_fail_valid),
      .i_sb_retire_fail_group(i_sb_retire_fail_group),
      .i_free_count          (i_free_count),
      .i_credit_add          (i_credit_add),
      .i_credit_sub          (i_credit_sub),
      .i_check_taken         (o_gchk_valid && i_gchk_ready),
      .o_gc_hold_host        (o_gc_hold_host),
      .o_gc_active           (o_gc_active),
      .o_victim_valid        (victim_valid),
      .i_victim_ready        (victim_ready),
      .o_victim_sb           (victim_sb),
      .o_victim_kind         (victim_kind),
      .o_victim_end          (victim_end),
      .o_retire_fail_valid   (retire_fail_valid),
      .o_retire_fail_group   (retire_fail_group),
      .i_victim_done         (victim_done),
      .i_engine_busy         (engine_busy),
      .i_release_taken       (o_release_valid && i_release_ready),
      .i_release_counted     (i_release_counted),
      .o_evt_victim          (o_evt_victim)
  );

  cfl_gc_engine #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .USER_LBAS     (USER_LBAS),
      .SEG_ENTRIES   (SEG_ENTRIES),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_engine (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .o_sweep_done          (engine_sweep_done),
      .i_victim_valid        (victim_valid),
      .o_victim_ready        (victim_ready),
      .i_victim_sb           (victim_sb),
      .i_victim_kind         (victim_kind),
      .i_victim_end          (victim_end),
      .i_retire_fail_valid   (retire_fail_valid),
      .i_retire_fail_group   (retire_fail_group),
      .o_victim_done         (victim_done),
      .o_engine_busy         (engine_busy),
      .o_gc_pad              (o_gc_pad),
      .o_vquery_valid        (o_vquery_valid),
      .i_vquery_ready        (i_vquery_ready),
      .o_vquery_sb           (o_vquery_sb),
      .i_vanswer_valid       (i_vanswer_valid),
      .i_vanswer_sb          (i_vanswer_sb),
      .i_vanswer_count       (i_vanswer_count),
      .o_reloc_valid         (o_reloc_valid),
      .i_reloc_ready         (i_reloc_ready),
      .o_reloc               (o_reloc),
      .i_reloc_evt_valid     (i_reloc_evt_valid),
      .i_reloc_evt           (i_reloc_evt),
      .o_release_valid       (o_release_valid),
      .i_release_ready       (i_release_ready),
      .o_release             (o_release),
      .o_clear_count_valid   (o_clear_count_valid),
      .o_clear_count_sb      (o_clear_count_sb),
      .o_grd_valid           (o_grd_valid),
      .i_grd_ready           (i_grd_ready),
      .o_grd                 (o_grd),
      .i_grd_done_valid      (i_grd_done_valid),
      .i_grd_done            (i_grd_done),
      .o_srd_valid           (o_srd_valid),
      .i_srd_ready           (i_srd_ready),
      .o_srd                 (o_srd),
      .i_srd_done_valid      (i_srd_done_valid),
      .i_srd_done            (i_srd_done),
      .i_gsum_valid          (i_gsum_valid),
      .o_gsum_ready          (o_gsum_ready),
      .i_gsum_data           (i_gsum_data),
      .i_gsum_last           (i_gsum_last),
      .i_gsum_mslot          (i_gsum_mslot),
      .o_gcas_valid          (o_gcas_valid),
      .i_gcas_ready          (i_gcas_ready),
      .o_gcas                (o_gcas),
      .i_gcas_rsp_valid      (i_gcas_rsp_valid),
      .i_gcas_rsp            (i_gcas_rsp),
      .o_gchk_valid          (o_gchk_valid),
      .i_gchk_ready          (i_gchk_ready),
      .o_gchk_lba            (o_gchk_lba),
      .o_gchk_ppa            (o_gchk_ppa),
      .o_gchk_id             (o_gchk_id),
      .i_gchk_rsp_valid      (i_gchk_rsp_valid),
      .i_gchk_rsp_id         (i_gchk_rsp_id),
      .i_gchk_rsp_live       (i_gchk_rsp_live),
      .o_gmchk_valid         (o_gmchk_valid),
      .i_gmchk_ready         (i_gmchk_ready),
      .o_gmchk_segment       (o_gmchk_segment),
      .o_gmchk_ppa           (o_gmchk_ppa),
      .i_gmchk_rsp_valid     (i_gmchk_rsp_valid),
      .i_gmchk_rsp_live      (i_gmchk_rsp_live),
      .o_gforce_valid        (o_gforce_valid),
      .i_gforce_ready        (i_gforce_ready),
      .o_gforce_segment      (o_gforce_segment),
      .o_eflip_valid         (o_eflip_valid),
      .i_eflip_ready         (i_eflip_ready),
      .i_old_epoch_empty     (i_old_epoch_empty),
      .i_map_loss            (i_map_loss),
      .o_evt_relocation      (o_evt_relocation),
      .o_evt_cas_fail        (o_evt_cas_fail),
      .o_evt_read_fail       (o_evt_read_fail),
      .o_evt_map_loss_cleared(o_evt_map_loss_cleared)
  );


endmodule
