// Cover points of GC pacing
module cfl_cover_pace (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gc_work,
    input logic i_pool_low,
    input logic i_hold
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  ));

  // The hold registers the pool level of the cycle before, so a hold after
  // a cycle with the pool above GC_LOW comes from the credit alone
  cp_credit_holds_host :
  cover property ((i_gc_work && !i_pool_low) ##1 i_hold);

endmodule
