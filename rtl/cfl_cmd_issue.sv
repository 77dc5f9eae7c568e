// Command issue stage
module cfl_cmd_issue #(
    parameter int REQUESTERS = 64,
    parameter int PAYLOAD_W = 1,
    localparam int INDEX_W = $clog2(REQUESTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests and the pick register
    input  logic [REQUESTERS-1:0] i_request,
    output logic [REQUESTERS-1:0] o_picked,
    output logic [   INDEX_W-1:0] o_pick_index,
    input  logic                  i_pick_keep,
    input  logic [ PAYLOAD_W-1:0] i_pick_payload,

    // Issued request
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic [PAYLOAD_W-1:0] o_payload
);

  logic                  request_any;
  logic [REQUESTERS-1:0] grant;
  logic [   INDEX_W-1:0] grant_index;
  logic                  pick_open;
  logic                  pick_load;
  logic                  pick_valid_r;
  logic                  pick_valid_nxt;
  logic [   INDEX_W-1:0] pick_index_r;
  logic                  out_load;
  logic                  valid_r;
  logic                  valid_nxt;
  logic [ PAYLOAD_W-1:0] payload_r;

  // Pick a requester
  cfl_cmd_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_advance(pick_load),
      .o_valid  (request_any),
      .o_grant  (grant)
  );

  cfl_cmd_encode #(
      .WIDTH(REQUESTERS)
  ) u_encode (
      .i_onehot(grant),
      .o_index (grant_index)
  );

  // Move the pick to the output when the output frees up
  // A pick that the parent no longer keeps is dropped at the move.
  assign out_load = pick_valid_r && (!valid_r || i_ready);
  assign pick_open = !pick_valid_r || out_load;
  assign pick_load = pick_open && request_any;
  assign pick_valid_nxt = pick_open ? request_any : pick_valid_r;
  assign valid_nxt = (out_load && i_pick_keep) || (valid_r && !i_ready);
  assign o_picked = pick_load ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid_nxt;
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_index_r <= grant_index;
    end
    if (out_load) begin
      payload_r <= i_pick_payload;
    end
  end

  assign o_pick_index = pick_index_r;
  assign o_valid = valid_r;
  assign o_payload = payload_r;

`ifndef SYNTHESIS
  property p_payload_stable;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_valid && !i_ready |=> o_valid && $stable(
        o_payload
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable);

  property p_pick_requested;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) (o_picked & ~i_request) == '0;
  endproperty
  a_pick_requested :
  assert property (p_pick_requested);
`endif

endmodule
