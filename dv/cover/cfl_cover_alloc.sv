// Cover points of the allocator
module cfl_cover_alloc
  import cfl_pkg::*;
#(
    parameter int HOST_STREAM = 0,
    parameter int GC_STREAM   = 1,
    parameter int COLD_STREAM = 2,
    parameter int MAP_STREAM  = 3
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_fail_valid,
    input logic [STREAM_W-1:0] i_fail_stream
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  ));

  // Program failure in each kind of die group. Without the cold stream,
  // cold relocations share the GC stream and its cover point.
  cp_prog_fail_host :
  cover property (i_fail_valid && (i_fail_stream == STREAM_W'(HOST_STREAM)));
  cp_prog_fail_gc :
  cover property (i_fail_valid && (i_fail_stream == STREAM_W'(GC_STREAM)));
  cp_prog_fail_cold :
  cover property (i_fail_valid && (i_fail_stream == STREAM_W'(COLD_STREAM)));
  cp_prog_fail_map :
  cover property (i_fail_valid && (i_fail_stream == STREAM_W'(MAP_STREAM)));

endmodule
