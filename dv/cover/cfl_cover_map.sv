// Cover points of the map writeback table
module cfl_cover_map (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_free_valid
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )); cp_wbt_full :
  cover property (i_free_valid ##1 !i_free_valid);

endmodule
