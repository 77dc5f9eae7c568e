// Map pipeline stages B to D
module cfl_map_pipe
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096,
    localparam int WORDS = SEG_ENTRIES / LANES,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_b_load,
    input  mapreq_t                       i_b_req,
    input  logic        [     SLOT_W-1:0] i_b_slot,
    output logic                          o_b_ready,
    output logic                          o_b_read,
    output logic        [     SLOT_W-1:0] o_b_slot,
    output logic        [     WORD_W-1:0] o_b_word,
    input  logic                          i_st_want,
    input  logic        [     SLOT_W-1:0] i_st_slot,
    output logic                          o_d_write,
    output logic        [     SLOT_W-1:0] o_d_slot,
    output logic        [     WORD_W-1:0] o_d_word,
    output logic        [     BANK_W-1:0] o_d_data,
    output logic        [     SLOT_W-1:0] o_c_slot,
    output logic        [CACHE_SLOTS-1:0] o_busy_slots,
    input  logic        [     BANK_W-1:0] i_c_rdata,
    input  logic                          i_epoch,
    output logic                          o_join,
    output logic                          o_lookup_valid,
    output mrsp_t                         o_lookup,
    output logic                          o_commit_valid,
    output logic        [      WBI_W-1:0] o_commit_wbi,
    output logic                          o_acas_rsp_valid,
    output cas_rsp_t                      o_acas_rsp,
    output logic                          o_wake_valid,
    output logic        [      WBI_W-1:0] o_wake_wbi,
    output logic                          o_gchk_rsp_valid,
    output logic        [  GC_PEND_W-1:0] o_gchk_rsp_id,
    output logic                          o_gchk_rsp_live,
    output logic                          o_xrd_rsp_valid,
    output logic        [      LBA_W-1:0] o_xrd_rsp_lba,
    output l2p_t                          o_xrd_rsp_entry,
    output logic                          o_queue_push,
    output queued_rsp_t                   o_queue_entry,
    input  logic                          i_queue_room,
    input  logic                          i_urgent,
    output logic                          o_vdelta_valid,
    input  logic                          i_vdelta_ready,
    output vdelta_t                       o_vdelta,
    input  logic                          i_dv_valid,
    input  vdelta_t                       i_dv,
    output logic                          o_dv_accept
);

  localparam int SEG_IDX_W = $clog2(SEG_ENTRIES);

  localparam int VD_SOURCES = 3;
  localparam int VD_W = $clog2(VD_SOURCES);

  typedef enum logic [VD_W-1:0] {
    VD_NONE,
    VD_PIPE,
    VD_DIR
  } vd_owner_e;

  // Stage registers
  logic                      b_valid_r;
  mapreq_t                   b_req_r;
  logic      [   SLOT_W-1:0] b_slot_r;
  logic                      c_valid_r;
  logic                      c_first_r;
  mapreq_t                   c_req_r;
  logic      [   SLOT_W-1:0] c_slot_r;
  logic      [   BANK_W-1:0] c_hold_r;
  logic                      d_valid_r;
  logic      [   SLOT_W-1:0] d_slot_r;
  logic      [   WORD_W-1:0] d_word_r;
  logic      [   BANK_W-1:0] d_data_r;

  // Stage C
  logic      [   WORD_W-1:0] c_word;
  logic      [   LANE_W-1:0] c_lane;
  logic      [   BANK_W-1:0] c_data;
  l2p_t                      c_entry;
  l2p_t                      c_new;
  logic      [     SB_W-1:0] old_sb;
  logic      [     SB_W-1:0] new_sb;
  logic      [   BANK_W-1:0] c_merged;
  logic                      c_match;
  logic                      c_cas;
  logic                      c_store;
  logic                      c_old_mapped;
  logic                      c_new_mapped;
  logic                      c_need_vd;
  logic                      c_queued;
  logic                      c_queue_ok;
  logic                      c_lookup_ok;
  logic                      c_vd_ok;
  logic                      c_done;
  logic                      c_accept;
  logic                      c_may_vd;
  logic                      c_leave;
  logic                      b_stall;
  logic                      b_advance;

  // Valid-count port
  vd_owner_e                 vd_owner_r;
  logic                      vd_prefer_dir_r;
  logic                      pipe_wants;
  logic                      present_pipe;
  logic                      present_dir;
  logic                      vd_pipe_first;

  // Registered answers
  logic                      commit_valid_r;
  logic      [    WBI_W-1:0] commit_wbi_r;
  logic                      acas_valid_r;
  cas_rsp_t                  acas_rsp_r;
  logic                      gchk_valid_r;
  logic      [GC_PEND_W-1:0] gchk_id_r;
  logic                      gchk_live_r;
  logic                      xrd_valid_r;
  logic      [    LBA_W-1:0] xrd_lba_r;
  l2p_t                      xrd_entry_r;

  // Stage B reads its word every cycle it holds, unless stage D writes the
  // same bank or a forced copy reads it, so stage C always finds its word on
  // the bank output.
  assign b_stall = (d_valid_r && (d_slot_r == b_slot_r)) || (i_st_want && (i_st_slot == b_slot_r));
  assign c_accept = !c_valid_r || c_leave;
  assign b_advance = b_valid_r && !b_stall && c_accept;
  assign o_b_ready = !b_valid_r || b_advance;
  assign o_b_read = b_valid_r && !b_stall;
  assign o_b_slot = b_slot_r;
  assign o_b_word = b_req_r.lba[SEG_IDX_W-1:LANE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (i_b_load) begin
      b_valid_r <= 1'b1;
    end else if (b_advance) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_load) begin
      b_req_r  <= i_b_req;
      b_slot_r <= i_b_slot;
    end
  end

  // Stage C takes the bank word on its first cycle, with stage D's write
  // forwarded, and holds its own copy after that
  assign c_word   = c_req_r.lba[SEG_IDX_W-1:LANE_W];
  assign c_lane   = c_req_r.lba[LANE_W-1:0];
  assign o_c_slot = c_slot_r;

  // Slots that stages B to D use
  always_comb begin
    o_busy_slots = '0;
    if (b_valid_r) begin
      o_busy_slots[b_slot_r] = 1'b1;
    end
    if (c_valid_r) begin
      o_busy_slots[c_slot_r] = 1'b1;
    end
    if (d_valid_r) begin
      o_busy_slots[d_slot_r] = 1'b1;
    end
  end

  always_comb begin
    if (!c_first_r) begin
      c_data = c_hold_r;
    end else if (d_valid_r && (d_slot_r == c_slot_r) && (d_word_r == c_word)) begin
      c_data = d_data_r;
    end else begin
      c_data = i_c_rdata;
    end
  end

  // Apply the request to its entry
  assign c_entry = l2p_t'(c_data[c_lane*ENTRY_W+:ENTRY_W]);
  assign c_new = c_req_r.new_entry;
  assign old_sb = c_entry.value[PPA_W-1-:SB_W];
  assign new_sb = c_new.value[PPA_W-1-:SB_W];
  assign c_match = c_entry == c_req_r.expect_entry;
  assign c_cas = (c_req_r.op == MOP_ACAS) || (c_req_r.op == MOP_GCAS);
  assign c_store = (c_req_r.op == MOP_WRITE) || (c_req_r.op == MOP_UNMAP) || (c_cas && c_match);
  assign c_old_mapped = c_entry.kind == L2P_MAPPED;
  assign c_new_mapped = c_new.kind == L2P_MAPPED;
  assign c_need_vd = c_store && (c_old_mapped || c_new_mapped);
  assign c_queued = (c_req_r.op == MOP_WRITE) || (c_req_r.op == MOP_UNMAP) ||
      (c_req_r.op == MOP_GCAS);

  always_comb begin
    c_merged = c_data;
    c_merged[c_lane*ENTRY_W+:ENTRY_W] = c_new;
  end

  // Stage C waits for room behind the dirty-bit set, for the valid-count
  // port, and lets a held-back unit response out before another lookup
  assign c_queue_ok = !c_queued || i_queue_room;
  assign c_lookup_ok = (c_req_r.op != MOP_LOOKUP) || !i_urgent;
  assign c_vd_ok = !c_need_vd || (present_pipe && i_vdelta_ready);
  assign c_done = c_valid_r && c_queue_ok && c_lookup_ok && c_vd_ok;

  // Stage B moves on by a test that leaves the bank data out, for timing. A
  // store that may need the valid-count port lets stage B in only while the
  // port would take it. The test implies c_done and costs a bubble at most.
  assign c_may_vd = (c_req_r.op == MOP_WRITE) || (c_req_r.op == MOP_UNMAP) || c_cas;
  assign c_leave = c_valid_r && c_queue_ok && c_lookup_ok &&
      (!c_may_vd || (vd_pipe_first && i_vdelta_ready));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_first_r <= 1'b0;
    end else begin
      if (b_advance) begin
        c_valid_r <= 1'b1;
        c_first_r <= 1'b1;
      end else begin
        if (c_done) begin
          c_valid_r <= 1'b0;
        end
        c_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_advance) begin
      c_req_r  <= b_req_r;
      c_slot_r <= b_slot_r;
    end
    if (c_valid_r && !c_done) begin
      c_hold_r <= c_data;
    end
  end

  // Stage D writes the changed word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_done && c_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_done && c_store) begin
      d_slot_r <= c_slot_r;
      d_word_r <= c_word;
      d_data_r <= c_merged;
    end
  end

  assign o_d_write = d_valid_r;
  assign o_d_slot = d_slot_r;
  assign o_d_word = d_word_r;
  assign o_d_data = d_data_r;

  // Lookups join the read epoch as they resolve a mapped entry
  assign o_join = c_done && (c_req_r.op == MOP_LOOKUP) && c_old_mapped;
  assign o_lookup_valid = c_done && (c_req_r.op == MOP_LOOKUP);
  assign o_lookup.uid = c_req_r.id[UID_W-1:0];
  assign o_lookup.entry = c_entry;
  assign o_lookup.joined = c_old_mapped;
  assign o_lookup.epoch = i_epoch;

  // Writes, unmaps and GC CASes answer after their dirty-bit set
  assign o_queue_push = c_done && c_queued;
  assign o_queue_entry.gc = c_req_r.op == MOP_GCAS;
  assign o_queue_entry.need_dirty = c_store;
  assign o_queue_entry.lba = c_req_r.lba;
  assign o_queue_entry.id = c_req_r.id;
  assign o_queue_entry.entry = c_new;
  assign o_queue_entry.ok = c_match;
  assign o_queue_entry.epoch = i_epoch;

  // Share the valid-count port with directory updates, taking turns when
  // both wait, and hold whichever is shown until it is taken
  assign pipe_wants = c_valid_r && c_need_vd && c_queue_ok;

  always_comb begin
    present_pipe = 1'b0;
    present_dir  = 1'b0;
    case (vd_owner_r)
      VD_PIPE: present_pipe = 1'b1;
      VD_DIR:  present_dir = 1'b1;
      default: begin
        if (pipe_wants && i_dv_valid) begin
          present_dir  = vd_prefer_dir_r;
          present_pipe = !vd_prefer_dir_r;
        end else begin
          present_pipe = pipe_wants;
          present_dir  = i_dv_valid;
        end
      end
    endcase
  end

  // Whether the pipeline would win the port if it asked this cycle
  assign vd_pipe_first = (vd_owner_r == VD_PIPE) ||
      ((vd_owner_r == VD_NONE) && !(i_dv_valid && vd_prefer_dir_r));

  assign o_vdelta_valid = present_pipe ? pipe_wants : (present_dir && i_dv_valid);
  assign o_dv_accept = present_dir && i_dv_valid && i_vdelta_ready;

  always_comb begin
    if (present_pipe) begin
      o_vdelta.map_page  = 1'b0;
      o_vdelta.dec_valid = c_old_mapped;
      o_vdelta.dec_sb    = old_sb;
      o_vdelta.inc_valid = c_new_mapped;
      o_vdelta.inc_sb    = new_sb;
      o_vdelta.amount    = AMOUNT_W'(1);
    end else begin
      o_vdelta = i_dv;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vd_owner_r      <= VD_NONE;
      vd_prefer_dir_r <= 1'b0;
    end else begin
      if (o_vdelta_valid && i_vdelta_ready) begin
        vd_owner_r      <= VD_NONE;
        vd_prefer_dir_r <= present_pipe;
      end else if (o_vdelta_valid) begin
        vd_owner_r <= present_pipe ? VD_PIPE : VD_DIR;
      end
    end
  end

  // Answers that need no ready leave from registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_valid_r <= 1'b0;
      acas_valid_r   <= 1'b0;
      gchk_valid_r   <= 1'b0;
      xrd_valid_r    <= 1'b0;
    end else begin
      commit_valid_r <= c_done && (c_req_r.op == MOP_WRITE);
      acas_valid_r   <= c_done && (c_req_r.op == MOP_ACAS);
      gchk_valid_r   <= c_done && (c_req_r.op == MOP_GCHK);
      xrd_valid_r    <= c_done && (c_req_r.op == MOP_XRD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_done) begin
      commit_wbi_r  <= c_new.value[WBI_W-1:0];
      acas_rsp_r.id <= c_req_r.id;
      acas_rsp_r.ok <= c_match;
      gchk_id_r     <= c_req_r.id[GC_PEND_W-1:0];
      gchk_live_r   <= c_match;
      xrd_lba_r     <= c_req_r.lba;
      xrd_entry_r   <= c_entry;
    end
  end

  assign o_commit_valid   = commit_valid_r;
  assign o_commit_wbi     = commit_wbi_r;
  assign o_acas_rsp_valid = acas_valid_r;
  assign o_acas_rsp       = acas_rsp_r;
  assign o_wake_valid     = acas_valid_r;
  assign o_wake_wbi       = acas_rsp_r.id;
  assign o_gchk_rsp_valid = gchk_valid_r;
  assign o_gchk_rsp_id    = gchk_id_r;
  assign o_gchk_rsp_live  = gchk_live_r;
  assign o_xrd_rsp_valid  = xrd_valid_r;
  assign o_xrd_rsp_lba    = xrd_lba_r;
  assign o_xrd_rsp_entry  = xrd_entry_r;

`ifndef SYNTHESIS
  // Stage B is loaded only when it can take the request
  a_b_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_b_load |-> o_b_ready)
  else $error("cfl_map_pipe: stage B overrun");

  // A held stage C keeps its valid-count change stable
  a_vdelta_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_vdelta_valid && !i_vdelta_ready |=> o_vdelta_valid && $stable(
      o_vdelta
  ))
  else $error("cfl_map_pipe: valid-count change dropped before it was taken");

  // The pipeline's change is taken exactly when stage C completes
  a_vdelta_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_vdelta_valid && i_vdelta_ready && present_pipe |-> c_done)
  else $error("cfl_map_pipe: valid-count change taken without stage C");

  // Stage B only moves into a stage C that empties
  a_leave_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) c_leave |-> c_done)
  else $error("cfl_map_pipe: stage B moved into a held stage C");

  // Stage C never completes a change the port did not take
  a_done_with_vdelta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) c_done && c_need_vd |-> o_vdelta_valid && i_vdelta_ready && present_pipe)
  else $error("cfl_map_pipe: stage C completed without its valid-count change");
`endif

endmodule
