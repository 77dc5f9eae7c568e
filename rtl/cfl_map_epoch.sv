// Read epoch counters
module cfl_map_epoch
  import cfl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic i_join,
    input  logic i_hjoin_valid,
    input  logic i_eleave_valid,
    input  logic i_eleave_epoch,
    input  logic i_eflip_valid,
    output logic o_eflip_ready,
    output logic o_old_epoch_empty,
    output logic o_epoch
);

  // Every reader is a host read unit. One spare bit lets the overflow
  // assertion see a miscount before the counter wraps.
  localparam int EPOCHS = 2;
  localparam int READERS = 2 ** UID_W;
  localparam int COUNT_W = $clog2(READERS + 1) + 1;

  logic                           current_r;
  logic [EPOCHS-1:0][COUNT_W-1:0] count_r;
  logic [EPOCHS-1:0][COUNT_W-1:0] count_nxt;
  logic                           old_empty;
  logic                           flip;

  assign old_empty = count_r[!current_r] == '0;
  assign o_eflip_ready = i_enable && old_empty;
  assign o_old_epoch_empty = old_empty;
  assign o_epoch = current_r;
  assign flip = i_eflip_valid && o_eflip_ready;

  // Joins in the flip cycle still count against the epoch they saw
  always_comb begin
    count_nxt = count_r;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      if (current_r == 1'(epoch)) begin
        count_nxt[epoch] = count_nxt[epoch] + COUNT_W'(i_join) + COUNT_W'(i_hjoin_valid);
      end
      if (i_eleave_valid && (i_eleave_epoch == 1'(epoch))) begin
        count_nxt[epoch] = count_nxt[epoch] - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= 1'b0;
      count_r   <= '0;
    end else begin
      count_r <= count_nxt;
      if (flip) begin
        current_r <= !current_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Counters never wrap
  a_leave_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_eleave_valid |-> (count_r[i_eleave_epoch] != '0) ||
      ((i_eleave_epoch == current_r) && (i_join || i_hjoin_valid)))
  else $error("cfl_map_epoch: leave of epoch %0d with no reader", i_eleave_epoch);

  a_join_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_join || i_hjoin_valid) |-> int'(count_r[current_r]) < (2 ** COUNT_W) - 2)
  else $error("cfl_map_epoch: epoch %0d counter full", current_r);
`endif

endmodule
