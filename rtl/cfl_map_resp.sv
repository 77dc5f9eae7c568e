// Map responses behind dirty-bit sets
module cfl_map_resp
  import cfl_pkg::*;
  import cfl_map_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_push,
    input  queued_rsp_t             i_entry,
    output logic                    o_room,
    output logic                    o_dirty_valid,
    input  logic                    i_dirty_ready,
    output logic        [LBA_W-1:0] o_dirty_lba,
    input  logic                    i_lookup_valid,
    input  mrsp_t                   i_lookup,
    output logic                    o_ursp_valid,
    output mrsp_t                   o_ursp,
    output logic                    o_gcas_rsp_valid,
    output cas_rsp_t                o_gcas_rsp,
    output logic                    o_urgent
);

  localparam int DEPTH = 8;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int POINTER_W = INDEX_W + 1;

  queued_rsp_t [    DEPTH-1:0] entry_r;
  logic        [POINTER_W-1:0] write_r;
  logic        [POINTER_W-1:0] dirty_r;
  logic        [POINTER_W-1:0] read_r;
  logic        [POINTER_W-1:0] count;

  logic        [  INDEX_W-1:0] dirty_index;
  logic        [  INDEX_W-1:0] read_index;
  logic                        dirty_pending;
  logic                        dirty_advance;
  logic                        read_pending;
  logic                        pop;

  logic                        ursp_valid_r;
  mrsp_t                       ursp_r;
  logic                        gcas_valid_r;
  cas_rsp_t                    gcas_r;
  logic                        urgent_r;

  assign count  = write_r - read_r;
  assign o_room = count < POINTER_W'(DEPTH);

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_r[INDEX_W-1:0]] <= i_entry;
    end
  end

  // Send each entry's dirty-bit set in order. Failed GC CASes skip it.
  assign dirty_index = dirty_r[INDEX_W-1:0];
  assign dirty_pending = dirty_r != write_r;
  assign o_dirty_valid = dirty_pending && entry_r[dirty_index].need_dirty;
  assign o_dirty_lba = entry_r[dirty_index].lba;
  assign dirty_advance = dirty_pending && (!entry_r[dirty_index].need_dirty || i_dirty_ready);

  // Answer entries whose set has been taken. A unit response waits for a
  // cycle in which stage C sends no lookup response.
  assign read_index = read_r[INDEX_W-1:0];
  assign read_pending = read_r != dirty_r;
  assign pop = read_pending && (entry_r[read_index].gc || !i_lookup_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      dirty_r <= '0;
      read_r  <= '0;
    end else begin
      if (i_push) begin
        write_r <= write_r + POINTER_W'(1);
      end
      if (dirty_advance) begin
        dirty_r <= dirty_r + POINTER_W'(1);
      end
      if (pop) begin
        read_r <= read_r + POINTER_W'(1);
      end
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ursp_valid_r <= 1'b0;
      gcas_valid_r <= 1'b0;
      urgent_r     <= 1'b0;
    end else begin
      ursp_valid_r <= i_lookup_valid || (pop && !entry_r[read_index].gc);
      gcas_valid_r <= pop && entry_r[read_index].gc;
      urgent_r     <= read_pending && !entry_r[read_index].gc && i_lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      ursp_r <= i_lookup;
    end else if (pop) begin
      ursp_r.uid    <= entry_r[read_index].id[UID_W-1:0];
      ursp_r.entry  <= entry_r[read_index].entry;
      ursp_r.joined <= 1'b0;
      ursp_r.epoch  <= entry_r[read_index].epoch;
    end
    if (pop && entry_r[read_index].gc) begin
      gcas_r.id <= entry_r[read_index].id;
      gcas_r.ok <= entry_r[read_index].ok;
    end
  end

  assign o_ursp_valid     = ursp_valid_r;
  assign o_ursp           = ursp_r;
  assign o_gcas_rsp_valid = gcas_valid_r;
  assign o_gcas_rsp       = gcas_r;
  assign o_urgent         = urgent_r;

`ifndef SYNTHESIS
  // The queue never overflows
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) i_push |-> o_room)
  else $error("cfl_map_resp: response queue overflow");

  // Pointers keep their order
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (write_r - dirty_r) <= POINTER_W'(DEPTH) && (dirty_r - read_r) <= (write_r - read_r))
  else $error("cfl_map_resp: response queue pointers out of order");

  // A queued unit response never meets a lookup response
  a_ursp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(i_lookup_valid && pop && !entry_r[read_index].gc))
  else $error("cfl_map_resp: two unit responses in one cycle");

  // The dirty-bit set holds until taken
  a_dirty_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_dirty_valid && !i_dirty_ready |=> o_dirty_valid && $stable(
      o_dirty_lba
  ))
  else $error("cfl_map_resp: dirty-bit set changed before it was taken");
`endif

endmodule
