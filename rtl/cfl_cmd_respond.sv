// Command responses and reload hints
module cfl_cmd_respond
  import cfl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tags with a response, and the status of each tag
    input  logic   [TAGS-1:0] i_request,
    input  hstat_e            i_status [TAGS],
    output logic   [TAGS-1:0] o_grant,
    output logic              o_load,

    // Reload hints
    input  logic                   i_hint_valid,
    output logic                   o_hint_ready,
    input  logic [SUBREGION_W-1:0] i_hint_subregion,

    // Responses
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output hrsp_t o_rsp
);

  logic              request_any;
  logic  [TAG_W-1:0] grant_index;
  logic              rsp_valid_r;
  logic              rsp_valid_nxt;
  hrsp_t             rsp_r;
  logic              rsp_fire;

  // Pick a tag
  cfl_cmd_arb #(
      .REQUESTERS(TAGS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_advance(o_load),
      .o_valid  (request_any),
      .o_grant  (o_grant)
  );

  cfl_cmd_encode #(
      .WIDTH(TAGS)
  ) u_encode (
      .i_onehot(o_grant),
      .o_index (grant_index)
  );

  assign rsp_fire = rsp_valid_r && i_rsp_ready;

  // Skip a load in the cycle a hint is taken, so that the next response sees the hint that
  // the host-held map offers after it.
  assign o_load = request_any && (!rsp_valid_r || i_rsp_ready) && !o_hint_ready;
  assign rsp_valid_nxt = o_load || (rsp_valid_r && !i_rsp_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= rsp_valid_nxt;
    end
  end

  // Attach the pending reload hint to the response being loaded
  always_ff @(posedge i_clk) begin
    if (o_load) begin
      rsp_r.tag <= grant_index;
      rsp_r.status <= i_status[grant_index];
      rsp_r.hint_valid <= i_hint_valid;
      rsp_r.hint_subregion <= i_hint_valid ? i_hint_subregion : '0;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // Take the hint when its response is accepted
  // A hint that changed while its response waited stays pending and goes out again.
  assign o_hint_ready = rsp_fire && rsp_r.hint_valid && i_hint_valid
      && (i_hint_subregion == rsp_r.hint_subregion);

`ifndef SYNTHESIS
  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        o_rsp
    );
  endproperty
  a_rsp_stable :
  assert property (p_rsp_stable);
`endif

endmodule
