// Command splitter
module cfl_cmd_split
  import cfl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted unit commands
    input logic               i_cmd_valid,
    input logic [  TAG_W-1:0] i_cmd_tag,
    input hop_e               i_cmd_op,
    input logic [  LBA_W-1:0] i_cmd_lba,
    input logic [  LEN_W-1:0] i_cmd_len,
    input logic [HSLOT_W-1:0] i_cmd_slot,

    // Units, one per cycle
    output logic               o_unit_valid,
    input  logic               i_unit_ready,
    output logic [  TAG_W-1:0] o_unit_tag,
    output hop_e               o_unit_op,
    output logic [  LBA_W-1:0] o_unit_lba,
    output logic [HSLOT_W-1:0] o_unit_slot
);

  localparam int FILL_W = $clog2(TAGS + 1);

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    hop_e               op;
    logic [LBA_W-1:0]   lba;
    logic [LEN_W-1:0]   len;
    logic [HSLOT_W-1:0] slot;
  } entry_t;

  // Command queue
  entry_t               push_entry;
  logic                 queue_empty;
  logic                 queue_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ FILL_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 queue_pop;
  entry_t               queue_head;

  // Current command
  logic                 unit_valid_r;
  logic                 unit_valid_nxt;
  logic   [  TAG_W-1:0] unit_tag_r;
  hop_e                 unit_op_r;
  logic   [  LBA_W-1:0] unit_lba_r;
  logic   [HSLOT_W-1:0] unit_slot_r;
  logic   [  LEN_W-1:0] unit_left_r;
  logic                 unit_insert;
  logic                 unit_last;

  // Queue unit commands
  assign push_entry.tag  = i_cmd_tag;
  assign push_entry.op   = i_cmd_op;
  assign push_entry.lba  = i_cmd_lba;
  assign push_entry.len  = i_cmd_len;
  assign push_entry.slot = i_cmd_slot;

  cfl_fifo #(
      .DEPTH(TAGS),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_cmd_valid),
      .i_push_data(push_entry),
      .i_pop      (queue_pop),
      .o_head     (queue_head),
      .o_empty    (queue_empty),
      .o_full     (queue_full),
      .o_count    (queue_count)
  );

  // Split into units
  assign unit_insert = unit_valid_r && i_unit_ready;
  assign unit_last   = unit_left_r == LEN_W'(1);
  assign queue_pop   = !queue_empty && (!unit_valid_r || (unit_insert && unit_last));

  always_comb begin
    unit_valid_nxt = unit_valid_r;
    if (queue_pop) begin
      unit_valid_nxt = 1'b1;
    end else if (unit_insert && unit_last) begin
      unit_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_valid_r <= 1'b0;
    end else begin
      unit_valid_r <= unit_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      unit_tag_r  <= queue_head.tag;
      unit_op_r   <= queue_head.op;
      unit_lba_r  <= queue_head.lba;
      unit_slot_r <= queue_head.slot;
      unit_left_r <= queue_head.len;
    end else if (unit_insert) begin
      unit_lba_r  <= unit_lba_r + 1'b1;
      unit_slot_r <= unit_slot_r + 1'b1;
      unit_left_r <= unit_left_r - 1'b1;
    end
  end

  assign o_unit_valid = unit_valid_r;
  assign o_unit_tag   = unit_tag_r;
  assign o_unit_op    = unit_op_r;
  assign o_unit_lba   = unit_lba_r;
  assign o_unit_slot  = unit_slot_r;

`ifndef SYNTHESIS
  // The queue holds one command a tag, so a push never finds it full
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_cmd_valid |-> !queue_full;
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow);

  property p_unit_stable;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_unit_valid && !i_unit_ready |=> o_unit_valid && $stable(
        {o_unit_tag, o_unit_op, o_unit_lba, o_unit_slot}
    );
  endproperty
  a_unit_stable :
  assert property (p_unit_stable);
`endif

endmodule
