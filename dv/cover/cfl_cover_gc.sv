// Cover points of victim choice
module cfl_cover_gc (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wear_victim
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )); cp_wear_move :
  cover property (i_wear_victim);

endmodule
