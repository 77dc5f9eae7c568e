// L2P map unit
module cfl_map
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEG_ENTRIES = 4096,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_sweep_done,
    input  logic                         i_flash_live,
    input  logic                         i_ureq_valid,
    output logic                         o_ureq_ready,
    input  mreq_t                        i_ureq,
    output logic                         o_ursp_valid,
    output mrsp_t                        o_ursp,
    output logic                         o_wake_valid,
    output logic       [      WBI_W-1:0] o_wake_wbi,
    input  logic                         i_eleave_valid,
    input  logic                         i_eleave_epoch,
    input  logic                         i_acas_valid,
    output logic                         o_acas_ready,
    input  cas_req_t                     i_acas,
    output logic                         o_acas_rsp_valid,
    output cas_rsp_t                     o_acas_rsp,
    output logic                         o_commit_valid,
    output logic       [      WBI_W-1:0] o_commit_wbi,
    output logic                         o_vdelta_valid,
    input  logic                         i_vdelta_ready,
    output vdelta_t                      o_vdelta,
    output logic                         o_wbk_valid,
    input  logic                         i_wbk_ready,
    output wbk_beat_t                    o_wbk,
    input  logic                         i_wbk_place_valid,
    input  wbk_place_t                   i_wbk_place,
    input  logic                         i_wbk_done_valid,
    input  wbk_done_t                    i_wbk_done,
    output logic                         o_padp_valid,
    input  logic                         i_padp_ready,
    output ppa_t                         o_padp,
    output logic                         o_mrd_valid,
    input  logic                         i_mrd_ready,
    output mrd_req_t                     o_mrd,
    input  logic                         i_mrd_done_valid,
    input  mrd_done_t                    i_mrd_done,
    input  logic                         i_min_tvalid,
    output logic                         o_min_tready,
    input  logic       [     BEAT_W-1:0] i_min_tdata,
    input  logic                         i_min_tlast,
    input  logic       [META_SLOT_W-1:0] i_min_tid,
    output logic                         o_gsum_valid,
    input  logic                         i_gsum_ready,
    output logic       [     BEAT_W-1:0] o_gsum_data,
    output logic                         o_gsum_last,
    output logic       [META_SLOT_W-1:0] o_gsum_mslot,
    input  logic                         i_gcas_valid,
    output logic                         o_gcas_ready,
    input  cas_req_t                     i_gcas,
    output logic                         o_gcas_rsp_valid,
    output cas_rsp_t                     o_gcas_rsp,
    input  logic                         i_gchk_valid,
    output logic                         o_gchk_ready,
    input  logic       [      LBA_W-1:0] i_gchk_lba,
    input  ppa_t                         i_gchk_ppa,
    input  logic       [  GC_PEND_W-1:0] i_gchk_id,
    output logic                         o_gchk_rsp_valid,
    output logic       [  GC_PEND_W-1:0] o_gchk_rsp_id,
    output logic                         o_gchk_rsp_live,
    input  logic                         i_gmchk_valid,
    output logic                         o_gmchk_ready,
    input  logic       [      SEG_W-1:0] i_gmchk_segment,
    input  ppa_t                         i_gmchk_ppa,
    output logic                         o_gmchk_rsp_valid,
    output logic                         o_gmchk_rsp_live,
    input  logic                         i_gforce_valid,
    output logic                         o_gforce_ready,
    input  logic       [      SEG_W-1:0] i_gforce_segment,
    input  logic                         i_eflip_valid,
    output logic                         o_eflip_ready,
    output logic                         o_old_epoch_empty,
    output logic                         o_dirty_valid,
    input  logic                         i_dirty_ready,
    output logic       [      LBA_W-1:0] o_dirty_lba,
    input  logic                         i_xrd_valid,
    output logic                         o_xrd_ready,
    input  logic       [      LBA_W-1:0] i_xrd_lba,
    output logic                         o_xrd_rsp_valid,
    output logic       [      LBA_W-1:0] o_xrd_rsp_lba,
    output l2p_t                         o_xrd_rsp_entry,
    input  logic                         i_hjoin_valid,
    output logic                         o_epoch,
    output logic                         o_map_loss,
    input  logic                         i_clear_map_loss,
    output logic                         o_evt_map_read,
    output logic                         o_evt_map_writeback,
    output logic                         o_evt_stale_beat
);

  localparam int WORDS = SEG_ENTRIES / LANES;
  localparam int WORD_W = $clog2(WORDS);

  // Geometry the map relies on
  if (SEG_ENTRIES % (2 * LANES) != 0 || (SEG_ENTRIES & (SEG_ENTRIES - 1)) != 0) begin : g_bad_entries
    $error("cfl_map: SEG_ENTRIES must be a power of two of at least 16");
  end
  if (SEGMENTS < 2 || SEGMENTS > 2 ** SEG_W || SEGMENTS * SEG_ENTRIES < USER_LBAS) begin : g_bad_segments
    $error("cfl_map: SEGMENTS must cover USER_LBAS and fit the segment field");
  end
  if (SEG_ENTRIES * ENTRY_W != MAP_PAGE_UNITS * SUMMARY_BEATS * BEAT_W) begin : g_bad_units
    $error("cfl_map: a map page must fill MAP_PAGE_UNITS units");
  end
  if (DIES > MAX_DIES || PLANES > MAX_PLANES || PAGES > 2 ** PAGE_W || SUPERBLOCKS > 2 ** SB_W) begin : g_bad_flash
    $error("cfl_map: flash geometry does not fit the PPA fields");
  end

  logic                                      sweep_done;

  // Unit requests behind the skid buffer
  logic                                      ureq_valid;
  logic                                      ureq_ready;
  mreq_t                                     ureq;

  // Stage A
  logic                                      a_valid;
  mapreq_t                                   a_req;
  logic                                      a_take;
  logic        [      SEG_W-1:0]             a_seg;

  // Waiter store
  logic                                      push_valid;
  logic        [     MSHR_W-1:0]             push_mshr;
  logic                                      push_new;
  logic                                      can_push;
  logic        [   WAITER_W-1:0]             push_index;
  logic                                      start_valid;
  logic        [     MSHR_W-1:0]             start_mshr;
  logic                                      replay_busy;
  logic                                      replay_valid;
  mapreq_t                                   replay_req;
  logic                                      replay_last;
  logic        [     MSHR_W-1:0]             replay_mshr;
  logic        [   WAITER_W-1:0]             replay_index;
  logic                                      replay_pop;

  // Stage B entry
  logic                                      b_ready;
  logic                                      b_load;
  mapreq_t                                   b_req;
  logic        [     SLOT_W-1:0]             b_slot;

  // Slots
  logic                                      hit;
  logic        [     SLOT_W-1:0]             hit_slot;
  logic                                      touch_valid;
  logic        [     SLOT_W-1:0]             touch_slot;
  logic                                      claim_valid;
  logic        [     SLOT_W-1:0]             claim_slot;
  logic        [      SEG_W-1:0]             claim_seg;
  logic                                      release_valid;
  logic        [     SLOT_W-1:0]             release_slot;
  logic                                      release_dirty;
  logic                                      victim_valid;
  logic        [     SLOT_W-1:0]             victim_slot;
  logic                                      victim_occupied;
  logic                                      victim_dirty;
  logic        [      SEG_W-1:0]             victim_seg;

  // Writeback table
  logic                                      wbt_hit;
  logic        [      WBT_W-1:0]             wbt_hit_index;
  logic                                      wbt_free_valid;
  logic                                      wbt_alloc_valid;
  logic        [      SEG_W-1:0]             wbt_alloc_seg;
  logic        [     SLOT_W-1:0]             wbt_alloc_slot;
  logic        [     MSHR_W-1:0]             wbt_alloc_mshr;
  logic                                      wbt_alloc_copy;
  logic                                      wbt_full_wait;
  logic        [WBT_ENTRIES-1:0]             wbt_read_hold;
  logic        [WBT_ENTRIES-1:0]             wbt_placed;
  logic        [WBT_ENTRIES-1:0]             wbt_freed;
  logic                                      claim_refill;
  logic        [      WBT_W-1:0]             claim_wbt;
  logic        [CACHE_SLOTS-1:0]             busy_slots;
  logic                                      wbt_release_valid;
  logic        [      WBT_W-1:0]             wbt_release_index;
  logic        [WBT_ENTRIES-1:0]             wbt_done_pending;
  logic        [WBT_ENTRIES-1:0][ SEG_W-1:0] wbt_done_seg;
  ppa_t        [WBT_ENTRIES-1:0]             wbt_done_ppa;
  logic                                      evict_done_valid;
  logic        [     MSHR_W-1:0]             evict_done_mshr;

  // Forced writebacks
  logic                                      force_done;
  logic                                      force_drop;
  logic                                      force_busy;
  logic                                      force_pad;
  logic        [        WBT_W:0]             copy_count;
  logic                                      clean_valid;
  logic        [     SLOT_W-1:0]             clean_slot;
  logic        [CACHE_SLOTS-1:0]             pin;

  // Directory
  logic                                      dir_valid;
  logic        [     MSHR_W-1:0]             dir_mshr;
  logic        [      SEG_W-1:0]             dir_seg;
  logic                                      dir_grant;
  logic                                      dir_rsp_valid;
  logic        [     MSHR_W-1:0]             dir_rsp_mshr;
  dir_entry_t                                dir_rsp_entry;
  logic                                      dv_valid;
  vdelta_t                                   dv;
  logic                                      dv_accept;

  // Fill
  logic                                      arm_valid;
  logic        [     MSHR_W-1:0]             arm_mshr;
  logic                                      clear_valid;
  logic        [     MSHR_W-1:0]             clear_mshr;
  logic        [      MSHRS-1:0]             complete;
  logic        [      MSHRS-1:0][SLOT_W-1:0] mshr_slot;
  logic        [      MSHRS-1:0]             clr_lost;

  // Store
  logic                                      d_write;
  logic        [     SLOT_W-1:0]             d_slot;
  logic                                      st_want;
  logic                                      st_read;
  logic        [     SLOT_W-1:0]             st_slot;
  logic        [     WORD_W-1:0]             st_word;
  logic        [     BANK_W-1:0]             st_rdata;

  // Responses and epoch
  logic                                      join_valid;
  logic                                      lookup_valid;
  mrsp_t                                     lookup;
  logic                                      queue_push;
  queued_rsp_t                               queue_entry;
  logic                                      queue_room;
  logic                                      urgent;

  cfl_map_skid u_skid (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(sweep_done),
      .i_valid (i_ureq_valid),
      .o_ready (o_ureq_ready),
      .i_req   (i_ureq),
      .o_valid (ureq_valid),
      .i_ready (ureq_ready),
      .o_req   (ureq)
  );

  cfl_map_intake #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (sweep_done),
      .i_ureq_valid    (ureq_valid),
      .o_ureq_ready    (ureq_ready),
      .i_ureq          (ureq),
      .i_acas_valid    (i_acas_valid),
      .o_acas_ready    (o_acas_ready),
      .i_acas          (i_acas),
      .i_gcas_valid    (i_gcas_valid),
      .o_gcas_ready    (o_gcas_ready),
      .i_gcas          (i_gcas),
      .i_gchk_valid    (i_gchk_valid),
      .o_gchk_ready    (o_gchk_ready),
      .i_gchk_lba      (i_gchk_lba),
      .i_gchk_ppa      (i_gchk_ppa),
      .i_gchk_id       (i_gchk_id),
      .i_xrd_valid     (i_xrd_valid),
      .o_xrd_ready     (o_xrd_ready),
      .i_xrd_lba       (i_xrd_lba),
      .i_gforce_valid  (i_gforce_valid),
      .o_gforce_ready  (o_gforce_ready),
      .i_gforce_segment(i_gforce_segment),
      .i_force_done    (force_done),
      .i_copy_count    (copy_count),
      .o_force_busy    (force_busy),
      .o_a_valid       (a_valid),
      .o_a_req         (a_req),
      .i_a_take        (a_take)
  );

  cfl_map_mshr #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_mshr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flash_live      (i_flash_live),
      .i_a_valid         (a_valid),
      .i_a_req           (a_req),
      .o_a_take          (a_take),
      .o_a_seg           (a_seg),
      .o_push_valid      (push_valid),
      .o_push_mshr       (push_mshr),
      .o_push_new        (push_new),
      .i_can_push        (can_push),
      .o_start_valid     (start_valid),
      .o_start_mshr      (start_mshr),
      .i_replay_busy     (replay_busy),
      .i_replay_valid    (replay_valid),
      .i_replay_req      (replay_req),
      .i_replay_last     (replay_last),
      .i_replay_mshr     (replay_mshr),
      .o_replay_pop      (replay_pop),
      .i_b_ready         (b_ready),
      .o_b_load          (b_load),
      .o_b_req           (b_req),
      .o_b_slot          (b_slot),
      .i_hit             (hit),
      .i_hit_slot        (hit_slot),
      .o_touch_valid     (touch_valid),
      .o_touch_slot      (touch_slot),
      .o_claim_valid     (claim_valid),
      .o_claim_slot      (claim_slot),
      .o_claim_seg       (claim_seg),
      .o_claim_refill    (claim_refill),
      .o_claim_wbt       (claim_wbt),
      .o_release_valid   (release_valid),
      .o_release_slot    (release_slot),
      .o_release_dirty   (release_dirty),
      .i_victim_valid    (victim_valid),
      .i_victim_slot     (victim_slot),
      .i_victim_occupied (victim_occupied),
      .i_victim_dirty    (victim_dirty),
      .i_victim_seg      (victim_seg),
      .i_wbt_hit         (wbt_hit),
      .i_wbt_hit_index   (wbt_hit_index),
      .i_wbt_free_valid  (wbt_free_valid),
      .i_wbt_placed      (wbt_placed),
      .i_wbt_freed       (wbt_freed),
      .o_wbt_read_hold   (wbt_read_hold),
      .o_wbt_alloc_valid (wbt_alloc_valid),
      .o_wbt_alloc_seg   (wbt_alloc_seg),
      .o_wbt_alloc_slot  (wbt_alloc_slot),
      .o_wbt_alloc_mshr  (wbt_alloc_mshr),
      .o_wbt_alloc_copy  (wbt_alloc_copy),
      .o_clean_valid     (clean_valid),
      .o_clean_slot      (clean_slot),
      .o_force_done      (force_done),
      .o_force_drop      (force_drop),
      .i_evict_done_valid(evict_done_valid),
      .i_evict_done_mshr (evict_done_mshr),
      .o_dir_valid       (dir_valid),
      .o_dir_mshr        (dir_mshr),
      .o_dir_seg         (dir_seg),
      .i_dir_grant       (dir_grant),
      .i_dir_rsp_valid   (dir_rsp_valid),
      .i_dir_rsp_mshr    (dir_rsp_mshr),
      .i_dir_rsp_entry   (dir_rsp_entry),
      .o_mrd_valid       (o_mrd_valid),
      .i_mrd_ready       (i_mrd_ready),
      .o_mrd             (o_mrd),
      .o_evt_map_read    (o_evt_map_read),
      .o_wbt_full_wait   (wbt_full_wait),
      .o_arm_valid       (arm_valid),
      .o_arm_mshr        (arm_mshr),
      .o_clear_valid     (clear_valid),
      .o_clear_mshr      (clear_mshr),
      .i_complete        (complete),
      .i_fill_lost       (clr_lost),
      .o_mshr_slot       (mshr_slot)
  );

  cfl_map_waiters u_waiters (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid),
      .i_push_mshr   (push_mshr),
      .i_push_new    (push_new),
      .i_push_req    (a_req),
      .o_can_push    (can_push),
      .o_push_index  (push_index),
      .i_start_valid (start_valid),
      .i_start_mshr  (start_mshr),
      .o_busy        (replay_busy),
      .o_replay_valid(replay_valid),
      .o_replay_req  (replay_req),
      .o_replay_last (replay_last),
      .o_replay_mshr (replay_mshr),
      .o_replay_index(replay_index),
      .i_replay_pop  (replay_pop)
  );

  cfl_map_slots u_slots (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_seg            (a_seg),
      .o_hit            (hit),
      .o_hit_slot       (hit_slot),
      .i_touch_valid    (touch_valid),
      .i_touch_slot     (touch_slot),
      .i_claim_valid    (claim_valid),
      .i_claim_slot     (claim_slot),
      .i_claim_seg      (claim_seg),
      .i_claim_refill   (claim_refill),
      .i_claim_wbt      (claim_wbt),
      .i_wbt_freed      (wbt_freed),
      .i_release_valid  (release_valid),
      .i_release_slot   (release_slot),
      .i_release_dirty  (release_dirty),
      .i_dirty_valid    (d_write),
      .i_dirty_slot     (d_slot),
      .i_clean_valid    (clean_valid),
      .i_clean_slot     (clean_slot),
      .i_pin            (pin),
      .i_busy           (busy_slots),
      .o_victim_valid   (victim_valid),
      .o_victim_slot    (victim_slot),
      .o_victim_occupied(victim_occupied),
      .o_victim_dirty   (victim_dirty),
      .o_victim_seg     (victim_seg)
  );

  cfl_map_wbt #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_wbt (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_seg              (a_seg),
      .o_hit              (wbt_hit),
      .o_hit_index        (wbt_hit_index),
      .o_free_valid       (wbt_free_valid),
      .i_alloc_valid      (wbt_alloc_valid),
      .i_alloc_seg        (wbt_alloc_seg),
      .i_alloc_slot       (wbt_alloc_slot),
      .i_alloc_mshr       (wbt_alloc_mshr),
      .i_alloc_copy       (wbt_alloc_copy),
      .o_pin              (pin),
      .o_copy_count       (copy_count),
      .i_force_pad        (force_pad),
      .i_force_drop       (force_drop),
      .i_d_write          (d_write),
      .i_d_slot           (d_slot),
      .o_st_want          (st_want),
      .o_st_read          (st_read),
      .o_st_slot          (st_slot),
      .o_st_word          (st_word),
      .i_st_rdata         (st_rdata),
      .o_wbk_valid        (o_wbk_valid),
      .i_wbk_ready        (i_wbk_ready),
      .o_wbk              (o_wbk),
      .o_evict_done_valid (evict_done_valid),
      .o_evict_done_mshr  (evict_done_mshr),
      .o_evt_map_writeback(o_evt_map_writeback),
      .i_wbk_place_valid  (i_wbk_place_valid),
      .i_wbk_place        (i_wbk_place),
      .i_wbk_done_valid   (i_wbk_done_valid),
      .i_wbk_done         (i_wbk_done),
      .i_full_wait        (wbt_full_wait),
      .i_read_hold        (wbt_read_hold),
      .o_placed           (wbt_placed),
      .o_freed            (wbt_freed),
      .o_padp_valid       (o_padp_valid),
      .i_padp_ready       (i_padp_ready),
      .o_padp             (o_padp),
      .o_done_pending     (wbt_done_pending),
      .o_done_seg         (wbt_done_seg),
      .o_done_ppa         (wbt_done_ppa),
      .i_release_valid    (wbt_release_valid),
      .i_release_index    (wbt_release_index)
  );

  cfl_map_dir #(
      .SEGMENTS(SEGMENTS)
  ) u_dir (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_sweep_done     (sweep_done),
      .i_mreq_valid     (dir_valid),
      .i_mreq_mshr      (dir_mshr),
      .i_mreq_seg       (dir_seg),
      .o_mreq_grant     (dir_grant),
      .o_mrsp_valid     (dir_rsp_valid),
      .o_mrsp_mshr      (dir_rsp_mshr),
      .o_mrsp_entry     (dir_rsp_entry),
      .i_gmchk_valid    (i_gmchk_valid),
      .o_gmchk_ready    (o_gmchk_ready),
      .i_gmchk_segment  (i_gmchk_segment),
      .i_gmchk_ppa      (i_gmchk_ppa),
      .o_gmchk_rsp_valid(o_gmchk_rsp_valid),
      .o_gmchk_rsp_live (o_gmchk_rsp_live),
      .i_done_pending   (wbt_done_pending),
      .i_done_seg       (wbt_done_seg),
      .i_done_ppa       (wbt_done_ppa),
      .o_release_valid  (wbt_release_valid),
      .o_release_index  (wbt_release_index),
      .o_dv_valid       (dv_valid),
      .o_dv             (dv),
      .i_dv_accept      (dv_accept)
  );

  cfl_map_store #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (sweep_done),
      .i_flash_live    (i_flash_live),
      .i_b_load        (b_load),
      .i_b_req         (b_req),
      .i_b_slot        (b_slot),
      .o_b_ready       (b_ready),
      .o_d_write       (d_write),
      .o_d_slot        (d_slot),
      .o_busy_slots    (busy_slots),
      .i_st_want       (st_want),
      .i_st_read       (st_read),
      .i_st_slot       (st_slot),
      .i_st_word       (st_word),
      .o_st_rdata      (st_rdata),
      .i_epoch         (o_epoch),
      .o_join          (join_valid),
      .o_lookup_valid  (lookup_valid),
      .o_lookup        (lookup),
      .o_commit_valid  (o_commit_valid),
      .o_commit_wbi    (o_commit_wbi),
      .o_acas_rsp_valid(o_acas_rsp_valid),
      .o_acas_rsp      (o_acas_rsp),
      .o_wake_valid    (o_wake_valid),
      .o_wake_wbi      (o_wake_wbi),
      .o_gchk_rsp_valid(o_gchk_rsp_valid),
      .o_gchk_rsp_id   (o_gchk_rsp_id),
      .o_gchk_rsp_live (o_gchk_rsp_live),
      .o_xrd_rsp_valid (o_xrd_rsp_valid),
      .o_xrd_rsp_lba   (o_xrd_rsp_lba),
      .o_xrd_rsp_entry (o_xrd_rsp_entry),
      .o_queue_push    (queue_push),
      .o_queue_entry   (queue_entry),
      .i_queue_room    (queue_room),
      .i_urgent        (urgent),
      .o_vdelta_valid  (o_vdelta_valid),
      .i_vdelta_ready  (i_vdelta_ready),
      .o_vdelta        (o_vdelta),
      .i_dv_valid      (dv_valid),
      .i_dv            (dv),
      .o_dv_accept     (dv_accept),
      .i_min_tvalid    (i_min_tvalid),
      .o_min_tready    (o_min_tready),
      .i_min_tdata     (i_min_tdata),
      .i_min_tlast     (i_min_tlast),
      .i_min_tid       (i_min_tid),
      .o_gsum_valid    (o_gsum_valid),
      .i_gsum_ready    (i_gsum_ready),
      .o_gsum_data     (o_gsum_data),
      .o_gsum_last     (o_gsum_last),
      .o_gsum_mslot    (o_gsum_mslot),
      .i_arm_valid     (arm_valid),
      .i_arm_mshr      (arm_mshr),
      .i_clear_valid   (clear_valid),
      .i_clear_mshr    (clear_mshr),
      .i_mrd_done_valid(i_mrd_done_valid),
      .i_mrd_done      (i_mrd_done),
      .i_mshr_slot     (mshr_slot),
      .o_complete      (complete),
      .o_clr_lost      (clr_lost),
      .o_map_loss      (o_map_loss),
      .i_clear_map_loss(i_clear_map_loss),
      .o_drop          (o_evt_stale_beat)
  );

  cfl_map_resp u_resp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (queue_push),
      .i_entry         (queue_entry),
      .o_room          (queue_room),
      .o_dirty_valid   (o_dirty_valid),
      .i_dirty_ready   (i_dirty_ready),
      .o_dirty_lba     (o_dirty_lba),
      .i_lookup_valid  (lookup_valid),
      .i_lookup        (lookup),
      .o_ursp_valid    (o_ursp_valid),
      .o_ursp          (o_ursp),
      .o_gcas_rsp_valid(o_gcas_rsp_valid),
      .o_gcas_rsp      (o_gcas_rsp),
      .o_urgent        (urgent)
  );

  cfl_map_epoch u_epoch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (sweep_done),
      .i_join           (join_valid),
      .i_hjoin_valid    (i_hjoin_valid),
      .i_eleave_valid   (i_eleave_valid),
      .i_eleave_epoch   (i_eleave_epoch),
      .i_eflip_valid    (i_eflip_valid),
      .o_eflip_ready    (o_eflip_ready),
      .o_old_epoch_empty(o_old_epoch_empty),
      .o_epoch          (o_epoch)
  );

  assign o_sweep_done = sweep_done;

  // Pad forced copies once the collector has no force waiting, or when the
  // limit of copies in flight holds the next one back
  assign force_pad = !(i_gforce_valid || force_busy) || (copy_count >= (WBT_W + 1)'(FORCED_COPIES));

`ifndef SYNTHESIS
  // Requests on one segment reach stage B in the order they entered stage A
  localparam int SEG_IDX_W = $clog2(SEG_ENTRIES);

  int unsigned seq_next;
  int unsigned a_seq_r;
  int unsigned waiter_seq[ WAITERS];
  int unsigned last_seq  [SEGMENTS];
  int unsigned b_seq;
  int unsigned b_seg;

  // Numbers keep rising across resets, so the table needs no clearing
  initial begin
    seq_next = 1;
    a_seq_r  = 0;
  end

  assign b_seq = replay_busy ? waiter_seq[replay_index] : a_seq_r;
  assign b_seg = int'(b_req.lba) >> SEG_IDX_W;

  always @(posedge i_clk) begin
    if (ureq_ready || o_acas_ready || o_gcas_ready || o_gchk_ready || o_xrd_ready ||
        o_gforce_ready) begin
      a_seq_r  <= seq_next;
      seq_next <= seq_next + 1;
    end
    if (push_valid) begin
      waiter_seq[push_index] <= a_seq_r;
    end
    if (i_rst_n && b_load) begin
      last_seq[b_seg] <= b_seq;
    end
  end

  a_segment_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) b_load |-> b_seq > last_seq[b_seg])
  else
    $error(
        "cfl_map: request %0d on segment %0d overtook request %0d", b_seq, b_seg, last_seq[b_seg]
    );

  // Forced segments exist and hold until taken
  a_gforce_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gforce_valid |-> int'(i_gforce_segment) < SEGMENTS)
  else $error("cfl_map: forced writeback of segment %0d past the directory", i_gforce_segment);

  a_gforce_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gforce_valid && !o_gforce_ready |=> i_gforce_valid && $stable(
      i_gforce_segment
  ))
  else $error("cfl_map: forced writeback withdrawn before it was taken");

  // Requests stay inside the map
  a_lba_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) a_valid |-> int'(a_req.lba) < USER_LBAS)
  else $error("cfl_map: LBA %0d past the user space", a_req.lba);

  // A segment is never both resident and held by an MSHR
  logic resident_and_held;
  always_comb begin
    resident_and_held = 1'b0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      for (int slot = 0; slot < CACHE_SLOTS; slot++) begin
        if ((u_mshr.state_r[mshr] != MSHR_IDLE) && u_slots.valid_r[slot] &&
            !u_slots.owned_r[slot] && (u_slots.tag_r[slot] == u_mshr.seg_r[mshr])) begin
          resident_and_held = 1'b1;
        end
      end
    end
  end

  a_resident_or_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) !resident_and_held)
  else $error("cfl_map: a segment is resident and held by an MSHR");

  // Every ready stays low until the sweep has ended
  a_ready_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !sweep_done |-> !(o_ureq_ready || o_acas_ready || o_gcas_ready || o_gchk_ready || o_gmchk_ready
                       || o_xrd_ready || o_eflip_ready || o_min_tready || o_gforce_ready))
  else $error("cfl_map: ready raised during the sweep");

  // A victim never has a request in stages B to D
  a_victim_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) claim_valid |-> !(u_store.u_pipe.b_valid_r && u_store.u_pipe.b_slot_r == claim_slot) &&
      !(u_store.u_pipe.c_valid_r && u_store.u_pipe.c_slot_r == claim_slot) &&
      !(u_store.u_pipe.d_valid_r && u_store.u_pipe.d_slot_r == claim_slot))
  else $error("cfl_map: slot %0d chosen as victim with requests in flight", claim_slot);
`endif

endmodule
