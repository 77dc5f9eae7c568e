// Command unit retirement and fallback exits
module cfl_cmd_retire
  import cfl_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES,
    parameter bit HOST_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Units that leave, and the fields of the one granted last cycle
    input  logic [ENTRIES-1:0] i_request,
    output logic [ENTRIES-1:0] o_grant,
    output logic               o_exit_valid,
    output logic [  UID_W-1:0] o_exit_index,
    input  logic               i_exit_fallback,
    input  hop_e               i_exit_op,
    input  logic [  TAG_W-1:0] i_exit_tag,
    input  logic               i_exit_lost,
    input  logic               i_exit_read_fail,
    input  logic               i_exit_integrity,
    input  logic               i_exit_joined,
    input  logic               i_exit_epoch,

    // Completed units and epoch leaves
    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic             o_done_integrity,
    output logic             o_done_media,
    output logic             o_eleave_valid,
    output logic             o_eleave_epoch,

    // Unit events
    output logic o_evt_integrity,
    output logic o_evt_read_fail,
    output logic o_evt_write_unit,
    output logic o_evt_read_unit,
    output logic o_evt_fallback_oob,
    output logic o_evt_fallback_disabled
);

  logic               request_any;
  logic [ENTRIES-1:0] grant;
  logic [  UID_W-1:0] grant_index;
  logic               exit_valid_r;
  logic [  UID_W-1:0] exit_index_r;
  logic               retire;
  logic               done_valid_r;
  logic [  TAG_W-1:0] done_tag_r;
  logic               done_integrity_r;
  logic               done_media_r;
  logic               eleave_valid_r;
  logic               eleave_epoch_r;
  logic               evt_integrity_r;
  logic               evt_read_fail_r;
  logic               evt_write_unit_r;
  logic               evt_read_unit_r;
  logic               evt_fallback_oob_r;
  logic               evt_fallback_disabled_r;

  // Grant one leaving unit a cycle
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_advance(request_any),
      .o_valid  (request_any),
      .o_grant  (grant)
  );

  cfl_cmd_encode #(
      .WIDTH(ENTRIES)
  ) u_encode (
      .i_onehot(grant),
      .o_index (grant_index)
  );

  assign o_grant = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exit_valid_r <= 1'b0;
    end else begin
      exit_valid_r <= request_any;
    end
  end

  always_ff @(posedge i_clk) begin
    exit_index_r <= grant_index;
  end

  assign o_exit_valid = exit_valid_r;
  assign o_exit_index = exit_index_r;

  // Report the unit
  // A host-mapped read that falls back on its OOB leaves its epoch here and carries on.
  assign retire = exit_valid_r && !i_exit_fallback;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      eleave_valid_r <= 1'b0;
      evt_integrity_r <= 1'b0;
      evt_read_fail_r <= 1'b0;
      evt_write_unit_r <= 1'b0;
      evt_read_unit_r <= 1'b0;
      evt_fallback_oob_r <= 1'b0;
      evt_fallback_disabled_r <= 1'b0;
    end else begin
      done_valid_r <= retire;
      eleave_valid_r <= exit_valid_r && i_exit_joined;
      evt_integrity_r <= retire && i_exit_integrity;
      evt_read_fail_r <= retire && i_exit_read_fail;
      evt_write_unit_r <= retire && (i_exit_op == HOP_WRITE);
      evt_read_unit_r <= retire && (i_exit_op inside {HOP_READ, HOP_HMREAD});
      evt_fallback_oob_r <= exit_valid_r && i_exit_fallback;
      evt_fallback_disabled_r <= !HOST_MAP_EN && retire && (i_exit_op == HOP_HMREAD);
    end
  end

  always_ff @(posedge i_clk) begin
    done_tag_r <= i_exit_tag;
    done_integrity_r <= i_exit_integrity;
    done_media_r <= i_exit_lost || i_exit_read_fail;
    eleave_epoch_r <= i_exit_epoch;
  end

  assign o_done_valid = done_valid_r;
  assign o_done_tag = done_tag_r;
  assign o_done_integrity = done_integrity_r;
  assign o_done_media = done_media_r;
  assign o_eleave_valid = eleave_valid_r;
  assign o_eleave_epoch = eleave_epoch_r;
  assign o_evt_integrity = evt_integrity_r;
  assign o_evt_read_fail = evt_read_fail_r;
  assign o_evt_write_unit = evt_write_unit_r;
  assign o_evt_read_unit = evt_read_unit_r;
  assign o_evt_fallback_oob = evt_fallback_oob_r;
  assign o_evt_fallback_disabled = evt_fallback_disabled_r;

`ifndef SYNTHESIS
  property p_fallback_joined;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) exit_valid_r && i_exit_fallback |-> i_exit_joined && (i_exit_op == HOP_HMREAD);
  endproperty
  a_fallback_joined :
  assert property (p_fallback_joined);

  property p_one_result;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) exit_valid_r |-> $onehot0(
        {i_exit_lost, i_exit_read_fail, i_exit_integrity}
    );
  endproperty
  a_one_result :
  assert property (p_one_result);
`endif

endmodule
