// Collector plane page walk
module cfl_gc_walk
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    localparam int OFFSET_W = PAGE_W + DIE_W + PLANE_W + UNIT_W,
    localparam int K_W = $clog2(SUMMARY_WORDS),
    localparam int GROUP_W = OFFSET_W - K_W,
    localparam int PPN_W = OFFSET_W - UNIT_W,
    localparam int BANKS = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,

    // Victim
    input logic                                  i_accept,
    input logic                                  i_retire,
    input logic [    OFFSET_W-1:0]               i_victim_end,
    input logic [RETIRE_FAILS-1:0]               i_retire_fail_valid,
    input logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] i_retire_fail_group,

    // Summary groups that could not be read
    input  logic [BANKS-1:0]              i_bank_failed,
    output logic [BANKS-1:0]              o_bank_failed_taken,
    input  logic [BANKS-1:0][GROUP_W-1:0] i_bank_group,

    // Plane pages to read
    output logic             o_walk_valid,
    input  logic             i_walk_ready,
    output logic [PPN_W-1:0] o_walk_pp
);

  localparam int UNITS_PER_SB = PAGES * DIES * PLANES * UNITS_PER_PAGE;
  localparam int PP_W = K_W - UNIT_W;
  localparam int PLANE_BITS = $clog2(PLANES);
  localparam int RANGE_DEPTH = 2;

  logic range_push;
  logic [2*PPN_W-1:0] range_push_data;
  logic range_empty;
  logic range_full;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RANGE_DEPTH+1)-1:0] range_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*PPN_W-1:0] range_head;
  logic range_pop;
  logic gen_valid_r;
  logic [PPN_W-1:0] gen_pp_r;
  logic [PPN_W-1:0] gen_end_r;
  logic gen_skip;
  logic gen_step;
  logic [RETIRE_FAILS-1:0] fail_valid_r;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] fail_group_r;

  // Find the plane page past the end of a summary group
  function automatic logic [PPN_W-1:0] group_end(input logic [GROUP_W-1:0] group);
    logic [PPN_W:0] next_start;
    next_start = {1'b0, group, PP_W'(0)} + (PPN_W + 1)'(SUMMARY_WORDS / UNITS_PER_PAGE);
    if (int'(next_start) > UNITS_PER_SB / UNITS_PER_PAGE) begin
      return PPN_W'(UNITS_PER_SB / UNITS_PER_PAGE);
    end
    return next_start[PPN_W-1:0];
  endfunction

  // Walk whole plane pages of a retired superblock or of a group whose
  // summary could not be read
  always_comb begin
    range_push = 1'b0;
    range_push_data = '0;
    o_bank_failed_taken = '0;
    if (i_accept && i_retire) begin
      range_push = (i_victim_end != '0);
      range_push_data = {PPN_W'(0), i_victim_end[OFFSET_W-1:UNIT_W]};
    end else if (!range_full && i_bank_failed[0]) begin
      range_push = 1'b1;
      o_bank_failed_taken[0] = 1'b1;
      range_push_data = {i_bank_group[0], PP_W'(0), group_end(i_bank_group[0])};
    end else if (!range_full && i_bank_failed[1]) begin
      range_push = 1'b1;
      o_bank_failed_taken[1] = 1'b1;
      range_push_data = {i_bank_group[1], PP_W'(0), group_end(i_bank_group[1])};
    end
  end

  cfl_fifo #(
      .DEPTH(RANGE_DEPTH),
      .WIDTH(2 * PPN_W)
  ) u_ranges (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (range_push),
      .i_push_data(range_push_data),
      .i_pop      (range_pop),
      .o_head     (range_head),
      .o_empty    (range_empty),
      .o_full     (range_full),
      .o_count    (range_count)
  );

  assign range_pop = !gen_valid_r && !range_empty;

  // Keep the die groups whose program failed in a retire victim. The walk
  // steps over their plane pages without reading them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= '0;
    end else if (i_accept) begin
      fail_valid_r <= i_retire ? i_retire_fail_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      fail_group_r <= i_retire_fail_group;
    end
  end

  always_comb begin
    gen_skip = 1'b0;
    for (int index = 0; index < RETIRE_FAILS; index++) begin
      if (fail_valid_r[index] && (DGROUP_W'(gen_pp_r >> PLANE_BITS) == fail_group_r[index])) begin
        gen_skip = gen_valid_r;
      end
    end
  end

  assign gen_step = gen_valid_r && (i_walk_ready || gen_skip);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_valid_r <= 1'b0;
    end else if (range_pop) begin
      gen_valid_r <= 1'b1;
    end else if (gen_step && ((gen_pp_r + 1'b1) == gen_end_r)) begin
      gen_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (range_pop) begin
      gen_pp_r  <= range_head[2*PPN_W-1-:PPN_W];
      gen_end_r <= range_head[PPN_W-1:0];
    end else if (gen_step) begin
      gen_pp_r <= gen_pp_r + 1'b1;
    end
  end

  assign o_walk_valid = gen_valid_r && !gen_skip;
  assign o_walk_pp = gen_pp_r;
  assign o_idle = range_empty && !gen_valid_r;

`ifndef SYNTHESIS
  a_walk_skips_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_walk_ready |-> !gen_skip)
  else $error("cfl_gc_walk: walk read of failed die group at plane page %0d", gen_pp_r);
`endif

endmodule
