// Metadata-out arbitration
module cfl_alloc_mout
  import cfl_pkg::*;
#(
    parameter int STREAMS_USED = 4,
    parameter int SEG_ENTRIES  = 4096
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Map page writebacks
    input  logic      i_wbk_valid,
    output logic      o_wbk_ready,
    input  wbk_beat_t i_wbk,

    // Summaries
    input  logic [STREAMS_USED-1:0]                  i_summary_valid,
    output logic [STREAMS_USED-1:0]                  o_summary_ready,
    input  logic [STREAMS_USED-1:0][     BEAT_W-1:0] i_summary_data,
    input  logic [STREAMS_USED-1:0]                  i_summary_last,
    input  logic [STREAMS_USED-1:0][META_SLOT_W-1:0] i_summary_mslot,
    output logic [STREAMS_USED-1:0]                  o_summary_accepted,

    // Metadata out stream
    output logic                   o_mout_tvalid,
    input  logic                   i_mout_tready,
    output logic [     BEAT_W-1:0] o_mout_tdata,
    output logic                   o_mout_tlast,
    output logic [META_SLOT_W-1:0] o_mout_tdest,

    // Map pages sent whole, for placement
    output logic                   o_map_valid,
    input  logic                   i_map_ready,
    output logic [      SEG_W-1:0] o_map_segment,
    output logic [META_SLOT_W-1:0] o_map_mslot,
    output logic                   o_map_forced
);

  localparam int SOURCES = STREAMS_USED + 1;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam logic [SOURCE_W-1:0] WBK_SOURCE = SOURCE_W'(STREAMS_USED);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH) + 1;
  localparam int MAP_DEPTH = 8;
  localparam int MAP_PTR_W = $clog2(MAP_DEPTH) + 1;

  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic                   last;
    logic [META_SLOT_W-1:0] dest;
    logic [SOURCE_W-1:0]    source;
    logic [SEG_W-1:0]       segment;
    logic                   forced;
  } out_beat_t;

  typedef struct packed {
    logic [SEG_W-1:0]       segment;
    logic [META_SLOT_W-1:0] mslot;
    logic                   forced;
  } map_entry_t;

  // Packet arbitration
  logic lock_r;
  logic [SOURCE_W-1:0] owner_r;
  logic [SOURCE_W-1:0] turn_r;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] source_valid;
  logic [SOURCE_W-1:0] pick;
  logic pick_valid;
  logic owner_valid;
  logic [SOURCE_W-1:0] current;
  logic current_valid;
  logic take;
  out_beat_t beat;

  // Output queue
  out_beat_t out_mem_r[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_r;
  logic [OUT_PTR_W-1:0] out_rd_r;
  logic [OUT_PTR_W-1:0] out_count;
  out_beat_t out_head;
  logic out_pop;

  // Map placement queue
  map_entry_t map_mem_r[MAP_DEPTH];
  logic [MAP_PTR_W-1:0] map_wr_r;
  logic [MAP_PTR_W-1:0] map_rd_r;
  logic [MAP_PTR_W-1:0] map_count;
  logic [MAP_PTR_W-1:0] reserved_r;
  logic map_push;
  logic map_pop;
  logic wbk_start;

  // A writeback starts only with a placement entry reserved for it
  always_comb begin
    for (int s = 0; s < STREAMS_USED; s++) begin
      source_valid[s] = i_summary_valid[s];
    end
    source_valid[STREAMS_USED] = i_wbk_valid;
    request = source_valid;
    request[STREAMS_USED] = i_wbk_valid && (int'(reserved_r) < MAP_DEPTH);
  end

  always_comb begin
    logic [SOURCE_W-1:0] pick_any;
    logic [SOURCE_W-1:0] pick_after;
    logic after_valid;
    pick_any = '0;
    pick_after = '0;
    after_valid = 1'b0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (request[s]) begin
        pick_any = SOURCE_W'(s);
      end
      if (request[s] && (s >= int'(turn_r))) begin
        pick_after  = SOURCE_W'(s);
        after_valid = 1'b1;
      end
    end
    pick = after_valid ? pick_after : pick_any;
  end

  assign pick_valid = |request;

  // Select the locked source's valid
  always_comb begin
    owner_valid = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (owner_r == SOURCE_W'(s)) begin
        owner_valid = source_valid[s];
      end
    end
  end

  assign current = lock_r ? owner_r : pick;
  assign current_valid = lock_r ? owner_valid : pick_valid;
  assign take = i_active && current_valid && (int'(out_count) < OUT_DEPTH);
  assign wbk_start = take && !lock_r && (current == WBK_SOURCE);
  assign o_wbk_ready = take && (current == WBK_SOURCE);

  always_comb begin
    o_summary_ready = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      o_summary_ready[s] = take && (current == SOURCE_W'(s));
    end
  end

  // Select the beat
  always_comb begin
    beat.source = current;
    if (current == WBK_SOURCE) begin
      beat.data    = i_wbk.data;
      beat.last    = i_wbk.last;
      beat.dest    = i_wbk.mslot;
      beat.segment = i_wbk.segment;
      beat.forced  = i_wbk.forced;
    end else begin
      beat.data    = '0;
      beat.last    = 1'b0;
      beat.dest    = '0;
      beat.segment = '0;
      beat.forced  = 1'b0;
      for (int s = 0; s < STREAMS_USED; s++) begin
        if (current == SOURCE_W'(s)) begin
          beat.data = i_summary_data[s];
          beat.last = i_summary_last[s];
          beat.dest = i_summary_mslot[s];
        end
      end
    end
  end

  // Queue beats for the port
  // tlast is held low while no beat is offered, because the queue entries
  // have no reset and would leave it unknown after reset.
  assign out_count = out_wr_r - out_rd_r;
  assign out_head = out_mem_r[out_rd_r[OUT_PTR_W-2:0]];
  assign out_pop = o_mout_tvalid && i_mout_tready;
  assign o_mout_tvalid = out_count != '0;
  assign o_mout_tdata = out_head.data;
  assign o_mout_tlast = o_mout_tvalid && out_head.last;
  assign o_mout_tdest = out_head.dest;

  always_ff @(posedge i_clk) begin
    if (take) begin
      out_mem_r[out_wr_r[OUT_PTR_W-2:0]] <= beat;
    end
  end

  // A packet counts as sent once its last beat is accepted at the port
  always_comb begin
    o_summary_accepted = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      o_summary_accepted[s] = out_pop && out_head.last && (out_head.source == SOURCE_W'(s));
    end
  end

  assign map_push = out_pop && out_head.last && (out_head.source == WBK_SOURCE);
  assign map_count = map_wr_r - map_rd_r;
  assign map_pop = o_map_valid && i_map_ready;
  assign o_map_valid = map_count != '0;
  assign o_map_segment = map_mem_r[map_rd_r[MAP_PTR_W-2:0]].segment;
  assign o_map_mslot = map_mem_r[map_rd_r[MAP_PTR_W-2:0]].mslot;
  assign o_map_forced = map_mem_r[map_rd_r[MAP_PTR_W-2:0]].forced;

  always_ff @(posedge i_clk) begin
    if (map_push) begin
      map_mem_r[map_wr_r[MAP_PTR_W-2:0]] <= '{
          segment: out_head.segment,
          mslot: out_head.dest,
          forced: out_head.forced
      };
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r     <= 1'b0;
      owner_r    <= '0;
      turn_r     <= '0;
      out_wr_r   <= '0;
      out_rd_r   <= '0;
      map_wr_r   <= '0;
      map_rd_r   <= '0;
      reserved_r <= '0;
    end else begin
      if (take) begin
        lock_r  <= !beat.last;
        owner_r <= current;
        if (!lock_r) begin
          turn_r <= (current == WBK_SOURCE) ? '0 : current + 1'b1;
        end
      end
      out_wr_r   <= out_wr_r + OUT_PTR_W'(take);
      out_rd_r   <= out_rd_r + OUT_PTR_W'(out_pop);
      map_wr_r   <= map_wr_r + MAP_PTR_W'(map_push);
      map_rd_r   <= map_rd_r + MAP_PTR_W'(map_pop);
      reserved_r <= reserved_r + MAP_PTR_W'(wbk_start) - MAP_PTR_W'(map_pop);
    end
  end

`ifndef SYNTHESIS
  logic [SEG_W-1:0] packet_segment_r;
  logic [META_SLOT_W-1:0] packet_mslot_r;
  logic packet_forced_r;
  int packet_beats_r;

  always_ff @(posedge i_clk) begin
    if (o_wbk_ready && i_wbk_valid) begin
      packet_segment_r <= i_wbk.segment;
      packet_mslot_r   <= i_wbk.mslot;
      packet_forced_r  <= i_wbk.forced;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_beats_r <= '0;
    end else if (o_wbk_ready && i_wbk_valid) begin
      packet_beats_r <= i_wbk.last ? '0 : packet_beats_r + 1;
    end
  end

  // Queues
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(out_count) <= OUT_DEPTH)
  else $error("cfl_alloc_mout: output queue overflow");

  a_map_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) map_count <= reserved_r && int'(reserved_r) <= MAP_DEPTH)
  else $error("cfl_alloc_mout: map placement queue overflow");

  // Writeback packets
  a_wbk_one_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_wbk_ready && i_wbk_valid && lock_r |-> i_wbk.segment == packet_segment_r &&
      i_wbk.mslot == packet_mslot_r && i_wbk.forced == packet_forced_r)
  else $error("cfl_alloc_mout: writeback changed segment, slot or force mid-page");

  a_wbk_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_wbk_ready && i_wbk_valid |-> i_wbk.last == (packet_beats_r == SEG_ENTRIES / 4 - 1))
  else $error("cfl_alloc_mout: writeback of other than one map page");

  a_wbk_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wbk_valid |-> int'(i_wbk.mslot) < MSLOT_SUMMARY_BASE)
  else $error("cfl_alloc_mout: writeback into metadata slot %0d", i_wbk.mslot);

  // Handshakes
  a_mout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mout_tvalid && !i_mout_tready |=> o_mout_tvalid && $stable(
      o_mout_tdata
  ) && $stable(
      o_mout_tlast
  ) && $stable(
      o_mout_tdest
  ))
  else $error("cfl_alloc_mout: metadata beat changed before it was taken");

  a_map_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_map_valid && !i_map_ready |=> o_map_valid && $stable(
      o_map_segment
  ) && $stable(
      o_map_mslot
  ) && $stable(
      o_map_forced
  ))
  else $error("cfl_alloc_mout: map placement changed before it was taken");
`endif

endmodule
