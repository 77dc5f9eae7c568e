// Collector ID free list
module cfl_gc_freelist #(
    parameter  int COUNT = 256,
    localparam int ID_W  = $clog2(COUNT)
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_alloc,
    output logic [ID_W-1:0] o_id,
    output logic            o_any,
    output logic            o_all,
    input  logic            i_free,
    input  logic [ID_W-1:0] i_free_id
);

  localparam int COUNT_W = $clog2(COUNT + 1);

  logic [COUNT-1:0][ID_W-1:0] list_r;
  logic [ID_W-1:0] rd_ptr_r;
  logic [ID_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  // Fill with every ID at reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < COUNT; index++) begin
        list_r[index] <= ID_W'(index);
      end
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= COUNT_W'(COUNT);
    end else begin
      if (i_free) begin
        list_r[wr_ptr_r] <= i_free_id;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_alloc) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_free) - COUNT_W'(i_alloc);
    end
  end

  assign o_id  = list_r[rd_ptr_r];
  assign o_any = (count_r != '0);
  assign o_all = (count_r == COUNT_W'(COUNT));

`ifndef SYNTHESIS
  // Shadow the set of free IDs
  logic [COUNT-1:0] free_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_set_r <= '1;
    end else begin
      if (i_alloc) begin
        free_set_r[o_id] <= 1'b0;
      end
      if (i_free) begin
        free_set_r[i_free_id] <= 1'b1;
      end
    end
  end

  if (COUNT != 2 ** ID_W) begin : g_bad_count
    $error("cfl_gc_freelist needs a power-of-two COUNT");
  end

  a_alloc_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) i_alloc |-> o_any)
  else $error("cfl_gc_freelist: allocation from an empty list");

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_free |-> !free_set_r[i_free_id])
  else $error("cfl_gc_freelist: ID %0d freed twice", i_free_id);

  a_alloc_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc |-> free_set_r[o_id])
  else $error("cfl_gc_freelist: ID %0d handed out while in use", o_id);

  a_all_means_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_all |-> (&free_set_r))
  else $error("cfl_gc_freelist: count says all free while an ID is in use");
`endif

endmodule
