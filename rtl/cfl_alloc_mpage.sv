// Map page placement and completion
module cfl_alloc_mpage
  import cfl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Map pages streamed out for writeback
    input  logic                   i_new_valid,
    output logic                   o_new_ready,
    input  logic [      SEG_W-1:0] i_new_segment,
    input  logic [META_SLOT_W-1:0] i_new_mslot,
    input  logic                   i_new_forced,

    // Map pages of failed programs
    input logic                   i_redo_valid,
    input logic [META_SLOT_W-1:0] i_redo_mslot,
    input logic                   i_redo_last,

    // Map pages to the map stream
    output logic                   o_map_valid,
    input  logic                   i_map_ready,
    output logic [      SEG_W-1:0] o_map_segment,
    output logic [META_SLOT_W-1:0] o_map_mslot,
    output logic                   o_map_pad,
    output logic                   o_map_forced,

    // Placed and programmed
    input  logic                         i_place_valid,
    input  logic       [      SEG_W-1:0] i_place_segment,
    input  logic       [META_SLOT_W-1:0] i_place_mslot,
    input  logic                         i_place_forced,
    input  ppa_t                         i_place_ppa,
    input  logic                         i_done_valid,
    input  logic       [META_SLOT_W-1:0] i_done_mslot,
    input  ppa_t                         i_done_ppa,
    output logic                         o_wbk_place_valid,
    output wbk_place_t                   o_wbk_place,
    output logic                         o_wbk_done_valid,
    output wbk_done_t                    o_wbk_done
);

  localparam int MSLOTS = 2 ** META_SLOT_W;
  localparam int REDO_DEPTH = 8;
  localparam int REDO_PTR_W = $clog2(REDO_DEPTH) + 1;

  typedef struct packed {
    logic [SEG_W-1:0]       segment;
    logic [META_SLOT_W-1:0] mslot;
    logic                   forced;
    logic                   last;
  } redo_entry_t;

  logic [SEG_W-1:0] mslot_segment_r[MSLOTS];
  logic [MSLOTS-1:0] mslot_forced_r;
  redo_entry_t redo_r[REDO_DEPTH];
  logic [REDO_PTR_W-1:0] redo_wr_r;
  logic [REDO_PTR_W-1:0] redo_rd_r;
  logic redo_waiting;
  redo_entry_t redo_head;
  logic done_valid_r;
  wbk_done_t done_r;

  // Place a page of a failed program again from its slot, ahead of new pages.
  // The last page of a failed group pads its die group, because the pad
  // requests that waited on it went to the failed superblock.
  assign redo_waiting = redo_rd_r != redo_wr_r;
  assign redo_head = redo_r[redo_rd_r[REDO_PTR_W-2:0]];
  assign o_map_valid = redo_waiting || i_new_valid;
  assign o_map_segment = redo_waiting ? redo_head.segment : i_new_segment;
  assign o_map_mslot = redo_waiting ? redo_head.mslot : i_new_mslot;
  assign o_map_pad = redo_waiting && redo_head.last;
  assign o_map_forced = redo_waiting ? redo_head.forced : i_new_forced;
  assign o_new_ready = i_map_ready && !redo_waiting;

  always_ff @(posedge i_clk) begin
    if (i_redo_valid) begin
      redo_r[redo_wr_r[REDO_PTR_W-2:0]] <= '{
          segment: mslot_segment_r[i_redo_mslot],
          mslot: i_redo_mslot,
          forced: mslot_forced_r[i_redo_mslot],
          last: i_redo_last
      };
    end
  end

  // Remember the segment of each writeback slot, and whether GC forced it,
  // until its program is done
  always_ff @(posedge i_clk) begin
    if (i_place_valid) begin
      mslot_segment_r[i_place_mslot] <= i_place_segment;
      mslot_forced_r[i_place_mslot]  <= i_place_forced;
    end
  end

  // A page placed again is reported again, and the map keeps the latest placement
  assign o_wbk_place_valid = i_place_valid;
  assign o_wbk_place = '{segment: i_place_segment, ppa: i_place_ppa};

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      done_r <= '{segment: mslot_segment_r[i_done_mslot], ppa: i_done_ppa, fail: 1'b0};
    end
  end

  assign o_wbk_done_valid = done_valid_r;
  assign o_wbk_done = done_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      redo_wr_r    <= '0;
      redo_rd_r    <= '0;
      done_valid_r <= 1'b0;
    end else begin
      redo_wr_r    <= redo_wr_r + REDO_PTR_W'(i_redo_valid);
      redo_rd_r    <= redo_rd_r + REDO_PTR_W'(i_map_ready && redo_waiting);
      done_valid_r <= i_done_valid;
    end
  end

`ifndef SYNTHESIS
  logic [REDO_PTR_W-1:0] redo_count;

  assign redo_count = redo_wr_r - redo_rd_r;

  a_redo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(redo_count) <= REDO_DEPTH)
  else $error("cfl_alloc_mpage: queue of map pages to place again overflows");

  a_redo_writeback_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_redo_valid |-> int'(i_redo_mslot) >= MSLOT_WBT_BASE &&
      int'(i_redo_mslot) < MSLOT_SUMMARY_BASE)
  else $error("cfl_alloc_mpage: map page in metadata slot %0d placed again", i_redo_mslot);

  a_map_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_map_valid && !i_map_ready && !redo_waiting |=> o_map_valid && (redo_waiting || $stable(
      o_map_segment
  )))
  else $error("cfl_alloc_mpage: map page changed before it was placed");
`endif

endmodule
