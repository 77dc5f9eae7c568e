// GC pacing credit and host hold
module cfl_gc_pace
  import cfl_pkg::*;
#(
    parameter int DATA_UNITS = 147312,
    localparam int POOL_W = SB_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Victim choice and end
    input logic                i_choose,
    input logic                i_choose_greedy,
    input logic [VCOUNT_W-1:0] i_choose_vcount,
    input logic                i_done,

    // Placements and pool
    input logic [CREDIT_ADD_W-1:0] i_credit_add,
    input logic [CREDIT_SUB_W-1:0] i_credit_sub,
    input logic                    i_gc_work,
    input logic [      POOL_W-1:0] i_free_count,
    input logic [        SB_W-1:0] i_gc_low,

    output logic o_hold
);

  // The credit holds the product of two counts many times over, and a
  // cycle's change holds the largest placement count times a count
  localparam int CREDIT_W = 2 * VCOUNT_W + 4;
  localparam int DELTA_W = VCOUNT_W + CREDIT_ADD_W + 1;
  localparam logic [VCOUNT_W-1:0] DATA_UNITS_COUNT = VCOUNT_W'(DATA_UNITS);

  logic                    greedy_r;
  logic [    VCOUNT_W-1:0] live_r;
  logic [    VCOUNT_W-1:0] free_r;
  logic                    placed_valid_r;
  logic [CREDIT_ADD_W-1:0] placed_add_r;
  logic [CREDIT_SUB_W-1:0] placed_sub_r;
  logic                    delta_valid_r;
  logic [     DELTA_W-1:0] delta_r;
  logic [    CREDIT_W-1:0] credit_r;
  logic                    credit_high;
  logic                    credit_low;
  logic                    credit_stop;
  logic                    credit_positive;
  logic                    pool_low;
  logic                    hold_r;

  // Weigh a cycle's placements by the greedy victim's live and free units.
  // The placement counts are registered first, because they arrive late in
  // the cycle.
  always_ff @(posedge i_clk) begin
    if (i_choose) begin
      live_r <= i_choose_vcount;
      free_r <= (i_choose_vcount < DATA_UNITS_COUNT) ? DATA_UNITS_COUNT - i_choose_vcount : '0;
    end
    placed_add_r <= i_credit_add;
    placed_sub_r <= i_credit_sub;
    delta_r <= DELTA_W'(live_r * placed_add_r) - DELTA_W'(free_r * placed_sub_r);
  end

  // Stop the credit once it has passed a quarter of its range in the
  // direction of the change. A change is far smaller than that quarter, so
  // the sum never wraps and no carry-out has to be checked.
  assign credit_high = !credit_r[CREDIT_W-1] && credit_r[CREDIT_W-2];
  assign credit_low = credit_r[CREDIT_W-1] && !credit_r[CREDIT_W-2];
  assign credit_stop = delta_r[DELTA_W-1] ? credit_low : credit_high;

  assign credit_positive = !credit_r[CREDIT_W-1] && (credit_r != '0);
  assign pool_low = i_free_count <= POOL_W'(i_gc_low);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      greedy_r       <= 1'b0;
      placed_valid_r <= 1'b0;
      delta_valid_r  <= 1'b0;
      credit_r       <= '0;
      hold_r         <= 1'b0;
    end else begin
      // Count only while a greedy victim is in progress
      if (i_choose) begin
        greedy_r <= i_choose_greedy;
      end else if (i_done) begin
        greedy_r <= 1'b0;
      end
      placed_valid_r <= greedy_r;
      delta_valid_r  <= placed_valid_r;

      if (i_choose || i_done) begin
        credit_r <= '0;
      end else if (delta_valid_r && greedy_r && !credit_stop) begin
        credit_r <= credit_r + {{(CREDIT_W - DELTA_W) {delta_r[DELTA_W-1]}}, delta_r};
      end

      hold_r <= i_gc_work && (credit_positive || pool_low);
    end
  end

  assign o_hold = hold_r;

`ifndef SYNTHESIS
  a_credit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !greedy_r |-> credit_r == '0)
  else $error("cfl_gc_pace: pacing credit moved with no greedy victim in progress");

  a_hold_needs_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> $past(i_gc_work))
  else $error("cfl_gc_pace: host held while GC has no work");

  a_credit_needs_greedy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold && !$past(
      pool_low
  ) |-> $past(
      greedy_r
  ))
  else $error("cfl_gc_pace: credit hold with no greedy victim");

  a_choose_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_choose, i_done}))
  else $error("cfl_gc_pace: unknown choice or end");

  a_choice_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_choose && i_choose_greedy |-> i_choose_vcount <= DATA_UNITS_COUNT)
  else $error("cfl_gc_pace: greedy victim count %0d past the data units", i_choose_vcount);
`endif

endmodule
