// Retire report queue
module cfl_gc_retireq
  import cfl_pkg::*;
#(
    parameter int SUPERBLOCKS = 1024,
    localparam int SB_AW = $clog2(SUPERBLOCKS),
    localparam int OFFSET_W = PPA_W - SB_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Report from the allocator
    input logic                                  i_push,
    input logic [       SB_AW-1:0]               i_push_sb,
    input logic [    OFFSET_W-1:0]               i_push_end,
    input logic [RETIRE_FAILS-1:0]               i_push_fail_valid,
    input logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] i_push_fail_group,

    // Oldest report
    output logic                                  o_head_valid,
    output logic [       SB_AW-1:0]               o_head_sb,
    output logic [    OFFSET_W-1:0]               o_head_end,
    output logic [RETIRE_FAILS-1:0]               o_head_fail_valid,
    output logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] o_head_fail_group,
    input  logic                                  i_pop,
    output logic                                  o_waiting
);

  localparam int FAILS_W = RETIRE_FAILS * (1 + DGROUP_W);
  localparam int WORD_W = SB_AW + OFFSET_W + FAILS_W;
  localparam int COUNT_W = SB_AW + 1;

  typedef struct packed {
    logic [SB_AW-1:0]                      sb;
    logic [OFFSET_W-1:0]                   end_offset;
    logic [RETIRE_FAILS-1:0]               fail_valid;
    logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] fail_group;
  } report_t;

  logic [SB_AW-1:0] write_position_r;
  logic [SB_AW-1:0] read_position_r;
  logic [COUNT_W-1:0] stored_r;
  logic fetch;
  logic fetch_r;
  logic head_valid_r;
  report_t push_word;
  report_t fetched;
  report_t head_r;

  // Fetch the next report once the head is free
  assign fetch = (stored_r != '0) && !head_valid_r && !fetch_r;

  assign push_word = '{
          sb: i_push_sb,
          end_offset: i_push_end,
          fail_valid: i_push_fail_valid,
          fail_group: i_push_fail_group
      };

  cfl_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (fetch),
      .i_raddr(read_position_r),
      .o_rdata(fetched),
      .i_we   (i_push),
      .i_waddr(write_position_r),
      .i_wdata(push_word)
  );

  always_ff @(posedge i_clk) begin
    if (fetch_r) begin
      head_r <= fetched;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_position_r <= '0;
      read_position_r  <= '0;
      stored_r         <= '0;
      fetch_r          <= 1'b0;
      head_valid_r     <= 1'b0;
    end else begin
      if (i_push) begin
        write_position_r <= write_position_r + 1'b1;
      end
      if (fetch) begin
        read_position_r <= read_position_r + 1'b1;
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(fetch);
      fetch_r  <= fetch;
      if (fetch_r) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head_sb = head_r.sb;
  assign o_head_end = head_r.end_offset;
  assign o_head_fail_valid = head_r.fail_valid;
  assign o_head_fail_group = head_r.fail_group;
  assign o_waiting = (stored_r != '0) || fetch_r;

`ifndef SYNTHESIS
  // Each superblock is reported at most once before its release, so a queue
  // of one entry per superblock never overflows
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_push |-> 32'(stored_r) + 32'(head_valid_r) + 32'(fetch_r) < SUPERBLOCKS)
  else $error("cfl_gc_retireq: retire queue overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_pop |-> head_valid_r && !fetch_r)
  else $error("cfl_gc_retireq: pop of an empty queue");

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_push |-> !$isunknown(
      {i_push_sb, i_push_end, i_push_fail_valid}
  ))
  else $error("cfl_gc_retireq: retire report with unknown fields");
`endif

endmodule
