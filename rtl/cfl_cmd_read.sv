// Command host read issue and completion
module cfl_cmd_read
  import cfl_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Units ready to read
    input  logic [ENTRIES-1:0] i_request,
    output logic [ENTRIES-1:0] o_picked,
    output logic [  UID_W-1:0] o_pick_index,
    input  ppa_t               i_pick_ppa,
    input  logic [HSLOT_W-1:0] i_pick_slot,
    input  logic               i_pick_zero,

    // Host reads
    output logic      o_hrd_valid,
    input  logic      i_hrd_ready,
    output hrd_req_t  o_hrd,
    input  logic      i_hrd_done_valid,
    input  hrd_done_t i_hrd_done,

    // Checked completions, with the fields of the completed unit
    output logic             o_done_valid,
    output logic [UID_W-1:0] o_done_uid,
    input  logic [LBA_W-1:0] i_done_lba,
    input  logic             i_done_zero,
    input  logic             i_done_host_mapped,
    output logic             o_done_fail,
    output logic             o_done_integrity,
    output logic             o_done_fallback
);

  hrd_req_t  pick_payload;
  logic      done_valid_r;
  hrd_done_t done_r;
  logic      oob_bad;

  // Issue host reads
  assign pick_payload.uid  = o_pick_index;
  assign pick_payload.ppa  = i_pick_ppa;
  assign pick_payload.slot = i_pick_slot;
  assign pick_payload.zero = i_pick_zero;

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(hrd_req_t))
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (i_request),
      .o_picked      (o_picked),
      .o_pick_index  (o_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(pick_payload),
      .o_valid       (o_hrd_valid),
      .i_ready       (i_hrd_ready),
      .o_payload     (o_hrd)
  );

  // Register completions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= i_hrd_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    done_r <= i_hrd_done;
  end

  // Check the OOB of every unit read from a die
  // A host-mapped read with a foreign OOB falls back instead of failing.
  assign oob_bad = !i_done_zero && ((done_r.oob.kind != OOB_DATA) || (done_r.oob.lba != i_done_lba));

  assign o_done_valid = done_valid_r;
  assign o_done_uid = done_r.uid;
  assign o_done_fail = done_r.fail;
  assign o_done_integrity = !done_r.fail && oob_bad && !i_done_host_mapped;
  assign o_done_fallback = !done_r.fail && oob_bad && i_done_host_mapped;

endmodule
