// Map writeback table and stream-out
module cfl_map_wbt
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096,
    localparam int WORDS = SEG_ENTRIES / LANES,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic       [      SEG_W-1:0]            i_seg,
    output logic                                    o_hit,
    output logic       [      WBT_W-1:0]            o_hit_index,
    output logic                                    o_free_valid,
    input  logic                                    i_alloc_valid,
    input  logic       [      SEG_W-1:0]            i_alloc_seg,
    input  logic       [     SLOT_W-1:0]            i_alloc_slot,
    input  logic       [     MSHR_W-1:0]            i_alloc_mshr,
    input  logic                                    i_alloc_copy,
    output logic       [CACHE_SLOTS-1:0]            o_pin,
    output logic       [        WBT_W:0]            o_copy_count,
    input  logic                                    i_force_pad,
    input  logic                                    i_force_drop,
    input  logic                                    i_d_write,
    input  logic       [     SLOT_W-1:0]            i_d_slot,
    output logic                                    o_st_want,
    output logic                                    o_st_read,
    output logic       [     SLOT_W-1:0]            o_st_slot,
    output logic       [     WORD_W-1:0]            o_st_word,
    input  logic       [     BANK_W-1:0]            i_st_rdata,
    output logic                                    o_wbk_valid,
    input  logic                                    i_wbk_ready,
    output wbk_beat_t                               o_wbk,
    output logic                                    o_evict_done_valid,
    output logic       [     MSHR_W-1:0]            o_evict_done_mshr,
    output logic                                    o_evt_map_writeback,
    input  logic                                    i_wbk_place_valid,
    input  wbk_place_t                              i_wbk_place,
    input  logic                                    i_wbk_done_valid,
    input  wbk_done_t                               i_wbk_done,
    input  logic                                    i_full_wait,
    input  logic       [WBT_ENTRIES-1:0]            i_read_hold,
    output logic       [WBT_ENTRIES-1:0]            o_placed,
    output logic       [WBT_ENTRIES-1:0]            o_freed,
    output logic                                    o_padp_valid,
    input  logic                                    i_padp_ready,
    output ppa_t                                    o_padp,
    output logic       [WBT_ENTRIES-1:0]            o_done_pending,
    output logic       [WBT_ENTRIES-1:0][SEG_W-1:0] o_done_seg,
    output ppa_t       [WBT_ENTRIES-1:0]            o_done_ppa,
    input  logic                                    i_release_valid,
    input  logic       [      WBT_W-1:0]            i_release_index
);

  localparam int ENTRIES = WBT_ENTRIES;
  localparam int BEATS = 2 * WORDS;
  localparam int BEAT_CNT_W = $clog2(BEATS);
  localparam int QUEUE_W = WBT_W + 1;
  localparam int BUFFER_WORDS = 2;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_WORDS + 1);

  wbt_state_e [       ENTRIES-1:0]             state_r;
  logic       [       ENTRIES-1:0][ SEG_W-1:0] seg_r;
  logic       [       ENTRIES-1:0][SLOT_W-1:0] slot_r;
  logic       [       ENTRIES-1:0][MSHR_W-1:0] mshr_r;
  logic       [       ENTRIES-1:0]             copy_r;
  logic       [       ENTRIES-1:0]             forced_r;
  logic       [       ENTRIES-1:0]             placed_r;
  logic       [       ENTRIES-1:0]             padded_r;
  ppa_t       [       ENTRIES-1:0]             ppa_r;

  // Entries waiting to be streamed, in allocation order
  logic       [       ENTRIES-1:0][ WBT_W-1:0] queue_r;
  logic       [         WBT_W-1:0]             queue_head_r;
  logic       [         WBT_W-1:0]             queue_tail_r;
  logic       [       QUEUE_W-1:0]             queue_count_r;

  // Stream engine with a two-word buffer
  logic                                        active_r;
  logic       [         WBT_W-1:0]             entry_r;
  logic       [          WORD_W:0]             read_word_r;
  logic                                        read_r;
  logic       [  BUFFER_WORDS-1:0][BANK_W-1:0] buffer_r;
  logic                                        buffer_head_r;
  logic                                        buffer_tail_r;
  logic       [BUFFER_COUNT_W-1:0]             buffer_count_r;
  logic                                        half_r;
  logic       [    BEAT_CNT_W-1:0]             beat_r;

  logic       [       ENTRIES-1:0]             free;
  logic       [       ENTRIES-1:0]             hit_vector;
  logic       [       ENTRIES-1:0]             place_vector;
  logic       [       ENTRIES-1:0]             done_vector;
  logic       [       ENTRIES-1:0]             free_vector;
  logic       [         WBT_W-1:0]             free_index;
  logic       [         WBT_W-1:0]             done_index;
  logic                                        start;
  logic                                        beat_fire;
  logic                                        last_beat;
  logic                                        stream_end;
  logic                                        place_valid;
  logic       [         WBT_W-1:0]             place_index;
  logic       [       ENTRIES-1:0]             copy_live;
  logic       [           WBT_W:0]             copy_count;

  // Pad requests
  logic                                        stream_idle;
  logic       [       ENTRIES-1:0]             pad_need;
  logic       [       ENTRIES-1:0]             pad_vector;
  logic       [         WBT_W-1:0]             pad_index;
  logic                                        pad_load;
  logic                                        padp_valid_r;
  ppa_t                                        padp_r;

  function automatic logic [WBT_W-1:0] encode(input logic [ENTRIES-1:0] onehot);
    logic [WBT_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (onehot[entry]) begin
        index = index | WBT_W'(entry);
      end
    end
    return index;
  endfunction

  // Compare segments with the live entries
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free[entry]         = state_r[entry] == WBT_FREE;
      hit_vector[entry]   = !free[entry] && (seg_r[entry] == i_seg);
      place_vector[entry] = !free[entry] && (seg_r[entry] == i_wbk_place.segment);
      done_vector[entry]  = !free[entry] && (seg_r[entry] == i_wbk_done.segment);
    end
  end

  assign free_vector = free & ~(free - ENTRIES'(1));
  assign free_index = encode(free_vector);
  assign done_index = encode(done_vector);

  assign o_hit = |hit_vector;
  assign o_hit_index = encode(hit_vector);
  assign o_free_valid = |free;
  assign place_valid = i_wbk_place_valid && (|place_vector);
  assign place_index = encode(place_vector);
  assign o_done_seg = seg_r;

  // The latest placement is the page's PPA, because a page whose program
  // failed is placed again
  assign o_done_ppa = ppa_r;

  // Keep the slots of forced copies in flight out of replacement, and bound
  // their number so that a victim always remains
  always_comb begin
    o_pin = '0;
    copy_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      copy_live[entry] = !free[entry] && copy_r[entry];
      if (copy_live[entry]) begin
        o_pin[slot_r[entry]] = 1'b1;
      end
      copy_count = copy_count + (WBT_W + 1)'(copy_live[entry]);
    end
  end

  assign o_copy_count = copy_count;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_done_pending[entry] = state_r[entry] == WBT_DONE;
    end
  end

  // Free an entry after its directory update, or once its last slot read
  // has completed
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_freed[entry] = ((state_r[entry] == WBT_HELD) && !i_read_hold[entry]) ||
          (i_release_valid && (i_release_index == WBT_W'(entry)) && !i_read_hold[entry]);
    end
  end

  assign o_placed = placed_r;

  // Table entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {ENTRIES{WBT_FREE}};
      copy_r   <= '0;
      forced_r <= '0;
      placed_r <= '0;
      padded_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        state_r[free_index]  <= WBT_STREAM;
        copy_r[free_index]   <= i_alloc_copy;
        forced_r[free_index] <= i_alloc_copy;
        placed_r[free_index] <= 1'b0;
        padded_r[free_index] <= 1'b0;
      end
      if (pad_load) begin
        padded_r[pad_index] <= 1'b1;
      end
      if (i_force_drop) begin
        forced_r[o_hit_index] <= 1'b1;
      end
      if (stream_end) begin
        state_r[entry_r] <= WBT_OUT;
      end

      // A new placement needs a pad of its own die group
      if (place_valid) begin
        placed_r[place_index] <= 1'b1;
        padded_r[place_index] <= 1'b0;
      end
      if (i_wbk_done_valid) begin
        state_r[done_index] <= WBT_DONE;
      end
      if (i_release_valid) begin
        state_r[i_release_index] <= i_read_hold[i_release_index] ? WBT_HELD : WBT_FREE;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if ((state_r[entry] == WBT_HELD) && !i_read_hold[entry]) begin
          state_r[entry] <= WBT_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      seg_r[free_index]  <= i_alloc_seg;
      slot_r[free_index] <= i_alloc_slot;
      mshr_r[free_index] <= i_alloc_mshr;
    end
    if (place_valid) begin
      ppa_r[place_index] <= i_wbk_place.ppa;
    end
  end

  // Pad each placed writeback once while a miss waits for a free entry and
  // no page is left to stream. A page still to stream goes into the same die
  // group, and padding ahead of it would give every page a die group of its
  // own. Misses to a segment under writeback read its slot. The victim of GC
  // waits on forced copies and on writebacks that a force found in flight,
  // padded once no force is pending so that a run of forces shares die groups.
  assign stream_idle = !active_r && (queue_count_r == '0);

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      pad_need[entry] = placed_r[entry] && !padded_r[entry] &&
          ((state_r[entry] == WBT_STREAM) || (state_r[entry] == WBT_OUT)) &&
          ((i_full_wait && stream_idle) || (forced_r[entry] && i_force_pad));
    end
  end

  assign pad_vector = pad_need & ~(pad_need - ENTRIES'(1));
  assign pad_index  = encode(pad_vector);
  assign pad_load   = (!padp_valid_r || i_padp_ready) && (|pad_need);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      padp_valid_r <= 1'b0;
      padp_r       <= '0;
    end else begin
      if (pad_load) begin
        padp_valid_r <= 1'b1;
        padp_r       <= ppa_r[pad_index];
      end else if (i_padp_ready) begin
        padp_valid_r <= 1'b0;
      end
    end
  end

  assign o_padp_valid = padp_valid_r;
  assign o_padp = padp_r;

  // Stream queue
  assign start = !active_r && (queue_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        queue_tail_r <= queue_tail_r + WBT_W'(1);
      end
      if (start) begin
        queue_head_r <= queue_head_r + WBT_W'(1);
      end
      queue_count_r <= queue_count_r + QUEUE_W'(i_alloc_valid) - QUEUE_W'(start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      queue_r[queue_tail_r] <= free_index;
    end
  end

  // Read bank words while the buffer has room for them. A forced copy reads
  // a slot that the pipeline still uses, so stage D's write goes first and
  // stage B waits for the copy's read.
  assign o_st_want = active_r && (read_word_r < (WORD_W + 1)'(WORDS)) &&
      (int'(buffer_count_r) + int'(read_r) < BUFFER_WORDS);
  assign o_st_read = o_st_want && !(i_d_write && (i_d_slot == o_st_slot));
  assign o_st_slot = slot_r[entry_r];
  assign o_st_word = read_word_r[WORD_W-1:0];

  // Two beats per word, low half first
  assign o_wbk_valid = active_r && (buffer_count_r != '0);
  assign o_wbk.data = half_r ? buffer_r[buffer_head_r][BANK_W-1:BEAT_W] :
      buffer_r[buffer_head_r][BEAT_W-1:0];
  assign last_beat = beat_r == BEAT_CNT_W'(BEATS - 1);
  assign o_wbk.last = last_beat;
  assign o_wbk.forced = copy_r[entry_r];
  assign o_wbk.segment = seg_r[entry_r];
  assign o_wbk.mslot = META_SLOT_W'(MSLOT_WBT_BASE) + META_SLOT_W'(entry_r);

  assign beat_fire = o_wbk_valid && i_wbk_ready;
  assign stream_end = beat_fire && last_beat;
  assign o_evict_done_valid = stream_end && !copy_r[entry_r];
  assign o_evict_done_mshr = mshr_r[entry_r];
  assign o_evt_map_writeback = start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      entry_r        <= '0;
      read_word_r    <= '0;
      read_r         <= 1'b0;
      buffer_head_r  <= 1'b0;
      buffer_tail_r  <= 1'b0;
      buffer_count_r <= '0;
      half_r         <= 1'b0;
      beat_r         <= '0;
    end else begin
      if (start) begin
        active_r    <= 1'b1;
        entry_r     <= queue_r[queue_head_r];
        read_word_r <= '0;
        half_r      <= 1'b0;
        beat_r      <= '0;
      end else if (stream_end) begin
        active_r <= 1'b0;
      end

      read_r <= o_st_read;
      if (o_st_read) begin
        read_word_r <= read_word_r + (WORD_W + 1)'(1);
      end

      if (read_r) begin
        buffer_tail_r <= !buffer_tail_r;
      end
      if (beat_fire) begin
        half_r <= !half_r;
        beat_r <= beat_r + BEAT_CNT_W'(1);
        if (half_r) begin
          buffer_head_r <= !buffer_head_r;
        end
      end
      buffer_count_r <= buffer_count_r + BUFFER_COUNT_W'(read_r) -
          BUFFER_COUNT_W'(beat_fire && half_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      buffer_r[buffer_tail_r] <= i_st_rdata;
    end
  end

`ifndef SYNTHESIS
  // Allocation needs a free entry, and one segment has one writeback at most
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc_valid |-> o_free_valid)
  else $error("cfl_map_wbt: allocation with the table full");

  logic [ENTRIES-1:0] alloc_match;
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      alloc_match[entry] = !free[entry] && (seg_r[entry] == i_alloc_seg);
    end
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc_valid |-> alloc_match == '0)
  else $error("cfl_map_wbt: second writeback of segment %0d", i_alloc_seg);

  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      hit_vector
  ))
  else $error("cfl_map_wbt: segment %0d in two entries", i_seg);

  // Placements name a live entry and may repeat. Completions follow the
  // stream and the latest placement, and never report a failure, because a
  // failed page is placed again by the allocator.
  a_place_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wbk_place_valid |-> $onehot(
      place_vector
  ) && state_r[place_index] != WBT_DONE)
  else $error("cfl_map_wbt: placement of segment %0d without one writeback", i_wbk_place.segment);

  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wbk_done_valid |-> $onehot(
      done_vector
  ) && state_r[done_index] == WBT_OUT && placed_r[done_index])
  else
    $error(
        "cfl_map_wbt: completion of segment %0d without a streamed writeback", i_wbk_done.segment
    );

  a_done_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wbk_done_valid &&
      !(place_valid && place_index == done_index) |-> i_wbk_done.ppa == ppa_r[done_index])
  else
    $error(
        "cfl_map_wbt: completion of segment %0d at %0h, placed last at %0h",
        i_wbk_done.segment,
        i_wbk_done.ppa,
        ppa_r[done_index]
    );

  a_done_no_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_wbk_done_valid |-> !i_wbk_done.fail)
  else $error("cfl_map_wbt: failed writeback of segment %0d", i_wbk_done.segment);

  // Forced copies stay within their limit
  a_copy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) copy_count <= (WBT_W + 1)'(FORCED_COPIES))
  else $error("cfl_map_wbt: %0d forced copies in flight", copy_count);

  // A slot read holds a live entry until it completes
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_hold
    a_hold_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_read_hold[entry] |-> state_r[entry] != WBT_FREE)
    else $error("cfl_map_wbt: slot read of free entry %0d", entry);
  end

  // A dropped force names the entry of its own segment
  a_force_drop_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_force_drop |-> o_hit)
  else $error("cfl_map_wbt: force dropped without a writeback of its segment");

  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_valid |-> state_r[i_release_index] == WBT_DONE)
  else $error("cfl_map_wbt: release of entry %0d before its completion", i_release_index);

  // Queue and buffer bounds
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_alloc_valid |-> queue_count_r < QUEUE_W'(ENTRIES))
  else $error("cfl_map_wbt: stream queue overflow");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(buffer_count_r) <= BUFFER_WORDS)
  else $error("cfl_map_wbt: stream buffer overflow");

  // Pad requests hold until taken
  a_padp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_padp_valid && !i_padp_ready |=> o_padp_valid && $stable(
      o_padp
  ))
  else $error("cfl_map_wbt: pad request changed before it was taken");

  // Beats hold until taken
  a_wbk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_wbk_valid && !i_wbk_ready |=> o_wbk_valid && $stable(
      o_wbk
  ))
  else $error("cfl_map_wbt: writeback beat changed before it was taken");
`endif

endmodule
