// Host-mapped read verify requests
module cfl_cmd_verify
  import cfl_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES,
    parameter bit HOST_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries of accepted HMREAD commands
    input logic                 i_entry_write,
    input logic     [TAG_W-1:0] i_entry_tag,
    input hmentry_t             i_entry,

    // Units waiting to be verified
    input  logic [ENTRIES-1:0] i_request,
    output logic [ENTRIES-1:0] o_picked,
    output logic [  UID_W-1:0] o_pick_index,
    input  logic [  LBA_W-1:0] i_pick_lba,
    input  logic [  TAG_W-1:0] i_pick_tag,

    // Verify requests and answers
    output logic                 o_hvr_valid,
    input  logic                 i_hvr_ready,
    output hvr_req_t             o_hvr,
    input  logic                 i_hvr_rsp_valid,
    input  hvr_rsp_t             i_hvr_rsp,
    output logic                 o_answer_valid,
    output logic     [UID_W-1:0] o_answer_uid,
    output logic                 o_answer_pass,
    output logic                 o_answer_epoch,

    // Fallback events of failed checks
    output logic o_evt_fallback_tag,
    output logic o_evt_fallback_type,
    output logic o_evt_fallback_subregion,
    output logic o_evt_fallback_dirty
);

  if (HOST_MAP_EN) begin : g_verify
    hmentry_t             entry_r         [TAGS];
    hvr_req_t             pick_payload;
    logic                 answer_valid_r;
    logic     [UID_W-1:0] answer_uid_r;
    logic                 answer_pass_r;
    logic                 answer_epoch_r;
    logic                 evt_tag_r;
    logic                 evt_type_r;
    logic                 evt_subregion_r;
    logic                 evt_dirty_r;

    // Keep each tag's entry until its unit is verified
    always_ff @(posedge i_clk) begin
      if (i_entry_write) begin
        entry_r[i_entry_tag] <= i_entry;
      end
    end

    // Issue verify requests
    assign pick_payload.uid   = o_pick_index;
    assign pick_payload.lba   = i_pick_lba;
    assign pick_payload.entry = entry_r[i_pick_tag];

    cfl_cmd_issue #(
        .REQUESTERS(ENTRIES),
        .PAYLOAD_W ($bits(hvr_req_t))
    ) u_issue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_request     (i_request),
        .o_picked      (o_picked),
        .o_pick_index  (o_pick_index),
        .i_pick_keep   (1'b1),
        .i_pick_payload(pick_payload),
        .o_valid       (o_hvr_valid),
        .i_ready       (i_hvr_ready),
        .o_payload     (o_hvr)
    );

    // Register answers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        answer_valid_r  <= 1'b0;
        evt_tag_r       <= 1'b0;
        evt_type_r      <= 1'b0;
        evt_subregion_r <= 1'b0;
        evt_dirty_r     <= 1'b0;
      end else begin
        answer_valid_r <= i_hvr_rsp_valid;
        evt_tag_r <= i_hvr_rsp_valid && !i_hvr_rsp.pass && (i_hvr_rsp.reason == HFB_TAG);
        evt_type_r <= i_hvr_rsp_valid && !i_hvr_rsp.pass && (i_hvr_rsp.reason == HFB_TYPE);
        evt_subregion_r <= i_hvr_rsp_valid && !i_hvr_rsp.pass &&
            (i_hvr_rsp.reason == HFB_SUBREGION);
        evt_dirty_r <= i_hvr_rsp_valid && !i_hvr_rsp.pass && (i_hvr_rsp.reason == HFB_DIRTY);
      end
    end

    always_ff @(posedge i_clk) begin
      answer_uid_r   <= i_hvr_rsp.uid;
      answer_pass_r  <= i_hvr_rsp.pass;
      answer_epoch_r <= i_hvr_rsp.epoch;
    end

    assign o_answer_valid = answer_valid_r;
    assign o_answer_uid = answer_uid_r;
    assign o_answer_pass = answer_pass_r;
    assign o_answer_epoch = answer_epoch_r;
    assign o_evt_fallback_tag = evt_tag_r;
    assign o_evt_fallback_type = evt_type_r;
    assign o_evt_fallback_subregion = evt_subregion_r;
    assign o_evt_fallback_dirty = evt_dirty_r;
  end else begin : g_plain
    logic unused_verify;

    // Send every HMREAD down the plain path
    assign unused_verify = ^{i_entry_write, i_entry_tag, i_entry, i_request, i_pick_lba, i_pick_tag,
                             i_hvr_ready, i_hvr_rsp_valid, i_hvr_rsp};
    assign o_picked = '0;
    assign o_pick_index = '0;
    assign o_hvr_valid = 1'b0;
    assign o_hvr = '0;
    assign o_answer_valid = 1'b0;
    assign o_answer_uid = '0;
    assign o_answer_pass = 1'b0;
    assign o_answer_epoch = 1'b0;
    assign o_evt_fallback_tag = 1'b0;
    assign o_evt_fallback_type = 1'b0;
    assign o_evt_fallback_subregion = 1'b0;
    assign o_evt_fallback_dirty = 1'b0;
  end

`ifndef SYNTHESIS
  property p_answer_reason;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_hvr_rsp_valid &&
        !i_hvr_rsp.pass |-> i_hvr_rsp.reason inside {HFB_TAG, HFB_TYPE, HFB_SUBREGION, HFB_DIRTY};
  endproperty
  a_answer_reason :
  assert property (p_answer_reason);

  property p_answer_uid;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_hvr_rsp_valid |-> int'(i_hvr_rsp.uid) < ENTRIES;
  endproperty
  a_answer_uid :
  assert property (p_answer_uid);
`endif

endmodule
