// Map stage A and MSHR table
module cfl_map_mshr
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flash_live,
    input  logic                                     i_a_valid,
    input  mapreq_t                                  i_a_req,
    output logic                                     o_a_take,
    output logic       [      SEG_W-1:0]             o_a_seg,
    output logic                                     o_push_valid,
    output logic       [     MSHR_W-1:0]             o_push_mshr,
    output logic                                     o_push_new,
    input  logic                                     i_can_push,
    output logic                                     o_start_valid,
    output logic       [     MSHR_W-1:0]             o_start_mshr,
    input  logic                                     i_replay_busy,
    input  logic                                     i_replay_valid,
    input  mapreq_t                                  i_replay_req,
    input  logic                                     i_replay_last,
    input  logic       [     MSHR_W-1:0]             i_replay_mshr,
    output logic                                     o_replay_pop,
    input  logic                                     i_b_ready,
    output logic                                     o_b_load,
    output mapreq_t                                  o_b_req,
    output logic       [     SLOT_W-1:0]             o_b_slot,
    input  logic                                     i_hit,
    input  logic       [     SLOT_W-1:0]             i_hit_slot,
    output logic                                     o_touch_valid,
    output logic       [     SLOT_W-1:0]             o_touch_slot,
    output logic                                     o_claim_valid,
    output logic       [     SLOT_W-1:0]             o_claim_slot,
    output logic       [      SEG_W-1:0]             o_claim_seg,
    output logic                                     o_claim_refill,
    output logic       [      WBT_W-1:0]             o_claim_wbt,
    output logic                                     o_release_valid,
    output logic       [     SLOT_W-1:0]             o_release_slot,
    output logic                                     o_release_dirty,
    input  logic                                     i_victim_valid,
    input  logic       [     SLOT_W-1:0]             i_victim_slot,
    input  logic                                     i_victim_occupied,
    input  logic                                     i_victim_dirty,
    input  logic       [      SEG_W-1:0]             i_victim_seg,
    input  logic                                     i_wbt_hit,
    input  logic       [      WBT_W-1:0]             i_wbt_hit_index,
    input  logic                                     i_wbt_free_valid,
    input  logic       [WBT_ENTRIES-1:0]             i_wbt_placed,
    input  logic       [WBT_ENTRIES-1:0]             i_wbt_freed,
    output logic       [WBT_ENTRIES-1:0]             o_wbt_read_hold,
    output logic                                     o_wbt_alloc_valid,
    output logic       [      SEG_W-1:0]             o_wbt_alloc_seg,
    output logic       [     SLOT_W-1:0]             o_wbt_alloc_slot,
    output logic       [     MSHR_W-1:0]             o_wbt_alloc_mshr,
    output logic                                     o_wbt_alloc_copy,
    output logic                                     o_clean_valid,
    output logic       [     SLOT_W-1:0]             o_clean_slot,
    output logic                                     o_force_done,
    output logic                                     o_force_drop,
    input  logic                                     i_evict_done_valid,
    input  logic       [     MSHR_W-1:0]             i_evict_done_mshr,
    output logic                                     o_dir_valid,
    output logic       [     MSHR_W-1:0]             o_dir_mshr,
    output logic       [      SEG_W-1:0]             o_dir_seg,
    input  logic                                     i_dir_grant,
    input  logic                                     i_dir_rsp_valid,
    input  logic       [     MSHR_W-1:0]             i_dir_rsp_mshr,
    input  dir_entry_t                               i_dir_rsp_entry,
    output logic                                     o_mrd_valid,
    input  logic                                     i_mrd_ready,
    output mrd_req_t                                 o_mrd,
    output logic                                     o_evt_map_read,
    output logic                                     o_wbt_full_wait,
    output logic                                     o_arm_valid,
    output logic       [     MSHR_W-1:0]             o_arm_mshr,
    output logic                                     o_clear_valid,
    output logic       [     MSHR_W-1:0]             o_clear_mshr,
    input  logic       [      MSHRS-1:0]             i_complete,
    input  logic       [      MSHRS-1:0]             i_fill_lost,
    output logic       [      MSHRS-1:0][SLOT_W-1:0] o_mshr_slot
);

  localparam int SEG_IDX_W = $clog2(SEG_ENTRIES);

  mshr_state_e [      MSHRS-1:0]             state_r;
  logic        [      MSHRS-1:0][ SEG_W-1:0] seg_r;
  logic        [      MSHRS-1:0][SLOT_W-1:0] slot_r;
  logic        [      MSHRS-1:0]             evict_r;
  logic        [      MSHRS-1:0]             sread_r;
  logic        [      MSHRS-1:0][ WBT_W-1:0] wbt_index_r;
  logic        [      MSHRS-1:0][ PPA_W-1:0] ppa_r;

  logic                                      mrd_valid_r;
  logic        [     MSHR_W-1:0]             mrd_mshr_r;
  ppa_t                                      mrd_ppa_r;
  logic                                      mrd_sread_r;
  logic        [META_SLOT_W-1:0]             mrd_src_r;

  logic        [      MSHRS-1:0]             match;
  logic        [      MSHRS-1:0]             idle;
  logic        [      MSHRS-1:0]             want_dir;
  logic        [      MSHRS-1:0]             want_mrd;
  logic        [      MSHRS-1:0]             ready;
  logic        [      MSHRS-1:0]             alloc_vector;
  logic        [      MSHRS-1:0]             dir_vector;
  logic        [      MSHRS-1:0]             mrd_vector;
  logic        [      MSHRS-1:0]             start_vector;
  logic        [     MSHR_W-1:0]             match_mshr;
  logic        [     MSHR_W-1:0]             alloc_mshr;
  logic        [     MSHR_W-1:0]             mrd_pick;

  logic                                      external;
  logic                                      merge;
  logic                                      hit;
  logic                                      evict;
  logic                                      miss_ok;
  logic                                      allocate;
  logic                                      replay_go;
  logic                                      replay_force;
  logic                                      replay_drop;
  logic        [      SEG_W-1:0]             a_seg;
  logic                                      forced;
  logic                                      force_drop;
  logic                                      force_copy;
  logic                                      copy_now;
  logic                                      copy_replay;
  logic                                      mrd_load;
  logic                                      mrd_fire;
  logic                                      wbt_released;
  logic                                      slot_read;

  function automatic logic [MSHRS-1:0] lowest(input logic [MSHRS-1:0] vector);
    return vector & ~(vector - MSHRS'(1));
  endfunction

  function automatic logic [MSHR_W-1:0] encode(input logic [MSHRS-1:0] onehot);
    logic [MSHR_W-1:0] index;
    index = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (onehot[mshr]) begin
        index = index | MSHR_W'(mshr);
      end
    end
    return index;
  endfunction

  // Classify the MSHRs
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      idle[mshr]     = state_r[mshr] == MSHR_IDLE;
      match[mshr]    = !idle[mshr] && (seg_r[mshr] == o_a_seg);
      want_dir[mshr] = state_r[mshr] == MSHR_DIR;
      want_mrd[mshr] = state_r[mshr] == MSHR_MRD;
      ready[mshr]    = state_r[mshr] == MSHR_READY;
    end
  end

  assign alloc_vector = lowest(idle);
  assign dir_vector = lowest(want_dir);
  assign mrd_vector = lowest(want_mrd);
  assign start_vector = lowest(ready);
  assign match_mshr = encode(match);
  assign alloc_mshr = encode(alloc_vector);
  assign mrd_pick = encode(mrd_vector);

  // Decide the external request in stage A. A replay in progress owns the
  // stage, so no waiter list changes while it is read, and the writeback
  // table is searched for the replayed segment instead.
  assign a_seg = SEG_W'(i_a_req.lba >> SEG_IDX_W);
  assign o_a_seg = i_replay_busy ? seg_r[i_replay_mshr] : a_seg;
  assign external = i_a_valid && !i_replay_busy;
  assign merge = |match;
  assign hit = i_hit && !merge;
  assign evict = i_victim_occupied && i_victim_dirty;
  assign miss_ok = (|idle) && i_can_push && i_victim_valid && (!evict || i_wbt_free_valid);

  // A writeback of the segment in flight already moves its directory entry,
  // so a force is dropped then, even if a miss waits on that writeback.
  // Otherwise it merges into an MSHR of its segment, copies a resident slot
  // or loads the segment as a miss.
  assign forced = i_a_req.op == MOP_FORCE;
  assign force_drop = forced && i_wbt_hit;
  assign force_copy = forced && hit && !i_wbt_hit;
  assign allocate = external && !merge && !hit && miss_ok && !force_drop;

  // Replayed forces copy the slot and leave without entering stage B. A
  // second force merged into the same MSHR finds the first one's copy and
  // is dropped.
  assign replay_force = i_replay_req.op == MOP_FORCE;
  assign replay_go = i_replay_busy && i_replay_valid &&
      (replay_force ? (i_wbt_free_valid || i_wbt_hit) : i_b_ready);
  assign replay_drop = replay_go && replay_force && i_wbt_hit;

  assign o_a_take = external && (force_drop ? 1'b1 : merge ? i_can_push :
      force_copy ? i_wbt_free_valid : hit ? i_b_ready : miss_ok);
  assign o_push_valid = external && !force_drop && (merge ? i_can_push : allocate);
  assign o_push_mshr = merge ? match_mshr : alloc_mshr;
  assign o_push_new = !merge;

  // Hits and replays go on to stage B
  assign o_b_load = (replay_go && !replay_force) || (external && hit && !forced && i_b_ready);
  assign o_b_req = i_replay_busy ? i_replay_req : i_a_req;
  assign o_b_slot = i_replay_busy ? slot_r[i_replay_mshr] : i_hit_slot;
  assign o_replay_pop = replay_go;
  assign o_touch_valid = o_b_load;
  assign o_touch_slot = o_b_slot;

  // Copy the slot of a forced writeback as it stands. The slot turns clean
  // now, and any later write marks it dirty again.
  assign copy_now = external && force_copy && i_wbt_free_valid;
  assign copy_replay = replay_go && replay_force && !i_wbt_hit;
  assign o_clean_valid = copy_now || copy_replay;
  assign o_clean_slot = copy_replay ? slot_r[i_replay_mshr] : i_hit_slot;
  assign o_force_done = copy_now || copy_replay || replay_drop || (external && force_drop);

  // A dropped force waits on the writeback in flight, which no miss pads any
  // more, so that writeback is padded like a forced copy
  assign o_force_drop = replay_drop || (external && force_drop);

  // Claim the victim, and log a dirty one or a forced copy for writeback
  assign o_claim_valid = allocate;
  assign o_claim_slot = i_victim_slot;
  assign o_claim_seg = a_seg;
  assign o_claim_refill = slot_read;
  assign o_claim_wbt = i_wbt_hit_index;
  assign o_wbt_alloc_valid = (allocate && evict) || o_clean_valid;
  assign o_wbt_alloc_seg = o_clean_valid ? o_a_seg : i_victim_seg;
  assign o_wbt_alloc_slot = o_clean_valid ? o_clean_slot : i_victim_slot;
  assign o_wbt_alloc_mshr = alloc_mshr;
  assign o_wbt_alloc_copy = o_clean_valid;

  // Free the MSHR as its last waiter leaves
  assign o_release_valid = replay_go && i_replay_last;
  assign o_release_slot = slot_r[i_replay_mshr];

  // A segment filled with LOST entries is written back like a changed one,
  // so the loss outlives its eviction
  assign o_release_dirty = i_fill_lost[i_replay_mshr];

  // A miss on a segment under writeback fills from the writeback's metadata
  // slot, unless the entry is freed now and the directory already moved
  assign wbt_released = i_wbt_freed[i_wbt_hit_index];
  assign slot_read = i_wbt_hit && !wbt_released;

  // Ask for the lowest MSHR's directory read
  assign o_dir_valid = |want_dir;
  assign o_dir_mshr = encode(dir_vector);
  assign o_dir_seg = seg_r[o_dir_mshr];

  // Replay one ready MSHR at a time
  assign o_start_valid = (|ready) && !i_replay_busy;
  assign o_start_mshr = encode(start_vector);

  // Map reads leave from a register
  assign mrd_fire = mrd_valid_r && i_mrd_ready;
  assign mrd_load = (!mrd_valid_r) && (|want_mrd) && i_flash_live;

  assign o_mrd_valid = mrd_valid_r;
  assign o_mrd.slot_read = mrd_sread_r;
  assign o_mrd.src_mslot = mrd_src_r;
  assign o_mrd.ppa = mrd_ppa_r;
  assign o_mrd.mslot = META_SLOT_W'(MSLOT_MSHR_BASE) + META_SLOT_W'(mrd_mshr_r);
  assign o_evt_map_read = mrd_fire && !mrd_sread_r;

  assign o_arm_valid = mrd_fire;
  assign o_arm_mshr = mrd_mshr_r;
  assign o_clear_valid = i_dir_rsp_valid && !i_dir_rsp_entry.written;
  assign o_clear_mshr = i_dir_rsp_mshr;
  assign o_mshr_slot = slot_r;

  // MSHR states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {MSHRS{MSHR_IDLE}};
      evict_r <= '0;
      sread_r <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        case (state_r[mshr])
          // A slot read waits until the whole page has left for its slot
          MSHR_WAIT: begin
            if (!evict_r[mshr] && sread_r[mshr] && i_wbt_placed[wbt_index_r[mshr]]) begin
              state_r[mshr] <= MSHR_MRD;
            end else if (!evict_r[mshr] && !sread_r[mshr]) begin
              state_r[mshr] <= MSHR_DIR;
            end
          end
          MSHR_DIR: begin
            if (i_dir_grant && (o_dir_mshr == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_DIR_READ;
            end
          end
          MSHR_DIR_READ: begin
            if (i_dir_rsp_valid && (i_dir_rsp_mshr == MSHR_W'(mshr))) begin
              state_r[mshr] <= i_dir_rsp_entry.written ? MSHR_MRD : MSHR_FILL;
            end
          end
          MSHR_MRD: begin
            if (mrd_load && (mrd_pick == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_MRD_SENT;
            end
          end
          MSHR_MRD_SENT: begin
            if (mrd_fire && (mrd_mshr_r == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_FILL;
            end
          end
          MSHR_FILL: begin
            if (i_complete[mshr]) begin
              state_r[mshr] <= MSHR_READY;
            end
          end
          MSHR_READY: begin
            if (o_start_valid && (o_start_mshr == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_REPLAY;
            end
          end
          MSHR_REPLAY: begin
            if (o_release_valid && (i_replay_mshr == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_IDLE;
            end
          end
          default: begin
            if (allocate && (alloc_mshr == MSHR_W'(mshr))) begin
              state_r[mshr] <= MSHR_WAIT;
            end
          end
        endcase

        // Writeback of the victim
        if (allocate && (alloc_mshr == MSHR_W'(mshr))) begin
          evict_r[mshr] <= evict;
        end else if (i_evict_done_valid && (i_evict_done_mshr == MSHR_W'(mshr))) begin
          evict_r[mshr] <= 1'b0;
        end

        // Slot read of the segment's writeback, outstanding until the fill
        if (allocate && (alloc_mshr == MSHR_W'(mshr))) begin
          sread_r[mshr] <= slot_read;
        end else if ((state_r[mshr] == MSHR_FILL) && i_complete[mshr]) begin
          sread_r[mshr] <= 1'b0;
        end
      end
    end
  end

  // MSHR fields
  always_ff @(posedge i_clk) begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (allocate && (alloc_mshr == MSHR_W'(mshr))) begin
        seg_r[mshr]       <= a_seg;
        slot_r[mshr]      <= i_victim_slot;
        wbt_index_r[mshr] <= i_wbt_hit_index;
      end
      if (i_dir_rsp_valid && (i_dir_rsp_mshr == MSHR_W'(mshr))) begin
        ppa_r[mshr] <= i_dir_rsp_entry.ppa;
      end
    end
  end

  // Map read register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrd_valid_r <= 1'b0;
      mrd_mshr_r  <= '0;
      mrd_ppa_r   <= '0;
      mrd_sread_r <= 1'b0;
      mrd_src_r   <= '0;
    end else begin
      if (mrd_load) begin
        mrd_valid_r <= 1'b1;
        mrd_mshr_r <= mrd_pick;
        mrd_ppa_r <= sread_r[mrd_pick] ? '0 : ppa_r[mrd_pick];
        mrd_sread_r <= sread_r[mrd_pick];
        mrd_src_r   <= sread_r[mrd_pick] ?
            META_SLOT_W'(MSLOT_WBT_BASE) + META_SLOT_W'(wbt_index_r[mrd_pick]) : '0;
      end else if (mrd_fire) begin
        mrd_valid_r <= 1'b0;
      end
    end
  end

  // Writebacks whose slot a miss reads, and a miss waiting for a free entry
  always_comb begin
    o_wbt_read_hold = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (sread_r[mshr]) begin
        o_wbt_read_hold[wbt_index_r[mshr]] = 1'b1;
      end
    end
  end

  assign o_wbt_full_wait = !i_wbt_free_valid && ((external && !merge && !hit && !force_drop &&
      (|idle) && i_can_push && i_victim_valid && evict) || (external && force_copy) ||
      (i_replay_busy && i_replay_valid && replay_force && !i_wbt_hit));

`ifndef SYNTHESIS
  // Never two MSHRs for one segment
  for (genvar first = 0; first < MSHRS; first++) begin : g_unique_first
    for (genvar second = first + 1; second < MSHRS; second++) begin : g_unique_second
      a_segment_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
          !i_rst_n
      )) state_r[first] != MSHR_IDLE &&
          state_r[second] != MSHR_IDLE |-> seg_r[first] != seg_r[second])
      else
        $error(
            "cfl_map_mshr: MSHRs %0d and %0d both hold segment %0d", first, second, seg_r[first]
        );

      a_slot_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
          !i_rst_n
      )) state_r[first] != MSHR_IDLE &&
          state_r[second] != MSHR_IDLE |-> slot_r[first] != slot_r[second])
      else
        $error("cfl_map_mshr: MSHRs %0d and %0d both own slot %0d", first, second, slot_r[first]);
    end
  end

  // A segment is never both resident and in an MSHR
  a_resident_or_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(i_a_valid && merge && i_hit))
  else $error("cfl_map_mshr: segment %0d resident with an MSHR open", o_a_seg);

  // A forced copy never meets a miss allocation in the same cycle
  a_copy_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_clean_valid |-> !allocate)
  else $error("cfl_map_mshr: forced copy and miss allocation together");

  // A replayed waiter belongs to the MSHR being replayed
  a_replay_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) replay_go |-> state_r[i_replay_mshr] == MSHR_REPLAY)
  else
    $error(
        "cfl_map_mshr: replay from MSHR %0d in state %0d", i_replay_mshr, state_r[i_replay_mshr]
    );

  // Directory answers only reach the MSHR that asked
  a_dir_rsp_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_dir_rsp_valid |-> state_r[i_dir_rsp_mshr] == MSHR_DIR_READ)
  else
    $error(
        "cfl_map_mshr: directory answer for MSHR %0d in state %0d",
        i_dir_rsp_mshr,
        state_r[i_dir_rsp_mshr]
    );

  // Fills complete only where one is running
  logic [MSHRS-1:0] in_fill;
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      in_fill[mshr] = state_r[mshr] == MSHR_FILL;
    end
  end

  a_complete_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_complete & ~in_fill) == '0)
  else $error("cfl_map_mshr: fill completion without a fill");

  // Writebacks only end for MSHRs that wait on them
  a_evict_done_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_evict_done_valid |-> evict_r[i_evict_done_mshr])
  else $error("cfl_map_mshr: writeback end for MSHR %0d that has none", i_evict_done_mshr);

  // A slot read names a live writeback of its own segment, and a flash read
  // never reads a segment whose writeback is in flight
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_sread
    a_sread_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) sread_r[mshr] |-> state_r[mshr] inside {MSHR_WAIT, MSHR_MRD, MSHR_MRD_SENT, MSHR_FILL})
    else $error("cfl_map_mshr: slot read of MSHR %0d in state %0d", mshr, state_r[mshr]);
  end

  a_sread_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) mrd_load && sread_r[mrd_pick] |-> i_wbt_placed[wbt_index_r[mrd_pick]])
  else $error("cfl_map_mshr: slot read of a writeback not yet placed");

  // Handshake outputs hold until taken
  a_mrd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mrd_valid && !i_mrd_ready |=> o_mrd_valid && $stable(
      o_mrd
  ))
  else $error("cfl_map_mshr: map read changed before it was taken");

  // No map read before the flash side is live
  a_mrd_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mrd_valid |-> i_flash_live)
  else $error("cfl_map_mshr: map read before flash live");
`endif

endmodule
