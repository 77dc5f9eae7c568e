// Map cache slot table and LRU
module cfl_map_slots
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    localparam int SLOTS = CACHE_SLOTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [      SEG_W-1:0] i_seg,
    output logic                   o_hit,
    output logic [     SLOT_W-1:0] o_hit_slot,
    input  logic                   i_touch_valid,
    input  logic [     SLOT_W-1:0] i_touch_slot,
    input  logic                   i_claim_valid,
    input  logic [     SLOT_W-1:0] i_claim_slot,
    input  logic [      SEG_W-1:0] i_claim_seg,
    input  logic                   i_claim_refill,
    input  logic [      WBT_W-1:0] i_claim_wbt,
    input  logic [WBT_ENTRIES-1:0] i_wbt_freed,
    input  logic                   i_release_valid,
    input  logic [     SLOT_W-1:0] i_release_slot,
    input  logic                   i_release_dirty,
    input  logic                   i_dirty_valid,
    input  logic [     SLOT_W-1:0] i_dirty_slot,
    input  logic                   i_clean_valid,
    input  logic [     SLOT_W-1:0] i_clean_slot,
    input  logic [      SLOTS-1:0] i_pin,
    input  logic [      SLOTS-1:0] i_busy,
    output logic                   o_victim_valid,
    output logic [     SLOT_W-1:0] o_victim_slot,
    output logic                   o_victim_occupied,
    output logic                   o_victim_dirty,
    output logic [      SEG_W-1:0] o_victim_seg
);

  localparam int PAIRS = SLOTS * (SLOTS - 1) >> 1;

  logic [SLOTS-1:0]            valid_r;
  logic [SLOTS-1:0]            owned_r;
  logic [SLOTS-1:0]            dirty_r;
  logic [SLOTS-1:0][SEG_W-1:0] tag_r;

  // Slots filled by a slot read, with the writeback entry still in flight
  logic [SLOTS-1:0]            refill_r;
  logic [SLOTS-1:0][WBT_W-1:0] refill_wbt_r;
  logic [SLOTS-1:0]            held;

  // One bit per pair of slots i < j, set when slot i was used after slot j
  logic [PAIRS-1:0]            newer_r;
  logic [PAIRS-1:0]            newer_nxt;

  logic [SLOTS-1:0]            hit_vector;
  logic [SLOTS-1:0]            free_vector;
  logic [SLOTS-1:0]            eligible;
  logic [SLOTS-1:0]            oldest;
  logic [SLOTS-1:0]            victim_vector;

  // Pairs are numbered row by row
  function automatic int pair(input int first, input int second);
    int index;
    index = second - first - 1;
    for (int row = 0; row < first; row++) begin
      index += SLOTS - 1 - row;
    end
    return index;
  endfunction

  function automatic logic is_newer(input logic [PAIRS-1:0] pairs, input int first,
                                    input int second);
    if (first < second) begin
      return pairs[pair(first, second)];
    end
    return !pairs[pair(second, first)];
  endfunction

  function automatic logic [SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (onehot[slot]) begin
        index = index | SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // Compare the stage A segment with resident slots
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      hit_vector[slot] = valid_r[slot] && !owned_r[slot] && (tag_r[slot] == i_seg);
    end
  end

  assign o_hit = |hit_vector;
  assign o_hit_slot = encode(hit_vector);

  // Pick the lowest free slot, else the least recently used resident one.
  // A slot whose forced copy is in flight is never the victim, and neither
  // is a dirty slot whose segment's earlier writeback is still in flight,
  // because a segment has one writeback in flight at most. With those held
  // back, a slot that the pipeline uses may be the least recent, so it is
  // left out and the miss waits for the pipeline instead.
  assign held = refill_r & dirty_r;

  always_comb begin
    free_vector = ~valid_r & ~owned_r & ~i_pin;
    eligible = valid_r & ~owned_r & ~i_pin & ~held & ~i_busy;
    for (int slot = 0; slot < SLOTS; slot++) begin
      oldest[slot] = eligible[slot];
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && eligible[other] && !is_newer(newer_r, other, slot)) begin
          oldest[slot] = 1'b0;
        end
      end
    end
    if (|free_vector) begin
      victim_vector = free_vector & ~(free_vector - SLOTS'(1));
    end else begin
      victim_vector = oldest;
    end
  end

  assign o_victim_valid = |victim_vector;
  assign o_victim_slot = encode(victim_vector);
  assign o_victim_occupied = valid_r[o_victim_slot];
  assign o_victim_dirty = dirty_r[o_victim_slot];
  assign o_victim_seg = tag_r[o_victim_slot];

  // Move the touched slot to most recent
  always_comb begin
    newer_nxt = newer_r;
    if (i_touch_valid) begin
      for (int first = 0; first < SLOTS; first++) begin
        for (int second = first + 1; second < SLOTS; second++) begin
          if (SLOT_W'(first) == i_touch_slot) begin
            newer_nxt[pair(first, second)] = 1'b1;
          end else if (SLOT_W'(second) == i_touch_slot) begin
            newer_nxt[pair(first, second)] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      owned_r  <= '0;
      dirty_r  <= '0;
      newer_r  <= '0;
      refill_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_wbt_freed[refill_wbt_r[slot]]) begin
          refill_r[slot] <= 1'b0;
        end
      end
      if (i_claim_valid) begin
        refill_r[i_claim_slot] <= i_claim_refill;
      end

      newer_r <= newer_nxt;
      if (i_claim_valid) begin
        valid_r[i_claim_slot] <= 1'b0;
        owned_r[i_claim_slot] <= 1'b1;
      end
      if (i_release_valid) begin
        valid_r[i_release_slot] <= 1'b1;
        owned_r[i_release_slot] <= 1'b0;
      end
      if (i_claim_valid) begin
        dirty_r[i_claim_slot] <= 1'b0;
      end
      if (i_release_valid && i_release_dirty) begin
        dirty_r[i_release_slot] <= 1'b1;
      end
      if (i_dirty_valid) begin
        dirty_r[i_dirty_slot] <= 1'b1;
      end

      // A write in the cycle of a copy reaches the bank before the copy reads it
      if (i_clean_valid) begin
        dirty_r[i_clean_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_claim_valid) begin
      tag_r[i_claim_slot]        <= i_claim_seg;
      refill_wbt_r[i_claim_slot] <= i_claim_wbt;
    end
  end

`ifndef SYNTHESIS
  // A segment is resident in one slot at most
  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      hit_vector
  ))
  else $error("cfl_map_slots: segment %0d resident twice", i_seg);

  // Claims take an unowned slot, releases give back an owned one
  a_claim_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_claim_valid |-> !owned_r[i_claim_slot])
  else $error("cfl_map_slots: slot %0d claimed twice", i_claim_slot);

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_valid |-> owned_r[i_release_slot] && !valid_r[i_release_slot])
  else $error("cfl_map_slots: release of slot %0d that is not owned", i_release_slot);

  // A claimed slot gets no write in the same cycle
  a_claim_no_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_claim_valid && i_dirty_valid |-> i_claim_slot != i_dirty_slot)
  else $error("cfl_map_slots: write to slot %0d while it is claimed", i_claim_slot);

  // The victim is unique
  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      victim_vector
  ))
  else $error("cfl_map_slots: several LRU victims");

  // Every writeback entry pins or holds one slot at most, so a free MSHR
  // always finds a victim
  if (SLOTS < MSHRS + WBT_ENTRIES) begin : g_bad_slots
    $error("cfl_map_slots: too few slots for the MSHRs and writeback entries");
  end

  a_victim_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $countones(
      owned_r
  ) < MSHRS && i_busy == '0 |-> o_victim_valid)
  else $error("cfl_map_slots: no victim with %0d slots owned", $countones(owned_r));

  a_pin_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $countones(
      i_pin | (held & ~owned_r)
  ) <= WBT_ENTRIES)
  else $error("cfl_map_slots: %0d slots pinned or held", $countones(i_pin | held));

  // Pinned slots hold a segment, and a copy never meets a claim of its slot
  a_pin_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_pin & ~(valid_r | owned_r)) == '0)
  else $error("cfl_map_slots: empty slot pinned");

  a_clean_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_clean_valid |-> (valid_r[i_clean_slot] || owned_r[i_clean_slot]) &&
      !(i_claim_valid && i_claim_slot == i_clean_slot))
  else $error("cfl_map_slots: copy of empty or claimed slot %0d", i_clean_slot);

  // Only resident slots are touched
  a_touch_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_touch_valid |-> valid_r[i_touch_slot] || owned_r[i_touch_slot])
  else $error("cfl_map_slots: touch of empty slot %0d", i_touch_slot);
`endif

endmodule
