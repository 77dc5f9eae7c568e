// Unit request skid buffer
module cfl_map_skid
  import cfl_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_enable,
    input  logic  i_valid,
    output logic  o_ready,
    input  mreq_t i_req,
    output logic  o_valid,
    input  logic  i_ready,
    output mreq_t o_req
);

  logic  held_r;
  mreq_t held_req_r;

  // Take a request only while none is held, so that the ready leaves from a
  // register and the intake's arbitration stays off the command unit's paths
  assign o_ready = i_enable && !held_r;
  assign o_valid = held_r || i_valid;
  assign o_req   = held_r ? held_req_r : i_req;

  // Hold a request that the intake did not take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (held_r) begin
      held_r <= !i_ready;
    end else begin
      held_r <= i_valid && o_ready && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!held_r) begin
      held_req_r <= i_req;
    end
  end

`ifndef SYNTHESIS
  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) held_r && !i_ready |=> held_r && $stable(
      held_req_r
  ))
  else $error("cfl_map_skid: held request lost before the intake took it");

  a_held_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) held_r |-> i_enable)
  else $error("cfl_map_skid: request held while the map is disabled");

  a_upstream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_valid && !o_ready |=> i_valid && $stable(
      i_req
  ))
  else $error("cfl_map_skid: unit request withdrawn before it was taken");
`endif

endmodule
