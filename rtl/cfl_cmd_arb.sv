// Command round-robin arbiter
module cfl_cmd_arb #(
    parameter int REQUESTERS = 64,
    localparam int INDEX_W = $clog2(REQUESTERS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [REQUESTERS-1:0] i_request,
    input  logic                  i_advance,
    output logic                  o_valid,
    output logic [REQUESTERS-1:0] o_grant
);

  // Bit i of the result is the OR of bits below i, in log depth
  function automatic logic [REQUESTERS-1:0] below_any(input logic [REQUESTERS-1:0] value);
    logic [REQUESTERS-1:0] result;
    result = value << 1;
    for (int shift = 1; shift < REQUESTERS; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [REQUESTERS-1:0] above_r;
  logic [REQUESTERS-1:0] above_nxt;
  logic [REQUESTERS-1:0] masked;
  logic [REQUESTERS-1:0] candidates;
  logic [REQUESTERS-1:0] candidates_below;

  // Prefer requesters above the last grant
  assign masked = i_request & above_r;
  assign candidates = (|masked) ? masked : i_request;
  assign candidates_below = below_any(candidates);
  assign o_grant = candidates & ~candidates_below;
  assign o_valid = |i_request;

  // Move the priority past the grant
  always_comb begin
    above_nxt = above_r;
    if (i_advance && o_valid) begin
      above_nxt = candidates_below;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else begin
      above_r <= above_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_valid |-> $onehot(
        o_grant
    );
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) (o_grant & ~i_request) == '0;
  endproperty
  a_grant_requested :
  assert property (p_grant_requested);

  // Count the grants a waiting requester has been passed over for. Round
  // robin serves every steady requester within one turn of all the others.
  logic [REQUESTERS-1:0][INDEX_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int index = 0; index < REQUESTERS; index++) begin
        if (!i_request[index] || (i_advance && o_grant[index])) begin
          passed_r[index] <= '0;
        end else if (i_advance && o_valid) begin
          passed_r[index] <= passed_r[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_fair
    property p_fair;
      @(posedge i_clk) disable iff (!i_rst_n || $sampled(
          !i_rst_n
      )) passed_r[index] < (INDEX_W + 1)'(REQUESTERS);
    endproperty
    a_fair :
    assert property (p_fair);
  end
`endif

endmodule
