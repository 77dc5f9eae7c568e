// Cover points of the host ports
module cfl_cover_host
  import cfl_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_cmd_valid,
    input logic             i_cmd_ready,
    input logic [TAG_W-1:0] i_cmd_tag,
    input logic             i_rsp_valid,
    input logic             i_rsp_ready,
    input logic [TAG_W-1:0] i_rsp_tag
);

  logic [TAGS-1:0] busy_r;
  logic            cmd_take;
  logic            rsp_take;

  assign cmd_take = i_cmd_valid && i_cmd_ready;
  assign rsp_take = i_rsp_valid && i_rsp_ready;

  // Follow the tags in flight from the ports. A command taken in the cycle
  // that answers its own tag is not counted, so the count never runs ahead
  // of the block's own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (rsp_take) begin
        busy_r[i_rsp_tag] <= 1'b0;
      end
      if (cmd_take && !(rsp_take && (i_rsp_tag == i_cmd_tag))) begin
        busy_r[i_cmd_tag] <= 1'b1;
      end
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )); cp_tags_all_busy :
  cover property (&busy_r);

endmodule
