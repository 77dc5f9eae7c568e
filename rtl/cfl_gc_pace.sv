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
    input logic                i_choose_wear,
    input logic [VCOUNT_W-1:0] i_choose_vcount,
    input logic                i_done,

    // Placements and pool
    input logic [CREDIT_ADD_W-1:0] i_credit_add,
    input logic [CREDIT_SUB_W-1:0] i_credit_sub,
    input logic                    i_check,
    input logic                    i_gc_active,
    input logic [      POOL_W-1:0] i_free_count,
    input logic [        SB_W-1:0] i_gc_low,

    output logic o_hold
);

  // The credit holds the product of two counts many times over, and a
  // cycle's change holds the largest placement count times a count
  localparam int CREDIT_W = 2 * VCOUNT_W + 4;
  localparam int DELTA_W = VCOUNT_W + CREDIT_ADD_W + 1;
  localparam int LOWER_W = DELTA_W;
  localparam int UPPER_W = CREDIT_W - LOWER_W;
  localparam int CARRY_W = 2;
  localparam logic [VCOUNT_W-1:0] DATA_UNITS_COUNT = VCOUNT_W'(DATA_UNITS);

  logic                    victim_r;
  logic                    greedy_r;
  logic                    wear_r;
  logic [    VCOUNT_W-1:0] add_weight;
  logic [    VCOUNT_W-1:0] sub_weight;
  logic [    VCOUNT_W-1:0] add_weight_r;
  logic [    VCOUNT_W-1:0] sub_weight_r;
  logic                    placed_valid_r;
  logic [CREDIT_ADD_W-1:0] placed_add_r;
  logic [CREDIT_SUB_W-1:0] placed_sub_r;
  logic                    checked_r;
  logic                    delta_valid_r;
  logic [     DELTA_W-1:0] delta_r;
  logic [     LOWER_W-1:0] delta_lower;
  logic [       LOWER_W:0] lower_sum;
  logic [     CARRY_W-1:0] carry_nxt;
  logic [     LOWER_W-1:0] credit_lower_r;
  logic [     UPPER_W-1:0] credit_upper_r;
  logic [     CARRY_W-1:0] credit_carry_r;
  logic [     UPPER_W-1:0] credit_upper;
  logic [    CREDIT_W-1:0] credit;
  logic                    credit_high;
  logic                    credit_low;
  logic                    credit_stop;
  logic                    credit_positive;
  logic                    pool_low;
  logic                    hold_r;

  // Weigh a greedy victim's placements by its live and free units. A
  // wear-leveling move weighs a placement two and takes one back for each
  // unit checked and each unit moved, so that the host places about one unit
  // for each unit moved, spread over both phases of the move. A retirement
  // victim weighs nothing.
  always_comb begin
    add_weight = '0;
    sub_weight = '0;
    if (i_choose_greedy) begin
      add_weight = i_choose_vcount;
      sub_weight = (i_choose_vcount < DATA_UNITS_COUNT) ? DATA_UNITS_COUNT - i_choose_vcount : '0;
    end else if (i_choose_wear) begin
      add_weight = VCOUNT_W'(2);
      sub_weight = VCOUNT_W'(1);
    end
  end

  // Register the placement counts first, because they arrive late in the
  // cycle
  always_ff @(posedge i_clk) begin
    if (i_choose) begin
      add_weight_r <= add_weight;
      sub_weight_r <= sub_weight;
    end
    placed_add_r <= i_credit_add;
    placed_sub_r <= i_credit_sub;
    checked_r <= i_check;
    delta_r <= DELTA_W'(add_weight_r * placed_add_r) - DELTA_W'(sub_weight_r * placed_sub_r) -
        DELTA_W'(wear_r && checked_r);
  end

  // Keep the credit as a lower part, an upper part and a pending carry of
  // -1, 0 or +1 into the upper part, because an add across the whole credit
  // in one cycle misses the clock. An update adds the change to the lower
  // part alone and leaves its carry out, less the sign of the change, for
  // the next update of the upper part. The checks below see the whole value.
  if (LOWER_W < DELTA_W || UPPER_W < CARRY_W) begin : g_bad_credit_split
    $error("cfl_gc_pace: the credit split does not fit a %0d-bit change", DELTA_W);
  end

  // Add the change to the lower part
  assign delta_lower = LOWER_W'({{(CREDIT_W - DELTA_W) {delta_r[DELTA_W-1]}}, delta_r});
  assign lower_sum = {1'b0, credit_lower_r} + {1'b0, delta_lower};
  assign carry_nxt = {1'b0, lower_sum[LOWER_W]} - {1'b0, delta_r[DELTA_W-1]};

  // Join the parts with the pending carry
  assign credit_upper = credit_carry_r[CARRY_W-1] ? credit_upper_r - UPPER_W'(1) :
      credit_upper_r + UPPER_W'(credit_carry_r[0]);
  assign credit = {credit_upper, credit_lower_r};

  // Stop the credit once it has passed a quarter of its range in the
  // direction of the change. A change is far smaller than that quarter, so
  // the sum never wraps and no carry-out has to be checked.
  assign credit_high = !credit[CREDIT_W-1] && credit[CREDIT_W-2];
  assign credit_low = credit[CREDIT_W-1] && !credit[CREDIT_W-2];
  assign credit_stop = delta_r[DELTA_W-1] ? credit_low : credit_high;

  assign credit_positive = !credit[CREDIT_W-1] && (credit != '0);
  assign pool_low = i_free_count <= POOL_W'(i_gc_low);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_r       <= 1'b0;
      greedy_r       <= 1'b0;
      wear_r         <= 1'b0;
      placed_valid_r <= 1'b0;
      delta_valid_r  <= 1'b0;
      credit_lower_r <= '0;
      credit_upper_r <= '0;
      credit_carry_r <= '0;
      hold_r         <= 1'b0;
    end else begin
      // Count only while a victim is in progress
      if (i_choose) begin
        victim_r <= 1'b1;
        greedy_r <= i_choose_greedy;
        wear_r   <= i_choose_wear;
      end else if (i_done) begin
        victim_r <= 1'b0;
        greedy_r <= 1'b0;
        wear_r   <= 1'b0;
      end
      placed_valid_r <= victim_r;
      delta_valid_r  <= placed_valid_r;

      // A wear-leveling move keeps the credit at zero while the pool is
      // above GC_LOW, so it holds the host only once the pool is that low
      if (i_choose || i_done || (wear_r && !pool_low)) begin
        credit_lower_r <= '0;
        credit_upper_r <= '0;
        credit_carry_r <= '0;
      end else if (delta_valid_r && victim_r && !credit_stop) begin
        credit_lower_r <= lower_sum[LOWER_W-1:0];
        credit_upper_r <= credit_upper;
        credit_carry_r <= carry_nxt;
      end

      // The pool term holds the host from GC start to GC stop, between
      // victims too, so that the host stream never fills its superblock with
      // the pool at GC_LOW or below. A wear-leveling move is paced by its
      // credit alone.
      hold_r <= i_gc_active && (credit_positive || (pool_low && !wear_r));
    end
  end

  assign o_hold = hold_r;

`ifndef SYNTHESIS
  a_credit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !victim_r |-> credit == '0)
  else $error("cfl_gc_pace: pacing credit moved with no victim in progress");

  a_retire_credit_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) victim_r && !greedy_r && !wear_r |-> credit == '0)
  else $error("cfl_gc_pace: retirement victim moved the pacing credit");

  a_hold_needs_gc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hold |-> $past(
      i_gc_active
  ))
  else $error("cfl_gc_pace: host held while GC is stopped");

  a_pool_holds_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gc_active && pool_low && !wear_r |=> o_hold)
  else $error("cfl_gc_pace: host not held with GC active and the pool at or below GC_LOW");

  a_wear_credit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hold && $past(
      wear_r
  ) |-> $past(
      credit_positive
  ))
  else $error("cfl_gc_pace: wear-leveling move held the host with no credit");

  a_wear_above_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) wear_r && !pool_low |=> credit == '0)
  else $error("cfl_gc_pace: wear-leveling credit kept with the pool above GC_LOW");

  a_credit_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) credit_carry_r != CARRY_W'(2))
  else $error("cfl_gc_pace: pending credit carry of -2");

  a_choose_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !$isunknown(
      {i_choose, i_done, i_gc_active}
  ))
  else $error("cfl_gc_pace: unknown choice, end or GC state");

  a_choose_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_choose |-> !(i_choose_greedy && i_choose_wear))
  else $error("cfl_gc_pace: victim both greedy and wear leveling");

  a_choice_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_choose && i_choose_greedy |-> i_choose_vcount <= DATA_UNITS_COUNT)
  else $error("cfl_gc_pace: greedy victim count %0d past the data units", i_choose_vcount);
`endif

endmodule
