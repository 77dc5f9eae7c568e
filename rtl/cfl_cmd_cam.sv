// Command unit table and hazard CAM
module cfl_cmd_cam
  import cfl_pkg::*;
#(
    parameter bit HOST_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Units from the splitter
    input  logic               i_ins_valid,
    output logic               o_ins_ready,
    input  hop_e               i_ins_op,
    input  logic [  TAG_W-1:0] i_ins_tag,
    input  logic [  LBA_W-1:0] i_ins_lba,
    input  logic [HSLOT_W-1:0] i_ins_slot,

    // Map unit requests, responses, wakes and epoch leaves
    output logic              o_ureq_valid,
    input  logic              i_ureq_ready,
    output mreq_t             o_ureq,
    input  logic              i_ursp_valid,
    input  mrsp_t             i_ursp,
    input  logic              i_wake_valid,
    input  logic  [WBI_W-1:0] i_wake_wbi,
    output logic              o_eleave_valid,
    output logic              o_eleave_epoch,

    // Write-buffer allocation
    output logic               o_wba_valid,
    input  logic               i_wba_ready,
    output logic [  LBA_W-1:0] o_wba_lba,
    output logic [HSLOT_W-1:0] o_wba_slot,
    input  logic [  WBI_W-1:0] i_wb_index,

    // Pads for parked reads
    output logic             o_pad_valid,
    input  logic             i_pad_ready,
    output logic [WBI_W-1:0] o_pad_wbi,

    // Host reads
    output logic      o_hrd_valid,
    input  logic      i_hrd_ready,
    output hrd_req_t  o_hrd,
    input  logic      i_hrd_done_valid,
    input  hrd_done_t i_hrd_done,

    // Host-held map verify
    input  logic                 i_entry_write,
    input  logic     [TAG_W-1:0] i_entry_tag,
    input  hmentry_t             i_entry,
    output logic                 o_hvr_valid,
    input  logic                 i_hvr_ready,
    output hvr_req_t             o_hvr,
    input  logic                 i_hvr_rsp_valid,
    input  hvr_rsp_t             i_hvr_rsp,

    // Completed units
    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic             o_done_integrity,
    output logic             o_done_media,

    // Unit events
    output logic o_evt_integrity,
    output logic o_evt_read_fail,
    output logic o_evt_write_unit,
    output logic o_evt_read_unit,
    output logic o_evt_fallback_tag,
    output logic o_evt_fallback_type,
    output logic o_evt_fallback_subregion,
    output logic o_evt_fallback_dirty,
    output logic o_evt_fallback_oob,
    output logic o_evt_fallback_disabled
);

  localparam int ENTRIES = CAM_ENTRIES;

  typedef struct packed {
    logic [UID_W-1:0]   uid;
    logic [LBA_W-1:0]   lba;
    logic [HSLOT_W-1:0] slot;
  } wba_t;

  // Unit table
  logic  [ENTRIES-1:0]            pad_request;
  hop_e                           op                  [ENTRIES];
  logic  [  TAG_W-1:0]            tag                 [ENTRIES];
  logic  [ENTRIES-1:0][LBA_W-1:0] lba;
  logic  [HSLOT_W-1:0]            slot                [ENTRIES];
  logic  [  WBI_W-1:0]            wbi                 [ENTRIES];
  ppa_t                           ppa                 [ENTRIES];
  logic  [ENTRIES-1:0]            zero;
  logic  [ENTRIES-1:0]            joined;
  logic  [ENTRIES-1:0]            epoch;
  logic  [ENTRIES-1:0]            host_mapped;
  logic  [ENTRIES-1:0]            leave;
  logic  [ENTRIES-1:0]            lost;
  logic  [ENTRIES-1:0]            read_fail;
  logic  [ENTRIES-1:0]            integrity;

  // State decode
  logic  [ENTRIES-1:0]            free;
  logic  [ENTRIES-1:0]            active;
  logic  [ENTRIES-1:0]            writer;
  logic  [ENTRIES-1:0]            waiting;
  logic  [ENTRIES-1:0]            ordered;
  logic  [ENTRIES-1:0]            parked;
  logic  [ENTRIES-1:0]            completed;
  logic  [ENTRIES-1:0]            alloc_request;
  logic  [ENTRIES-1:0]            ureq_request;
  logic  [ENTRIES-1:0]            read_request;
  logic  [ENTRIES-1:0]            verify_request;
  logic  [ENTRIES-1:0]            exit_request;

  // Insert
  logic                           insert;
  logic                           insert_writer;
  logic                           free_any;
  logic  [ENTRIES-1:0]            free_grant;
  logic  [ENTRIES-1:0]            insert_grant;

  // Write-buffer allocation path
  wba_t                           wba_payload;
  wba_t                           wba;
  logic  [ENTRIES-1:0]            alloc_picked;
  logic  [  UID_W-1:0]            alloc_pick_index;

  // Unit request path
  logic  [ENTRIES-1:0]            ureq_picked;
  logic  [  UID_W-1:0]            ureq_pick_index;
  mreq_t                          ureq_payload;

  // Host read path
  logic  [ENTRIES-1:0]            read_picked;
  logic  [  UID_W-1:0]            read_pick_index;
  logic                           read_done_valid;
  logic  [  UID_W-1:0]            read_done_uid;
  logic                           read_done_fail;
  logic                           read_done_integrity;
  logic                           read_done_fallback;

  // Pad path
  logic  [ENTRIES-1:0]            pad_picked;
  logic  [  UID_W-1:0]            pad_pick_index;

  // Verify path
  logic  [ENTRIES-1:0]            verify_picked;
  logic  [  UID_W-1:0]            verify_pick_index;
  logic                           answer_valid;
  logic  [  UID_W-1:0]            answer_uid;
  logic                           answer_pass;
  logic                           answer_epoch;

  // Exit path
  logic  [ENTRIES-1:0]            exit_grant;
  logic                           exit_valid;
  logic  [  UID_W-1:0]            exit_index;

  // Pick a free entry
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_free_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(free),
      .i_advance(insert),
      .o_valid  (free_any),
      .o_grant  (free_grant)
  );

  assign o_ins_ready = free_any;
  assign insert = i_ins_valid && free_any;
  assign insert_grant = insert ? free_grant : '0;
  assign insert_writer = i_ins_op inside {HOP_WRITE, HOP_UNMAP};

  // Order units on one LBA
  cfl_cmd_hazard #(
      .ENTRIES(ENTRIES)
  ) u_hazard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_insert_grant(insert_grant),
      .i_ins_lba     (i_ins_lba),
      .i_ins_writer  (insert_writer),
      .i_lba         (lba),
      .i_writer      (writer),
      .i_free        (free),
      .i_waiting     (waiting),
      .i_active      (active),
      .i_completed   (completed),
      .o_ordered     (ordered)
  );

  // Unit states and fields
  cfl_cmd_units #(
      .ENTRIES    (ENTRIES),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_units (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_insert_grant       (insert_grant),
      .i_ins_op             (i_ins_op),
      .i_ins_tag            (i_ins_tag),
      .i_ins_lba            (i_ins_lba),
      .i_ins_slot           (i_ins_slot),
      .i_ordered            (ordered),
      .i_ursp_valid         (i_ursp_valid),
      .i_ursp               (i_ursp),
      .i_wake_valid         (i_wake_valid),
      .i_wake_wbi           (i_wake_wbi),
      .i_alloc_picked       (alloc_picked),
      .i_wba_valid          (o_wba_valid),
      .i_wba_ready          (i_wba_ready),
      .i_wba_uid            (wba.uid),
      .i_wb_index           (i_wb_index),
      .i_ureq_picked        (ureq_picked),
      .i_ureq_valid         (o_ureq_valid),
      .i_ureq_ready         (i_ureq_ready),
      .i_ureq_uid           (o_ureq.uid),
      .i_read_picked        (read_picked),
      .i_hrd_valid          (o_hrd_valid),
      .i_hrd_ready          (i_hrd_ready),
      .i_hrd_uid            (o_hrd.uid),
      .i_read_done_valid    (read_done_valid),
      .i_read_done_uid      (read_done_uid),
      .i_read_done_fail     (read_done_fail),
      .i_read_done_integrity(read_done_integrity),
      .i_read_done_fallback (read_done_fallback),
      .i_pad_picked         (pad_picked),
      .i_verify_picked      (verify_picked),
      .i_hvr_valid          (o_hvr_valid),
      .i_hvr_ready          (i_hvr_ready),
      .i_hvr_uid            (o_hvr.uid),
      .i_hvr_lba            (o_hvr.lba),
      .i_hvr_ppa            (o_hvr.entry.l2p.value),
      .i_answer_valid       (answer_valid),
      .i_answer_uid         (answer_uid),
      .i_answer_pass        (answer_pass),
      .i_answer_epoch       (answer_epoch),
      .i_exit_grant         (exit_grant),
      .i_exit_valid         (exit_valid),
      .o_free               (free),
      .o_active             (active),
      .o_writer             (writer),
      .o_waiting            (waiting),
      .o_parked             (parked),
      .o_completed          (completed),
      .o_alloc_request      (alloc_request),
      .o_ureq_request       (ureq_request),
      .o_read_request       (read_request),
      .o_verify_request     (verify_request),
      .o_exit_request       (exit_request),
      .o_pad_request        (pad_request),
      .o_leave              (leave),
      .o_lost               (lost),
      .o_read_fail          (read_fail),
      .o_integrity          (integrity),
      .o_op                 (op),
      .o_tag                (tag),
      .o_lba                (lba),
      .o_slot               (slot),
      .o_wbi                (wbi),
      .o_ppa                (ppa),
      .o_zero               (zero),
      .o_joined             (joined),
      .o_epoch              (epoch),
      .o_host_mapped        (host_mapped)
  );

  // Write-buffer allocation path
  assign wba_payload.uid  = alloc_pick_index;
  assign wba_payload.lba  = lba[alloc_pick_index];
  assign wba_payload.slot = slot[alloc_pick_index];

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(wba_t))
  ) u_alloc_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (alloc_request),
      .o_picked      (alloc_picked),
      .o_pick_index  (alloc_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(wba_payload),
      .o_valid       (o_wba_valid),
      .i_ready       (i_wba_ready),
      .o_payload     (wba)
  );

  assign o_wba_lba  = wba.lba;
  assign o_wba_slot = wba.slot;

  // Unit request path
  always_comb begin
    ureq_payload.uid = ureq_pick_index;
    ureq_payload.lba = lba[ureq_pick_index];
    ureq_payload.wbi = '0;
    case (op[ureq_pick_index])
      HOP_WRITE: begin
        ureq_payload.op  = MREQ_WRITE;
        ureq_payload.wbi = wbi[ureq_pick_index];
      end
      HOP_UNMAP: ureq_payload.op = MREQ_UNMAP;
      default:   ureq_payload.op = MREQ_LOOKUP;
    endcase
  end

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(mreq_t))
  ) u_ureq_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (ureq_request),
      .o_picked      (ureq_picked),
      .o_pick_index  (ureq_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(ureq_payload),
      .o_valid       (o_ureq_valid),
      .i_ready       (i_ureq_ready),
      .o_payload     (o_ureq)
  );


  // Host read path
  cfl_cmd_read #(
      .ENTRIES(ENTRIES)
  ) u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request         (read_request),
      .o_picked          (read_picked),
      .o_pick_index      (read_pick_index),
      .i_pick_ppa        (ppa[read_pick_index]),
      .i_pick_slot       (slot[read_pick_index]),
      .i_pick_zero       (zero[read_pick_index]),
      .o_hrd_valid       (o_hrd_valid),
      .i_hrd_ready       (i_hrd_ready),
      .o_hrd             (o_hrd),
      .i_hrd_done_valid  (i_hrd_done_valid),
      .i_hrd_done        (i_hrd_done),
      .o_done_valid      (read_done_valid),
      .o_done_uid        (read_done_uid),
      .i_done_lba        (lba[read_done_uid]),
      .i_done_zero       (zero[read_done_uid]),
      .i_done_host_mapped(host_mapped[read_done_uid]),
      .o_done_fail       (read_done_fail),
      .o_done_integrity  (read_done_integrity),
      .o_done_fallback   (read_done_fallback)
  );

  // Pad path
  // A pick whose unit has woken in the meantime is dropped, because its entry is programmed.
  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W (WBI_W)
  ) u_pad_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (pad_request),
      .o_picked      (pad_picked),
      .o_pick_index  (pad_pick_index),
      .i_pick_keep   (parked[pad_pick_index]),
      .i_pick_payload(wbi[pad_pick_index]),
      .o_valid       (o_pad_valid),
      .i_ready       (i_pad_ready),
      .o_payload     (o_pad_wbi)
  );

  // Verify path
  cfl_cmd_verify #(
      .ENTRIES    (ENTRIES),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_verify (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_entry_write           (i_entry_write),
      .i_entry_tag             (i_entry_tag),
      .i_entry                 (i_entry),
      .i_request               (verify_request),
      .o_picked                (verify_picked),
      .o_pick_index            (verify_pick_index),
      .i_pick_lba              (lba[verify_pick_index]),
      .i_pick_tag              (tag[verify_pick_index]),
      .o_hvr_valid             (o_hvr_valid),
      .i_hvr_ready             (i_hvr_ready),
      .o_hvr                   (o_hvr),
      .i_hvr_rsp_valid         (i_hvr_rsp_valid),
      .i_hvr_rsp               (i_hvr_rsp),
      .o_answer_valid          (answer_valid),
      .o_answer_uid            (answer_uid),
      .o_answer_pass           (answer_pass),
      .o_answer_epoch          (answer_epoch),
      .o_evt_fallback_tag      (o_evt_fallback_tag),
      .o_evt_fallback_type     (o_evt_fallback_type),
      .o_evt_fallback_subregion(o_evt_fallback_subregion),
      .o_evt_fallback_dirty    (o_evt_fallback_dirty)
  );

  // Exit path
  cfl_cmd_retire #(
      .ENTRIES    (ENTRIES),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_retire (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_request              (exit_request),
      .o_grant                (exit_grant),
      .o_exit_valid           (exit_valid),
      .o_exit_index           (exit_index),
      .i_exit_fallback        (leave[exit_index]),
      .i_exit_op              (op[exit_index]),
      .i_exit_tag             (tag[exit_index]),
      .i_exit_lost            (lost[exit_index]),
      .i_exit_read_fail       (read_fail[exit_index]),
      .i_exit_integrity       (integrity[exit_index]),
      .i_exit_joined          (joined[exit_index]),
      .i_exit_epoch           (epoch[exit_index]),
      .o_done_valid           (o_done_valid),
      .o_done_tag             (o_done_tag),
      .o_done_integrity       (o_done_integrity),
      .o_done_media           (o_done_media),
      .o_eleave_valid         (o_eleave_valid),
      .o_eleave_epoch         (o_eleave_epoch),
      .o_evt_integrity        (o_evt_integrity),
      .o_evt_read_fail        (o_evt_read_fail),
      .o_evt_write_unit       (o_evt_write_unit),
      .o_evt_read_unit        (o_evt_read_unit),
      .o_evt_fallback_oob     (o_evt_fallback_oob),
      .o_evt_fallback_disabled(o_evt_fallback_disabled)
  );

`ifndef SYNTHESIS
  property p_insert_into_free;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) insert |-> $onehot(
        insert_grant & free
    );
  endproperty
  a_insert_into_free :
  assert property (p_insert_into_free);
`endif

endmodule
