// Flop FIFO
module cfl_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_head,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // Advance pointers
  always_comb begin
    rd_ptr_nxt = rd_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt  = count_r;
    if (i_pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      count_nxt  = count_nxt - 1'b1;
    end
    if (i_push) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      count_nxt  = count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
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
  assign o_count = count_r;

`ifndef SYNTHESIS
  if (DEPTH < 1) begin : g_bad_depth
    $error("cfl_fifo needs a DEPTH of at least 1");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_push |-> !o_full || i_pop)
  else $error("cfl_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) i_pop |-> !o_empty)
  else $error("cfl_fifo: pop of an empty FIFO");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) count_r <= COUNT_W'(DEPTH));

  // The head entry stays until it is popped
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !o_empty && !i_pop |=> !o_empty && $stable(
      o_head
  ));
`endif

endmodule
