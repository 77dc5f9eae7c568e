// Subregion slots, dirty bitmaps and reload hints
module cfl_hmap_dirty
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
#(
    parameter int CHECKS = 16
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_enable,
    input  logic                                             i_dirty_valid,
    output logic                                             o_dirty_ready,
    input  logic     [           LBA_W-1:0]                  i_dirty_lba,
    input  logic                                             i_check_valid,
    input  hcheck_t                                          i_check,
    output logic                                             o_checks_idle,
    output logic                                             o_answer_valid,
    output hvr_rsp_t                                         o_answer,
    output logic                                             o_hjoin_valid,
    input  logic                                             i_epoch,
    input  logic                                             i_op_valid,
    output logic                                             o_op_ready,
    input  slot_op_t                                         i_op,
    output logic                                             o_op_done,
    output logic     [        HM_SLOTS-1:0]                  o_slot_active,
    output logic     [        HM_SLOTS-1:0][SUBREGION_W-1:0] o_slot_subregion,
    output logic     [        HM_SLOTS-1:0][      GEN_W-1:0] o_slot_generation,
    output logic                                             o_hint_valid,
    input  logic                                             i_hint_ready,
    output logic     [     SUBREGION_W-1:0]                  o_hint_subregion,
    input  logic     [HINT_THRESHOLD_W-1:0]                  i_hint_threshold
);

  localparam int CHECK_W = $bits(hcheck_t);
  localparam int CHECK_COUNT_W = $clog2(CHECKS + 1);

  // Slot table
  logic    [       HM_SLOTS-1:0]                    active_r;
  logic    [       HM_SLOTS-1:0][  SUBREGION_W-1:0] subregion_r;
  logic    [       HM_SLOTS-1:0][        GEN_W-1:0] generation_r;
  logic    [       HM_SLOTS-1:0][DIRTY_COUNT_W-1:0] count_r;
  logic    [       HM_SLOTS-1:0]                    pending_r;
  logic    [       HM_SLOTS-1:0]                    pending_nxt;

  // Set pipeline
  logic                                             capture;
  logic                                             capture_hit;
  logic    [         SLOT_W-1:0]                    capture_slot;
  logic                                             read_valid_r;
  logic                                             miss_r;
  logic    [         SLOT_W-1:0]                    read_slot_r;
  logic    [SUBREGION_OFS_W-1:0]                    read_offset_r;
  logic                                             write_valid_r;
  logic    [         SLOT_W-1:0]                    write_slot_r;
  logic    [SUBREGION_OFS_W-1:0]                    write_offset_r;
  logic                                             old_bit;
  logic                                             set_counts;

  // Bitmap clear
  logic                                             clear_active_r;
  logic    [         SLOT_W-1:0]                    clear_slot_r;
  logic    [     WORD_SEL_W-1:0]                    clear_word_r;
  logic                                             clear_last;

  // Checks
  hcheck_t                                          check_head;
  logic                                             check_empty;
  logic                                             check_full;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  CHECK_COUNT_W-1:0]                    check_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             check_needs_read;
  logic                                             read_check;
  logic                                             decided_pop;
  logic                                             check_pop;
  logic                                             returned_r;
  hcheck_t                                          returned_check_r;
  logic                                             returned_bit;
  logic                                             still_held;
  logic                                             check_pass;

  // Bitmap port
  logic                                             read_set;
  logic                                             ram_en;
  logic                                             ram_we;
  logic    [  BITMAP_ADDR_W-1:0]                    ram_addr;
  logic    [  BITMAP_WORD_W-1:0]                    ram_wdata;
  logic    [  BITMAP_WORD_W-1:0]                    ram_rdata;

  // Operations and hints
  logic                                             op_take;
  logic                                             op_done_r;
  logic                                             hint_valid_r;
  logic    [         SLOT_W-1:0]                    hint_slot_r;
  logic    [    SUBREGION_W-1:0]                    hint_subregion_r;
  logic    [         SLOT_W-1:0]                    hint_next_slot;

  // Look up the subregion of a waiting set
  cfl_hmap_cam u_set_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_active   (active_r),
      .i_subregion(subregion_r),
      .i_key      (i_dirty_lba[LBA_W-1-:SUBREGION_W]),
      .o_hit      (capture_hit),
      .o_slot     (capture_slot)
  );

  // Sets wait while an operation is pending, so that the slot table never
  // changes between a set's lookup and its write.
  assign capture = i_enable && i_dirty_valid && !read_valid_r && !miss_r && !write_valid_r &&
      !clear_active_r && !i_op_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      miss_r        <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      miss_r        <= capture && !capture_hit;
      write_valid_r <= read_set;
      if (capture && capture_hit) begin
        read_valid_r <= 1'b1;
      end else if (read_set) begin
        read_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      read_slot_r   <= capture_slot;
      read_offset_r <= i_dirty_lba[SUBREGION_OFS_W-1:0];
    end
    if (read_set) begin
      write_slot_r   <= read_slot_r;
      write_offset_r <= read_offset_r;
    end
  end

  // Acknowledge a miss at once and a hit once its bit is written
  assign o_dirty_ready = miss_r || write_valid_r;
  assign old_bit = ram_rdata[write_offset_r[BIT_SEL_W-1:0]];
  assign set_counts = write_valid_r && !old_bit;

  // Queue checks
  cfl_fifo #(
      .DEPTH(CHECKS),
      .WIDTH(CHECK_W)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_check_valid),
      .i_push_data(i_check),
      .i_pop      (check_pop),
      .o_head     (check_head),
      .o_empty    (check_empty),
      .o_full     (check_full),
      .o_count    (check_count)
  );

  // Give the port to the set write, the clear, a check read, then a set read
  assign check_needs_read = !check_empty && (check_head.reason == HFB_NONE);
  assign read_check = i_enable && check_needs_read && !write_valid_r && !clear_active_r;
  assign read_set = i_enable && read_valid_r && !write_valid_r && !clear_active_r && !read_check;

  // Decided fallbacks answer in a cycle without a returning check
  assign decided_pop = i_enable && !check_empty && (check_head.reason != HFB_NONE) && !returned_r;
  assign check_pop = read_check || decided_pop;

  assign ram_en = write_valid_r || clear_active_r || read_check || read_set;
  assign ram_we = write_valid_r || clear_active_r;

  always_comb begin
    ram_addr  = {read_slot_r, read_offset_r[SUBREGION_OFS_W-1-:WORD_SEL_W]};
    ram_wdata = '0;
    if (write_valid_r) begin
      ram_addr = {write_slot_r, write_offset_r[SUBREGION_OFS_W-1-:WORD_SEL_W]};
      ram_wdata = ram_rdata;
      ram_wdata[write_offset_r[BIT_SEL_W-1:0]] = 1'b1;
    end else if (clear_active_r) begin
      ram_addr = {clear_slot_r, clear_word_r};
    end else if (read_check) begin
      ram_addr = {check_head.slot, check_head.offset[SUBREGION_OFS_W-1-:WORD_SEL_W]};
    end
  end

  cfl_ram_sp #(
      .DEPTH(BITMAP_DEPTH),
      .WIDTH(BITMAP_WORD_W)
  ) u_bitmap (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Check the returned bit against the slot as it is now
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= 1'b0;
    end else begin
      returned_r <= read_check;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_check) begin
      returned_check_r <= check_head;
    end
  end

  assign returned_bit = ram_rdata[returned_check_r.offset[BIT_SEL_W-1:0]];
  assign still_held = active_r[returned_check_r.slot] &&
      (subregion_r[returned_check_r.slot] == returned_check_r.subregion) &&
      (generation_r[returned_check_r.slot] == returned_check_r.generation);
  assign check_pass = still_held && !returned_bit;

  // Answer one check per cycle
  always_comb begin
    o_answer = '0;
    if (returned_r) begin
      o_answer.uid    = returned_check_r.uid;
      o_answer.pass   = check_pass;
      o_answer.reason = check_pass ? HFB_NONE : HFB_DIRTY;
      o_answer.epoch  = check_pass && i_epoch;
    end else begin
      o_answer.uid    = check_head.uid;
      o_answer.reason = check_head.reason;
    end
  end

  assign o_answer_valid = returned_r || decided_pop;
  assign o_hjoin_valid = returned_r && check_pass;
  assign o_checks_idle = check_empty && !returned_r;

  // Take an operation once no set is in flight
  assign o_op_ready = i_enable && !read_valid_r && !miss_r && !write_valid_r && !clear_active_r;
  assign op_take = i_op_valid && o_op_ready;
  assign clear_last = clear_word_r == WORD_SEL_W'(BITMAP_WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b0;
      op_done_r      <= 1'b0;
    end else begin
      op_done_r <= (op_take && (i_op.op != SOP_ACTIVATE)) || (clear_active_r && clear_last);
      if (op_take && (i_op.op == SOP_ACTIVATE)) begin
        clear_active_r <= 1'b1;
      end else if (clear_last) begin
        clear_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      clear_slot_r <= i_op.slot;
      clear_word_r <= '0;
    end else if (clear_active_r) begin
      clear_word_r <= clear_word_r + 1'b1;
    end
  end

  assign o_op_done = op_done_r;

  // Update the slot table. An activation writes the generation in the
  // cycle before the first word of the bitmap is cleared.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else if (op_take) begin
      case (i_op.op)
        SOP_ACTIVATE: active_r[i_op.slot] <= 1'b1;
        SOP_FREE:     active_r[i_op.slot] <= 1'b0;
        default:      active_r <= '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take && (i_op.op == SOP_ACTIVATE)) begin
      subregion_r[i_op.slot]  <= i_op.subregion;
      generation_r[i_op.slot] <= i_op.generation;
    end
  end

  // Count newly set bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (op_take && (i_op.op == SOP_ACTIVATE)) begin
      count_r[i_op.slot] <= '0;
    end else if (set_counts) begin
      count_r[write_slot_r] <= count_r[write_slot_r] + 1'b1;
    end
  end

  // Raise, send and drop hints
  always_comb begin
    pending_nxt = pending_r;
    if (hint_valid_r && i_hint_ready) begin
      pending_nxt[hint_slot_r] = 1'b0;
    end
    if (set_counts && (count_r[write_slot_r] == i_hint_threshold)) begin
      pending_nxt[write_slot_r] = 1'b1;
    end
    if (op_take) begin
      if (i_op.op == SOP_FREE_ALL) begin
        pending_nxt = '0;
      end else begin
        pending_nxt[i_op.slot] = 1'b0;
      end
    end
  end

  always_comb begin
    hint_next_slot = '0;
    for (int slot = HM_SLOTS - 1; slot >= 0; slot--) begin
      if (pending_nxt[slot]) begin
        hint_next_slot = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      hint_valid_r <= 1'b0;
    end else begin
      pending_r    <= pending_nxt;
      hint_valid_r <= |pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hint_slot_r      <= hint_next_slot;
    hint_subregion_r <= subregion_r[hint_next_slot];
  end

  assign o_hint_valid = hint_valid_r;
  assign o_hint_subregion = hint_subregion_r;
  assign o_slot_active = active_r;
  assign o_slot_subregion = subregion_r;
  assign o_slot_generation = generation_r;

