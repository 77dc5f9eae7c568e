// Curitiba-FTL top level
module cfl_top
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
    parameter bit HOST_MAP_EN = 1'b1,
    parameter bit COLD_STREAM_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host commands and responses
    input  logic  i_cmd_valid,
    output logic  o_cmd_ready,
    input  hcmd_t i_cmd,
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output hrsp_t o_rsp,

    // Flash descriptors and completions
    output logic   o_fdesc_valid,
    input  logic   i_fdesc_ready,
    output fdesc_t o_fdesc,
    input  logic   i_fcomp_valid,
    output logic   o_fcomp_ready,
    input  fcomp_t i_fcomp,
    input  logic   i_flash_idle,

    // Export stream
    output logic              o_exp_tvalid,
    input  logic              i_exp_tready,
    output logic [BEAT_W-1:0] o_exp_tdata,
    output logic              o_exp_tlast,

    // Metadata out stream
    output logic                   o_mout_tvalid,
    input  logic                   i_mout_tready,
    output logic [     BEAT_W-1:0] o_mout_tdata,
    output logic                   o_mout_tlast,
    output logic [META_SLOT_W-1:0] o_mout_tdest,

    // Metadata in stream
    input  logic                   i_min_tvalid,
    output logic                   o_min_tready,
    input  logic [     BEAT_W-1:0] i_min_tdata,
    input  logic                   i_min_tlast,
    input  logic [META_SLOT_W-1:0] i_min_tid,

    // APB4 registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr
);

  // Block state
  cfg_t                          cfg;
  logic                          block_ready;
  logic                          flash_live;
  logic                          read_only;
  logic                          map_loss;
  logic                          clear_map_loss;
  logic                          sweep_done_map;
  logic                          sweep_done_alloc;
  logic                          sweep_done_fsch;

  // Unit requests and responses
  logic                          ureq_valid;
  logic                          ureq_ready;
  mreq_t                         ureq;
  logic                          ursp_valid;
  mrsp_t                         ursp;
  logic                          wake_valid;
  logic        [      WBI_W-1:0] wake_wbi;
  logic                          eleave_valid;
  logic                          eleave_epoch;

  // Write buffer
  logic                          wba_valid;
  logic                          wba_ready;
  logic        [      LBA_W-1:0] wba_lba;
  logic        [    HSLOT_W-1:0] wba_slot;
  logic        [        WBI_W:0] wb_head;
  logic        [        WBI_W:0] wb_tail;
  logic                          padw_valid;
  logic                          padw_ready;
  logic        [      WBI_W-1:0] padw_wbi;
  logic                          commit_valid;
  logic        [      WBI_W-1:0] commit_wbi;

  // Commit CAS and valid counts
  logic                          acas_valid;
  logic                          acas_ready;
  cas_req_t                      acas;
  logic                          acas_rsp_valid;
  cas_rsp_t                      acas_rsp;
  logic                          vdelta_valid;
  logic                          vdelta_ready;
  vdelta_t                       vdelta;

  // Map writeback and padding
  logic                          wbk_valid;
  logic                          wbk_ready;
  wbk_beat_t                     wbk;
  logic                          wbk_place_valid;
  wbk_place_t                    wbk_place;
  logic                          wbk_done_valid;
  wbk_done_t                     wbk_done;
  logic                          padp_valid;
  logic                          padp_ready;
  ppa_t                          padp;

  // Flash work
  logic                          mrd_valid;
  logic                          mrd_ready;
  mrd_req_t                      mrd;
  logic                          mrd_done_valid;
  mrd_done_t                     mrd_done;
  logic                          hrd_valid;
  logic                          hrd_ready;
  hrd_req_t                      hrd;
  logic                          hrd_done_valid;
  hrd_done_t                     hrd_done;
  logic                          prog_valid;
  logic                          prog_ready;
  prog_req_t                     prog;
  logic        [       DIES-1:0] prog_credit;
  logic                          prog_evt_valid;
  prog_evt_t                     prog_evt;
  logic                          erase_valid;
  logic                          erase_ready;
  erase_req_t                    erase;
  logic                          erase_done_valid;
  erase_done_t                   erase_done;

  // Counter events
  logic                          evt_busy_tag;
  logic                          evt_invalid;
  logic                          evt_integrity;
  logic                          evt_read_fail;
  logic                          evt_gc_read_fail;
  logic                          evt_write_unit;
  logic                          evt_read_unit;
  logic                          evt_fallback_disabled;
  logic                          evt_map_read;
  logic                          evt_map_writeback;
  logic                          evt_stale_beat;
  logic                          evt_prog_host;
  logic                          evt_prog_map;
  logic                          evt_prog_summary;
  logic                          evt_erase;
  logic                          evt_prog_fail;
  logic                          evt_erase_fail;
  logic                          evt_retired;
  logic                          evt_unknown;
  logic                          evt_stale;

  // Garbage collector
  logic                          gcas_valid;
  cas_req_t                      gcas;
  logic                          gcas_ready;
  logic                          gcas_rsp_valid;
  cas_rsp_t                      gcas_rsp;
  logic                          gchk_valid;
  logic        [      LBA_W-1:0] gchk_lba;
  ppa_t                          gchk_ppa;
  logic        [  GC_PEND_W-1:0] gchk_id;
  logic                          gchk_ready;
  logic                          gchk_rsp_valid;
  logic        [  GC_PEND_W-1:0] gchk_rsp_id;
  logic                          gchk_rsp_live;
  logic                          gmchk_valid;
  logic        [      SEG_W-1:0] gmchk_segment;
  ppa_t                          gmchk_ppa;
  logic                          gmchk_ready;
  logic                          gmchk_rsp_valid;
  logic                          gmchk_rsp_live;
  logic                          gforce_valid;
  logic                          gforce_ready;
  logic        [      SEG_W-1:0] gforce_segment;
  logic                          gsum_valid;
  logic                          gsum_ready;
  logic        [     BEAT_W-1:0] gsum_data;
  logic                          gsum_last;
  logic        [META_SLOT_W-1:0] gsum_mslot;
  logic                          eflip_valid;
  logic                          eflip_ready;
  logic                          old_epoch_empty;
  logic                          grd_valid;
  grd_req_t                      grd;
  logic                          grd_ready;
  logic                          grd_done_valid;
  grd_done_t                     grd_done;
  logic                          srd_valid;
  srd_req_t                      srd;
  logic                          srd_ready;
  logic                          srd_done_valid;
  srd_done_t                     srd_done;
  logic                          sb_closed_valid;
  logic        [       SB_W-1:0] sb_closed_sb;
  logic        [   ECOUNT_W-1:0] sb_closed_ecount;
  logic                          sb_retire_valid;
  logic        [       SB_W-1:0] sb_retire_sb;
  logic                          vcount_valid;
  logic        [       SB_W-1:0] vcount_sb;
  logic        [   VCOUNT_W-1:0] vcount;
  logic                          vquery_valid;
  logic        [       SB_W-1:0] vquery_sb;
  logic                          vquery_ready;
  logic                          vanswer_valid;
  logic        [       SB_W-1:0] vanswer_sb;
  logic        [   VCOUNT_W-1:0] vanswer_count;
  logic                          gc_hold_host;
  logic                          gc_pad;
  logic                          reloc_valid;
  logic                          reloc_ready;
  reloc_req_t                    reloc;
  logic                          reloc_evt_valid;
  reloc_evt_t                    reloc_evt;
  logic                          release_valid;
  logic                          release_ready;
  sb_release_t                   release_sb;
  logic                          release_counted;
  logic                          clear_count_valid;
  logic        [       SB_W-1:0] clear_count_sb;
  logic                          gc_active;
  logic                          sweep_done_gc;
  logic                          evt_prog_gc;
  logic                          evt_gc_victim;
  logic                          evt_gc_relocation;
  logic                          evt_gc_cas_fail;
  logic                          evt_map_loss_cleared;

  // Host-held map
  logic                          hvr_valid;
  logic                          hvr_ready;
  hvr_req_t                      hvr;
  logic                          hvr_rsp_valid;
  hvr_rsp_t                      hvr_rsp;
  logic                          hmc_valid;
  logic                          hmc_ready;
  hmc_req_t                      hmc;
  logic                          hmr_valid;
  logic                          hmr_ready;
  hmc_rsp_t                      hmr;
  logic                          hint_valid;
  logic                          hint_ready;
  logic        [SUBREGION_W-1:0] hint_subregion;
  logic                          dirty_valid;
  logic                          dirty_ready;
  logic        [      LBA_W-1:0] dirty_lba;
  logic                          xrd_valid;
  logic                          xrd_ready;
  logic        [      LBA_W-1:0] xrd_lba;
  logic                          xrd_rsp_valid;
  logic        [      LBA_W-1:0] xrd_rsp_lba;
  l2p_t                          xrd_rsp_entry;
  logic                          hjoin_valid;
  logic                          map_epoch;
  logic                          rotate_valid;
  logic                          rotate_ready;
  logic        [      KEY_W-1:0] stage_key;
  logic        [    NONCE_W-1:0] stage_nonce;
  key_state_e                    key_state;
  logic        [    EPOCH_W-1:0] hm_epoch;
  logic        [      GEN_W-1:0] hm_generation;
  logic                          gen_exhausted;
  logic                          evt_fallback_tag;
  logic                          evt_fallback_type;
  logic                          evt_fallback_subregion;
  logic                          evt_fallback_dirty;
  logic                          evt_fallback_oob;

  // Command intake
  cfl_cmd #(
      .USER_LBAS  (USER_LBAS),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_cmd (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_block_ready           (block_ready),
      .i_read_only             (read_only),
      .i_cmd_valid             (i_cmd_valid),
      .o_cmd_ready             (o_cmd_ready),
      .i_cmd                   (i_cmd),
      .o_rsp_valid             (o_rsp_valid),
      .i_rsp_ready             (i_rsp_ready),
      .o_rsp                   (o_rsp),
      .o_ureq_valid            (ureq_valid),
      .i_ureq_ready            (ureq_ready),
      .o_ureq                  (ureq),
      .i_ursp_valid            (ursp_valid),
      .i_ursp                  (ursp),
      .i_wake_valid            (wake_valid),
      .i_wake_wbi              (wake_wbi),
      .o_eleave_valid          (eleave_valid),
      .o_eleave_epoch          (eleave_epoch),
      .o_wba_valid             (wba_valid),
      .i_wba_ready             (wba_ready),
      .o_wba_lba               (wba_lba),
      .o_wba_slot              (wba_slot),
      .i_wb_head               (wb_head),
      .i_wb_tail               (wb_tail),
      .o_padw_valid            (padw_valid),
      .i_padw_ready            (padw_ready),
      .o_padw_wbi              (padw_wbi),
      .o_hrd_valid             (hrd_valid),
      .i_hrd_ready             (hrd_ready),
      .o_hrd                   (hrd),
      .i_hrd_done_valid        (hrd_done_valid),
      .i_hrd_done              (hrd_done),
      .o_hvr_valid             (hvr_valid),
      .i_hvr_ready             (hvr_ready),
      .o_hvr                   (hvr),
      .i_hvr_rsp_valid         (hvr_rsp_valid),
      .i_hvr_rsp               (hvr_rsp),
      .o_hmc_valid             (hmc_valid),
      .i_hmc_ready             (hmc_ready),
      .o_hmc                   (hmc),
      .i_hmr_valid             (hmr_valid),
      .o_hmr_ready             (hmr_ready),
      .i_hmr                   (hmr),
      .i_hint_valid            (hint_valid),
      .o_hint_ready            (hint_ready),
      .i_hint_subregion        (hint_subregion),
      .o_evt_busy_tag          (evt_busy_tag),
      .o_evt_invalid           (evt_invalid),
      .o_evt_integrity         (evt_integrity),
      .o_evt_read_fail         (evt_read_fail),
      .o_evt_write_unit        (evt_write_unit),
      .o_evt_read_unit         (evt_read_unit),
      .o_evt_fallback_tag      (evt_fallback_tag),
      .o_evt_fallback_type     (evt_fallback_type),
      .o_evt_fallback_subregion(evt_fallback_subregion),
      .o_evt_fallback_dirty    (evt_fallback_dirty),
      .o_evt_fallback_oob      (evt_fallback_oob),
      .o_evt_fallback_disabled (evt_fallback_disabled)
  );

  // Map cache and L2P pipeline
  cfl_map #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .USER_LBAS     (USER_LBAS),
      .SEG_ENTRIES   (SEG_ENTRIES),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_map (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_sweep_done       (sweep_done_map),
      .i_flash_live       (flash_live),
      .i_ureq_valid       (ureq_valid),
      .o_ureq_ready       (ureq_ready),
      .i_ureq             (ureq),
      .o_ursp_valid       (ursp_valid),
      .o_ursp             (ursp),
      .o_wake_valid       (wake_valid),
      .o_wake_wbi         (wake_wbi),
      .i_eleave_valid     (eleave_valid),
      .i_eleave_epoch     (eleave_epoch),
      .i_acas_valid       (acas_valid),
      .o_acas_ready       (acas_ready),
      .i_acas             (acas),
      .o_acas_rsp_valid   (acas_rsp_valid),
      .o_acas_rsp         (acas_rsp),
      .o_commit_valid     (commit_valid),
      .o_commit_wbi       (commit_wbi),
      .o_vdelta_valid     (vdelta_valid),
      .i_vdelta_ready     (vdelta_ready),
      .o_vdelta           (vdelta),
      .o_wbk_valid        (wbk_valid),
      .i_wbk_ready        (wbk_ready),
      .o_wbk              (wbk),
      .i_wbk_place_valid  (wbk_place_valid),
      .i_wbk_place        (wbk_place),
      .i_wbk_done_valid   (wbk_done_valid),
      .i_wbk_done         (wbk_done),
      .o_padp_valid       (padp_valid),
      .i_padp_ready       (padp_ready),
      .o_padp             (padp),
      .o_mrd_valid        (mrd_valid),
      .i_mrd_ready        (mrd_ready),
      .o_mrd              (mrd),
      .i_mrd_done_valid   (mrd_done_valid),
      .i_mrd_done         (mrd_done),
      .i_min_tvalid       (i_min_tvalid),
      .o_min_tready       (o_min_tready),
      .i_min_tdata        (i_min_tdata),
      .i_min_tlast        (i_min_tlast),
      .i_min_tid          (i_min_tid),
      .i_gcas_valid       (gcas_valid),
      .o_gcas_ready       (gcas_ready),
      .i_gcas             (gcas),
      .o_gcas_rsp_valid   (gcas_rsp_valid),
      .o_gcas_rsp         (gcas_rsp),
      .i_gchk_valid       (gchk_valid),
      .o_gchk_ready       (gchk_ready),
      .i_gchk_lba         (gchk_lba),
      .i_gchk_ppa         (gchk_ppa),
      .i_gchk_id          (gchk_id),
      .o_gchk_rsp_valid   (gchk_rsp_valid),
      .o_gchk_rsp_id      (gchk_rsp_id),
      .o_gchk_rsp_live    (gchk_rsp_live),
      .i_gmchk_valid      (gmchk_valid),
      .o_gmchk_ready      (gmchk_ready),
      .i_gmchk_segment    (gmchk_segment),
      .i_gmchk_ppa        (gmchk_ppa),
      .o_gmchk_rsp_valid  (gmchk_rsp_valid),
      .o_gmchk_rsp_live   (gmchk_rsp_live),
      .i_eflip_valid      (eflip_valid),
      .o_eflip_ready      (eflip_ready),
      .o_old_epoch_empty  (old_epoch_empty),
      .o_dirty_valid      (dirty_valid),
      .i_dirty_ready      (dirty_ready),
      .o_dirty_lba        (dirty_lba),
      .i_xrd_valid        (xrd_valid),
      .o_xrd_ready        (xrd_ready),
      .i_xrd_lba          (xrd_lba),
      .o_xrd_rsp_valid    (xrd_rsp_valid),
      .o_xrd_rsp_lba      (xrd_rsp_lba),
      .o_xrd_rsp_entry    (xrd_rsp_entry),
      .i_hjoin_valid      (hjoin_valid),
      .o_epoch            (map_epoch),
      .o_map_loss         (map_loss),
      .i_clear_map_loss   (clear_map_loss),
      .o_evt_map_read     (evt_map_read),
      .o_evt_map_writeback(evt_map_writeback),
      .o_evt_stale_beat   (evt_stale_beat),
      .i_gforce_valid     (gforce_valid),
      .o_gforce_ready     (gforce_ready),
      .i_gforce_segment   (gforce_segment),
      .o_gsum_valid       (gsum_valid),
      .i_gsum_ready       (gsum_ready),
      .o_gsum_data        (gsum_data),
      .o_gsum_last        (gsum_last),
      .o_gsum_mslot       (gsum_mslot)
  );

  // Allocator outputs sized by the geometry
  logic [$clog2(SUPERBLOCKS + 1)-1:0] free_count;
  logic [$clog2(SUPERBLOCKS + 1)-1:0] retired_count;
  logic [$clog2(PAGES * DIES * PLANES * UNITS_PER_PAGE + 1)-1:0] sb_retire_end;
  logic [CREDIT_ADD_W-1:0] credit_add;
  logic [CREDIT_SUB_W-1:0] credit_sub;
  logic [$clog2(MAX_PLANES * UNITS_PER_PAGE + 1)-1:0] evt_prog_pad_units;
  logic [RETIRE_FAILS-1:0] sb_retire_fail_valid;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] sb_retire_fail_group;

  // Superblock allocator
  cfl_alloc #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .USER_LBAS     (USER_LBAS),
      .SEG_ENTRIES   (SEG_ENTRIES),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .COLD_STREAM_EN(COLD_STREAM_EN)
  ) u_alloc (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (cfg),
      .o_sweep_done          (sweep_done_alloc),
      .i_flash_live          (flash_live),
      .o_read_only           (read_only),
      .o_free_count          (free_count),
      .o_retired_count       (retired_count),
      .i_wba_valid           (wba_valid),
      .o_wba_ready           (wba_ready),
      .i_wba_lba             (wba_lba),
      .i_wba_slot            (wba_slot),
      .o_wb_head             (wb_head),
      .o_wb_tail             (wb_tail),
      .i_padw_valid          (padw_valid),
      .o_padw_ready          (padw_ready),
      .i_padw_wbi            (padw_wbi),
      .i_commit_valid        (commit_valid),
      .i_commit_wbi          (commit_wbi),
      .o_acas_valid          (acas_valid),
      .i_acas_ready          (acas_ready),
      .o_acas                (acas),
      .i_acas_rsp_valid      (acas_rsp_valid),
      .i_acas_rsp            (acas_rsp),
      .i_vdelta_valid        (vdelta_valid),
      .o_vdelta_ready        (vdelta_ready),
      .i_vdelta              (vdelta),
      .i_wbk_valid           (wbk_valid),
      .o_wbk_ready           (wbk_ready),
      .i_wbk                 (wbk),
      .o_wbk_place_valid     (wbk_place_valid),
      .o_wbk_place           (wbk_place),
      .o_wbk_done_valid      (wbk_done_valid),
      .o_wbk_done            (wbk_done),
      .i_padp_valid          (padp_valid),
      .o_padp_ready          (padp_ready),
      .i_padp                (padp),
      .o_prog_valid          (prog_valid),
      .i_prog_ready          (prog_ready),
      .o_prog                (prog),
      .i_prog_credit         (prog_credit),
      .i_prog_evt_valid      (prog_evt_valid),
      .i_prog_evt            (prog_evt),
      .o_erase_valid         (erase_valid),
      .i_erase_ready         (erase_ready),
      .o_erase               (erase),
      .i_erase_done_valid    (erase_done_valid),
      .i_erase_done          (erase_done),
      .o_mout_tvalid         (o_mout_tvalid),
      .i_mout_tready         (i_mout_tready),
      .o_mout_tdata          (o_mout_tdata),
      .o_mout_tlast          (o_mout_tlast),
      .o_mout_tdest          (o_mout_tdest),
      .i_gc_hold_host        (gc_hold_host),
      .i_gc_pad              (gc_pad),
      .o_sb_closed_valid     (sb_closed_valid),
      .o_sb_closed_sb        (sb_closed_sb),
      .o_vcount_valid        (vcount_valid),
      .o_vcount_sb           (vcount_sb),
      .o_vcount              (vcount),
      .i_vquery_valid        (vquery_valid),
      .o_vquery_ready        (vquery_ready),
      .i_vquery_sb           (vquery_sb),
      .o_vanswer_valid       (vanswer_valid),
      .o_vanswer_sb          (vanswer_sb),
      .o_vanswer_count       (vanswer_count),
      .o_evt_prog_host       (evt_prog_host),
      .o_evt_prog_map        (evt_prog_map),
      .o_evt_prog_summary    (evt_prog_summary),
      .o_evt_prog_pad_units  (evt_prog_pad_units),
      .o_evt_erase           (evt_erase),
      .o_evt_prog_fail       (evt_prog_fail),
      .o_evt_erase_fail      (evt_erase_fail),
      .o_evt_retired         (evt_retired),
      .o_sb_closed_ecount    (sb_closed_ecount),
      .o_sb_retire_valid     (sb_retire_valid),
      .o_sb_retire_sb        (sb_retire_sb),
      .o_sb_retire_end       (sb_retire_end),
      .o_sb_retire_fail_valid(sb_retire_fail_valid),
      .o_sb_retire_fail_group(sb_retire_fail_group),
      .o_credit_add          (credit_add),
      .o_credit_sub          (credit_sub),
      .i_reloc_valid         (reloc_valid),
      .o_reloc_ready         (reloc_ready),
      .i_reloc               (reloc),
      .o_reloc_evt_valid     (reloc_evt_valid),
      .o_reloc_evt           (reloc_evt),
      .i_release_valid       (release_valid),
      .o_release_ready       (release_ready),
      .i_release             (release_sb),
      .o_release_counted     (release_counted),
      .i_clear_count_valid   (clear_count_valid),
      .i_clear_count_sb      (clear_count_sb),
      .o_evt_prog_gc         (evt_prog_gc)
  );

  // Flash scheduler
  cfl_fsch #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .USER_LBAS     (USER_LBAS),
      .SEG_ENTRIES   (SEG_ENTRIES),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_fsch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .o_sweep_done      (sweep_done_fsch),
      .o_flash_live      (flash_live),
      .o_fdesc_valid     (o_fdesc_valid),
      .i_fdesc_ready     (i_fdesc_ready),
      .o_fdesc           (o_fdesc),
      .i_fcomp_valid     (i_fcomp_valid),
      .o_fcomp_ready     (o_fcomp_ready),
      .i_fcomp           (i_fcomp),
      .i_flash_idle      (i_flash_idle),
      .i_hrd_valid       (hrd_valid),
      .o_hrd_ready       (hrd_ready),
      .i_hrd             (hrd),
      .o_hrd_done_valid  (hrd_done_valid),
      .o_hrd_done        (hrd_done),
      .i_mrd_valid       (mrd_valid),
      .o_mrd_ready       (mrd_ready),
      .i_mrd             (mrd),
      .o_mrd_done_valid  (mrd_done_valid),
      .o_mrd_done        (mrd_done),
      .i_grd_valid       (grd_valid),
      .o_grd_ready       (grd_ready),
      .i_grd             (grd),
      .o_grd_done_valid  (grd_done_valid),
      .o_grd_done        (grd_done),
      .i_prog_valid      (prog_valid),
      .o_prog_ready      (prog_ready),
      .i_prog            (prog),
      .o_prog_credit     (prog_credit),
      .o_prog_evt_valid  (prog_evt_valid),
      .o_prog_evt        (prog_evt),
      .i_erase_valid     (erase_valid),
      .o_erase_ready     (erase_ready),
      .i_erase           (erase),
      .o_erase_done_valid(erase_done_valid),
      .o_erase_done      (erase_done),
      .o_evt_unknown     (evt_unknown),
      .o_evt_stale       (evt_stale),
      .i_srd_valid       (srd_valid),
      .o_srd_ready       (srd_ready),
      .i_srd             (srd),
      .o_srd_done_valid  (srd_done_valid),
      .o_srd_done        (srd_done)
  );

  // Garbage collector
  cfl_gc #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .PAGES         (PAGES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .USER_LBAS     (USER_LBAS),
      .SEG_ENTRIES   (SEG_ENTRIES),
      .SEGMENTS      (SEGMENTS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS)
  ) u_gc (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (cfg),
      .o_sweep_done          (sweep_done_gc),
      .i_vcount_valid        (vcount_valid),
      .i_vcount_sb           (vcount_sb),
      .i_vcount              (vcount),
      .i_sb_closed_valid     (sb_closed_valid),
      .i_sb_closed_sb        (sb_closed_sb),
      .i_sb_closed_ecount    (sb_closed_ecount),
      .i_sb_retire_valid     (sb_retire_valid),
      .i_sb_retire_sb        (sb_retire_sb),
      .i_sb_retire_end       (sb_retire_end),
      .i_sb_retire_fail_valid(sb_retire_fail_valid),
      .i_sb_retire_fail_group(sb_retire_fail_group),
      .i_free_count          (free_count),
      .i_credit_add          (credit_add),
      .i_credit_sub          (credit_sub),
      .o_gc_hold_host        (gc_hold_host),
      .o_reloc_valid         (reloc_valid),
      .i_reloc_ready         (reloc_ready),
      .o_reloc               (reloc),
      .i_reloc_evt_valid     (reloc_evt_valid),
      .i_reloc_evt           (reloc_evt),
      .o_release_valid       (release_valid),
      .i_release_ready       (release_ready),
      .o_release             (release_sb),
      .i_release_counted     (release_counted),
      .o_clear_count_valid   (clear_count_valid),
      .o_clear_count_sb      (clear_count_sb),
      .o_vquery_valid        (vquery_valid),
      .i_vquery_ready        (vquery_ready),
      .o_vquery_sb           (vquery_sb),
      .i_vanswer_valid       (vanswer_valid),
      .i_vanswer_sb          (vanswer_sb),
      .i_vanswer_count       (vanswer_count),
      .o_grd_valid           (grd_valid),
      .i_grd_ready           (grd_ready),
      .o_grd                 (grd),
      .i_grd_done_valid      (grd_done_valid),
      .i_grd_done            (grd_done),
      .o_srd_valid           (srd_valid),
      .i_srd_ready           (srd_ready),
      .o_srd                 (srd),
      .i_srd_done_valid      (srd_done_valid),
      .i_srd_done            (srd_done),
      .i_gsum_valid          (gsum_valid),
      .o_gsum_ready          (gsum_ready),
      .i_gsum_data           (gsum_data),
      .i_gsum_last           (gsum_last),
      .i_gsum_mslot          (gsum_mslot),
      .o_gcas_valid          (gcas_valid),
      .i_gcas_ready          (gcas_ready),
      .o_gcas                (gcas),
      .i_gcas_rsp_valid      (gcas_rsp_valid),
      .i_gcas_rsp            (gcas_rsp),
      .o_gchk_valid          (gchk_valid),
      .i_gchk_ready          (gchk_ready),
      .o_gchk_lba            (gchk_lba),
      .o_gchk_ppa            (gchk_ppa),
      .o_gchk_id             (gchk_id),
      .i_gchk_rsp_valid      (gchk_rsp_valid),
      .i_gchk_rsp_id         (gchk_rsp_id),
      .i_gchk_rsp_live       (gchk_rsp_live),
      .o_gmchk_valid         (gmchk_valid),
      .i_gmchk_ready         (gmchk_ready),
      .o_gmchk_segment       (gmchk_segment),
      .o_gmchk_ppa           (gmchk_ppa),
      .i_gmchk_rsp_valid     (gmchk_rsp_valid),
      .i_gmchk_rsp_live      (gmchk_rsp_live),
      .o_gforce_valid        (gforce_valid),
      .i_gforce_ready        (gforce_ready),
      .o_gforce_segment      (gforce_segment),
      .o_eflip_valid         (eflip_valid),
      .i_eflip_ready         (eflip_ready),
      .i_old_epoch_empty     (old_epoch_empty),
      .i_map_loss            (map_loss),
      .o_gc_active           (gc_active),
      .o_gc_pad              (gc_pad),
      .o_evt_victim          (evt_gc_victim),
      .o_evt_relocation      (evt_gc_relocation),
      .o_evt_cas_fail        (evt_gc_cas_fail),
      .o_evt_read_fail       (evt_gc_read_fail),
      .o_evt_map_loss_cleared(evt_map_loss_cleared)
  );

  // Registers and counters
  cfl_csr #(
      .DIES          (DIES),
      .PLANES        (PLANES),
      .SUPERBLOCKS   (SUPERBLOCKS),
      .MAP_PAGE_UNITS(MAP_PAGE_UNITS),
      .HOST_MAP_EN   (HOST_MAP_EN),
      .COLD_STREAM_EN(COLD_STREAM_EN)
  ) u_csr (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_psel                  (i_psel),
      .i_penable               (i_penable),
      .i_pwrite                (i_pwrite),
      .i_paddr                 (i_paddr),
      .i_pwdata                (i_pwdata),
      .i_pstrb                 (i_pstrb),
      .i_pprot                 (i_pprot),
      .o_pready                (o_pready),
      .o_prdata                (o_prdata),
      .o_pslverr               (o_pslverr),
      .o_cfg                   (cfg),
      .o_clear_map_loss        (clear_map_loss),
      .i_sweep_done_map        (sweep_done_map),
      .i_sweep_done_alloc      (sweep_done_alloc),
      .i_sweep_done_fsch       (sweep_done_fsch),
      .i_sweep_done_gc         (sweep_done_gc),
      .o_block_ready           (block_ready),
      .i_flash_live            (flash_live),
      .i_read_only             (read_only),
      .i_map_loss              (map_loss),
      .i_free_count            (free_count),
      .i_retired_count         (retired_count),
      .i_gc_active             (gc_active),
      .i_key_state             (key_state),
      .i_gen_exhausted         (gen_exhausted),
      .i_epoch                 (hm_epoch),
      .i_generation            (hm_generation),
      .o_rotate_valid          (rotate_valid),
      .i_rotate_ready          (rotate_ready),
      .o_stage_key             (stage_key),
      .o_stage_nonce           (stage_nonce),
      .i_evt_host_write_unit   (evt_write_unit),
      .i_evt_host_read_unit    (evt_read_unit),
      .i_evt_prog_host_unit    (evt_prog_host),
      .i_evt_prog_gc_unit      (evt_prog_gc),
      .i_evt_prog_map_unit     (evt_prog_map),
      .i_evt_prog_summary_unit (evt_prog_summary),
      .i_evt_prog_pad_units    (evt_prog_pad_units),
      .i_evt_erase             (evt_erase),
      .i_evt_fallback_tag      (evt_fallback_tag),
      .i_evt_fallback_subregion(evt_fallback_subregion),
      .i_evt_fallback_dirty    (evt_fallback_dirty),
      .i_evt_fallback_oob      (evt_fallback_oob),
      .i_evt_fallback_type     (evt_fallback_type),
      .i_evt_fallback_disabled (evt_fallback_disabled),
      .i_evt_gc_victim         (evt_gc_victim),
      .i_evt_gc_relocation     (evt_gc_relocation),
      .i_evt_gc_cas_fail       (evt_gc_cas_fail),
      .i_evt_program_fail      (evt_prog_fail),
      .i_evt_erase_fail        (evt_erase_fail),
      .i_evt_read_fail         (evt_read_fail),
      .i_evt_gc_read_fail      (evt_gc_read_fail),
      .i_evt_retired           (evt_retired),
      .i_evt_unknown_completion(evt_unknown),
      .i_evt_stale_drop        (evt_stale),
      .i_evt_stale_beat        (evt_stale_beat),
      .i_evt_busy_tag          (evt_busy_tag),
      .i_evt_integrity         (evt_integrity),
      .i_evt_map_loss_cleared  (evt_map_loss_cleared),
      .i_evt_map_read          (evt_map_read),
      .i_evt_map_writeback     (evt_map_writeback),
      .i_evt_invalid           (evt_invalid)
  );

  // Host-held map
  if (HOST_MAP_EN) begin : g_host_map
    cfl_hmap u_hmap (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_hvr_valid     (hvr_valid),
        .o_hvr_ready     (hvr_ready),
        .i_hvr           (hvr),
        .o_hvr_rsp_valid (hvr_rsp_valid),
        .o_hvr_rsp       (hvr_rsp),
        .i_hmc_valid     (hmc_valid),
        .o_hmc_ready     (hmc_ready),
        .i_hmc           (hmc),
        .o_hmr_valid     (hmr_valid),
        .i_hmr_ready     (hmr_ready),
        .o_hmr           (hmr),
        .o_hint_valid    (hint_valid),
        .i_hint_ready    (hint_ready),
        .o_hint_subregion(hint_subregion),
        .i_dirty_valid   (dirty_valid),
        .o_dirty_ready   (dirty_ready),
        .i_dirty_lba     (dirty_lba),
        .o_xrd_valid     (xrd_valid),
        .i_xrd_ready     (xrd_ready),
        .o_xrd_lba       (xrd_lba),
        .i_xrd_rsp_valid (xrd_rsp_valid),
        .i_xrd_rsp_lba   (xrd_rsp_lba),
        .i_xrd_rsp_entry (xrd_rsp_entry),
        .o_hjoin_valid   (hjoin_valid),
        .i_epoch         (map_epoch),
        .o_exp_tvalid    (o_exp_tvalid),
        .i_exp_tready    (i_exp_tready),
        .o_exp_tdata     (o_exp_tdata),
        .o_exp_tlast     (o_exp_tlast),
        .i_rotate_valid  (rotate_valid),
        .o_rotate_ready  (rotate_ready),
        .i_stage_key     (stage_key),
        .i_stage_nonce   (stage_nonce),
        .o_key_state     (key_state),
        .o_epoch         (hm_epoch),
        .o_generation    (hm_generation),
        .o_gen_exhausted (gen_exhausted),
        .i_hint_threshold(cfg.hint_threshold)
    );
  end else begin : g_no_host_map
    logic unused_host_map;

    // Tie off the host-held map
    assign unused_host_map = ^{hvr_valid, hvr, hmc_valid, hmc, hmr_ready, hint_ready, dirty_valid,
                               dirty_lba, xrd_ready, xrd_rsp_valid, xrd_rsp_lba, xrd_rsp_entry,
                               map_epoch, rotate_valid, stage_key, stage_nonce, i_exp_tready};
    assign hvr_ready = 1'b0;
    assign hvr_rsp_valid = 1'b0;
    assign hvr_rsp = '0;
    assign hmc_ready = 1'b0;
    assign hmr_valid = 1'b0;
    assign hmr = '0;
    assign hint_valid = 1'b0;
    assign hint_subregion = '0;
    assign dirty_ready = 1'b1;
    assign xrd_valid = 1'b0;
    assign xrd_lba = '0;
    assign hjoin_valid = 1'b0;
    assign rotate_ready = 1'b0;
    assign key_state = KEY_UNSET;
    assign hm_epoch = '0;
    assign hm_generation = '0;
    assign gen_exhausted = 1'b0;
    assign o_exp_tvalid = 1'b0;
    assign o_exp_tdata = '0;
    assign o_exp_tlast = 1'b0;
  end

endmodule
