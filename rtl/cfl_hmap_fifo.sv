// Host-held map flop FIFO
module cfl_hmap_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_head,
    output logic             o_empty,
    output logic             o_full
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [  DEPTH-1:0][WIDTH-1:0] data_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [COUNT_W-1:0]            count_r;

  // Advance pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Store entry
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      data_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_head  = data_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));

`ifndef SYNTHESIS
  if ((DEPTH < 2) || (DEPTH != 2 ** PTR_W)) begin : g_bad_depth
    $error("cfl_hmap_fifo needs a power-of-two DEPTH of at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("cfl_hmap_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("cfl_hmap_fifo: pop of an empty FIFO");
`endif

endmodule