`ifndef SYNTHESIS
  function automatic logic shared_subregion(input logic [HM_SLOTS-1:0] active,
                                            input logic [HM_SLOTS-1:0][SUBREGION_W-1:0] subregion);
    for (int first = 0; first < HM_SLOTS; first++) begin
      for (int second = first + 1; second < HM_SLOTS; second++) begin
        if (active[first] && active[second] && (subregion[first] == subregion[second])) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // No subregion holds two slots
  a_subregion_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !shared_subregion(
      active_r, subregion_r
  ))
  else $error("cfl_hmap_dirty: a subregion holds two slots");

  // The set acknowledge follows a held request
  a_dirty_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_dirty_ready |-> i_dirty_valid)
  else $error("cfl_hmap_dirty: set acknowledged without a request");

  a_dirty_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_dirty_valid && !o_dirty_ready |=> i_dirty_valid && $stable(
      i_dirty_lba
  ))
  else $error("cfl_hmap_dirty: dirty-bit set changed before it was taken");

  // The check queue never overflows
  a_check_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_check_valid |-> !check_full)
  else $error("cfl_hmap_dirty: check queue overflow");

  // Operations never meet a set or a clear
  a_op_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) op_take |-> !write_valid_r && !read_valid_r && !clear_active_r)
  else $error("cfl_hmap_dirty: slot operation during a set or clear");

  // A set writes a slot that still holds its subregion
  a_set_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) write_valid_r |-> active_r[write_slot_r])
  else $error("cfl_hmap_dirty: dirty bit set in a free slot");

  // The dirty count never passes the subregion size
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) set_counts |-> count_r[write_slot_r] < DIRTY_COUNT_W'(SUBREGION_LBAS))
  else $error("cfl_hmap_dirty: dirty count overflow");

  // Hints belong to active slots
  a_hint_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (pending_r & ~active_r) == '0)
  else $error("cfl_hmap_dirty: hint pending for a free slot");

  // Only checks that need their bit read it
  a_returned_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) returned_r |-> returned_check_r.reason == HFB_NONE)
  else $error("cfl_hmap_dirty: decided check read its dirty bit");

  // One answer per check
  a_answer_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(returned_r && decided_pop))
  else $error("cfl_hmap_dirty: two answers in one cycle");
`endif

endmodule
