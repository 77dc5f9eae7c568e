// Command pad merge
module cfl_cmd_pad
  import cfl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Flushes and the write-buffer head at their acceptance
    input  logic             i_flush_write,
    input  logic [TAG_W-1:0] i_flush_tag,
    input  logic [WBI_W-1:0] i_flush_head,
    input  logic [ TAGS-1:0] i_flush_request,
    output logic [ TAGS-1:0] o_flush_grant,
    output logic             o_flush_load,

    // Pads for parked reads
    input  logic             i_unit_valid,
    output logic             o_unit_ready,
    input  logic [WBI_W-1:0] i_unit_wbi,

    // Pad writes
    output logic             o_padw_valid,
    input  logic             i_padw_ready,
    output logic [WBI_W-1:0] o_padw_wbi
);

  logic [WBI_W-1:0] flush_newest_r [TAGS];
  logic [WBI_W-1:0] flush_wbi;
  logic             flush_any;
  logic             padw_open;
  logic             pick_flush;
  logic             padw_valid_r;
  logic             padw_valid_nxt;
  logic [WBI_W-1:0] padw_wbi_r;
  logic             turn_flush_r;
  logic             turn_flush_nxt;

  // Keep the newest entry of each flush, so that the pad path has no subtract
  always_ff @(posedge i_clk) begin
    if (i_flush_write) begin
      flush_newest_r[i_flush_tag] <= i_flush_head - 1'b1;
    end
  end

  // Merge unit and flush pads
  cfl_cmd_arb #(
      .REQUESTERS(TAGS)
  ) u_flush_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_flush_request),
      .i_advance(o_flush_load),
      .o_valid  (flush_any),
      .o_grant  (o_flush_grant)
  );

  assign padw_open = !padw_valid_r || i_padw_ready;
  assign pick_flush = flush_any && (!i_unit_valid || turn_flush_r);
  assign o_flush_load = padw_open && pick_flush;
  assign o_unit_ready = padw_open && !pick_flush;
  assign padw_valid_nxt = padw_open ? (flush_any || i_unit_valid) : padw_valid_r;

  always_comb begin
    turn_flush_nxt = turn_flush_r;
    if (o_flush_load) begin
      turn_flush_nxt = 1'b0;
    end else if (i_unit_valid && o_unit_ready) begin
      turn_flush_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      padw_valid_r <= 1'b0;
      turn_flush_r <= 1'b0;
    end else begin
      padw_valid_r <= padw_valid_nxt;
      turn_flush_r <= turn_flush_nxt;
    end
  end

  // Select the granted flush by its one-hot grant
  always_comb begin
    flush_wbi = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      flush_wbi = flush_wbi | (flush_newest_r[tag] & {WBI_W{o_flush_grant[tag]}});
    end
  end

  // Pad the die group of the newest entry before the flush
  always_ff @(posedge i_clk) begin
    if (o_flush_load) begin
      padw_wbi_r <= flush_wbi;
    end else if (padw_open) begin
      padw_wbi_r <= i_unit_wbi;
    end
  end

  assign o_padw_valid = padw_valid_r;
  assign o_padw_wbi   = padw_wbi_r;

`ifndef SYNTHESIS
  property p_padw_stable;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_padw_valid && !i_padw_ready |=> o_padw_valid && $stable(
        o_padw_wbi
    );
  endproperty
  a_padw_stable :
  assert property (p_padw_stable);
`endif

endmodule
