// Operation ID free list
module cfl_fsch_idfree #(
    parameter int COUNT = 16,
    parameter int WIDTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_alloc,
    output logic [WIDTH-1:0] o_id,
    output logic             o_any,
    input  logic             i_free,
    input  logic [WIDTH-1:0] i_free_id
);

  localparam int PTR_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam int COUNT_W = $clog2(COUNT + 1);

  logic [COUNT-1:0][WIDTH-1:0] list_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  // Rotate through every ID so that a stray completion is likely to find its ID free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < COUNT; index++) begin
        list_r[index] <= WIDTH'(index);
      end
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= COUNT_W'(COUNT);
    end else begin
      if (i_free) begin
        list_r[wr_ptr_r] <= i_free_id;
        wr_ptr_r <= (wr_ptr_r == PTR_W'(COUNT - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_alloc) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(COUNT - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_free) - COUNT_W'(i_alloc);
    end
  end

  assign o_id  = list_r[rd_ptr_r];
  assign o_any = (count_r != '0);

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

  a_alloc_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) i_alloc |-> o_any);
  a_free_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_free |-> count_r < COUNT_W'(COUNT));
  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_free |-> int'(i_free_id) < COUNT);
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_free |-> !free_set_r[i_free_id]);
  a_alloc_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc |-> free_set_r[o_id]);
  a_any_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_any == (free_set_r != '0));
`endif

endmodule
