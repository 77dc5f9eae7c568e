// Map segment store
module cfl_map_store
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096,
    localparam int WORDS = SEG_ENTRIES / LANES,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_enable,
    input  logic                                      i_flash_live,
    input  logic                                      i_b_load,
    input  mapreq_t                                   i_b_req,
    input  logic        [     SLOT_W-1:0]             i_b_slot,
    output logic                                      o_b_ready,
    output logic                                      o_d_write,
    output logic        [     SLOT_W-1:0]             o_d_slot,
    output logic        [CACHE_SLOTS-1:0]             o_busy_slots,
    input  logic                                      i_st_want,
    input  logic                                      i_st_read,
    input  logic        [     SLOT_W-1:0]             i_st_slot,
    input  logic        [     WORD_W-1:0]             i_st_word,
    output logic        [     BANK_W-1:0]             o_st_rdata,
    input  logic                                      i_epoch,
    output logic                                      o_join,
    output logic                                      o_lookup_valid,
    output mrsp_t                                     o_lookup,
    output logic                                      o_commit_valid,
    output logic        [      WBI_W-1:0]             o_commit_wbi,
    output logic                                      o_acas_rsp_valid,
    output cas_rsp_t                                  o_acas_rsp,
    output logic                                      o_wake_valid,
    output logic        [      WBI_W-1:0]             o_wake_wbi,
    output logic                                      o_gchk_rsp_valid,
    output logic        [  GC_PEND_W-1:0]             o_gchk_rsp_id,
    output logic                                      o_gchk_rsp_live,
    output logic                                      o_xrd_rsp_valid,
    output logic        [      LBA_W-1:0]             o_xrd_rsp_lba,
    output l2p_t                                      o_xrd_rsp_entry,
    output logic                                      o_queue_push,
    output queued_rsp_t                               o_queue_entry,
    input  logic                                      i_queue_room,
    input  logic                                      i_urgent,
    output logic                                      o_vdelta_valid,
    input  logic                                      i_vdelta_ready,
    output vdelta_t                                   o_vdelta,
    input  logic                                      i_dv_valid,
    input  vdelta_t                                   i_dv,
    output logic                                      o_dv_accept,
    input  logic                                      i_min_tvalid,
    output logic                                      o_min_tready,
    input  logic        [     BEAT_W-1:0]             i_min_tdata,
    input  logic                                      i_min_tlast,
    input  logic        [META_SLOT_W-1:0]             i_min_tid,
    output logic                                      o_gsum_valid,
    input  logic                                      i_gsum_ready,
    output logic        [     BEAT_W-1:0]             o_gsum_data,
    output logic                                      o_gsum_last,
    output logic        [META_SLOT_W-1:0]             o_gsum_mslot,
    input  logic                                      i_arm_valid,
    input  logic        [     MSHR_W-1:0]             i_arm_mshr,
    input  logic                                      i_clear_valid,
    input  logic        [     MSHR_W-1:0]             i_clear_mshr,
    input  logic                                      i_mrd_done_valid,
    input  mrd_done_t                                 i_mrd_done,
    input  logic        [      MSHRS-1:0][SLOT_W-1:0] i_mshr_slot,
    output logic        [      MSHRS-1:0]             o_complete,
    output logic        [      MSHRS-1:0]             o_clr_lost,
    output logic                                      o_map_loss,
    input  logic                                      i_clear_map_loss,
    output logic                                      o_drop
);

  logic                          b_read;
  logic [SLOT_W-1:0]             b_read_slot;
  logic [WORD_W-1:0]             b_read_word;
  logic [WORD_W-1:0]             d_word;
  logic [BANK_W-1:0]             d_data;
  logic [SLOT_W-1:0]             c_slot;
  logic [BANK_W-1:0]             c_rdata;
  logic                          fw_valid;
  logic [SLOT_W-1:0]             fw_slot;
  logic [WORD_W-1:0]             fw_word;
  logic [BANK_W-1:0]             fw_data;
  logic [ MSHRS-1:0]             clr_active;
  logic [ MSHRS-1:0][WORD_W-1:0] clr_word;

  // Lookup stages B to D
  cfl_map_pipe #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_pipe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_b_load        (i_b_load),
      .i_b_req         (i_b_req),
      .i_b_slot        (i_b_slot),
      .o_b_ready       (o_b_ready),
      .o_b_read        (b_read),
      .o_b_slot        (b_read_slot),
      .o_b_word        (b_read_word),
      .i_st_want       (i_st_want),
      .i_st_slot       (i_st_slot),
      .o_d_write       (o_d_write),
      .o_d_slot        (o_d_slot),
      .o_d_word        (d_word),
      .o_d_data        (d_data),
      .o_c_slot        (c_slot),
      .o_busy_slots    (o_busy_slots),
      .i_c_rdata       (c_rdata),
      .i_epoch         (i_epoch),
      .o_join          (o_join),
      .o_lookup_valid  (o_lookup_valid),
      .o_lookup        (o_lookup),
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
      .o_queue_push    (o_queue_push),
      .o_queue_entry   (o_queue_entry),
      .i_queue_room    (i_queue_room),
      .i_urgent        (i_urgent),
      .o_vdelta_valid  (o_vdelta_valid),
      .i_vdelta_ready  (i_vdelta_ready),
      .o_vdelta        (o_vdelta),
      .i_dv_valid      (i_dv_valid),
      .i_dv            (i_dv),
      .o_dv_accept     (o_dv_accept)
  );

  // Cache banks
  cfl_map_banks #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_b_read    (b_read),
      .i_b_slot    (b_read_slot),
      .i_b_word    (b_read_word),
      .i_d_write   (o_d_write),
      .i_d_slot    (o_d_slot),
      .i_d_word    (d_word),
      .i_d_data    (d_data),
      .i_c_slot    (c_slot),
      .o_c_rdata   (c_rdata),
      .i_fw_valid  (fw_valid),
      .i_fw_slot   (fw_slot),
      .i_fw_word   (fw_word),
      .i_fw_data   (fw_data),
      .i_clr_active(clr_active),
      .i_clr_lost  (o_clr_lost),
      .i_clr_word  (clr_word),
      .i_clr_slot  (i_mshr_slot),
      .i_st_read   (i_st_read),
      .i_st_slot   (i_st_slot),
      .i_st_word   (i_st_word),
      .o_st_rdata  (o_st_rdata)
  );

  // Map page fill and bank clear
  cfl_map_fill #(
      .SEG_ENTRIES(SEG_ENTRIES)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_flash_live    (i_flash_live),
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
      .i_arm_valid     (i_arm_valid),
      .i_arm_mshr      (i_arm_mshr),
      .i_clear_valid   (i_clear_valid),
      .i_clear_mshr    (i_clear_mshr),
      .i_mrd_done_valid(i_mrd_done_valid),
      .i_mrd_done      (i_mrd_done),
      .i_mshr_slot     (i_mshr_slot),
      .o_complete      (o_complete),
      .o_fw_valid      (fw_valid),
      .o_fw_slot       (fw_slot),
      .o_fw_word       (fw_word),
      .o_fw_data       (fw_data),
      .o_clr_active    (clr_active),
      .o_clr_lost      (o_clr_lost),
      .o_clr_word      (clr_word),
      .o_map_loss      (o_map_loss),
      .i_clear_map_loss(i_clear_map_loss),
      .o_drop          (o_drop)
  );

endmodule
