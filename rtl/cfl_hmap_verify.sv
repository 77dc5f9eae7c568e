// Verify intake, tag results and slot checks
module cfl_hmap_verify
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8,
    parameter int CONTEXTS    = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_enable,
    input  logic                                      i_hvr_valid,
    output logic                                      o_hvr_ready,
    input  hvr_req_t                                  i_hvr,
    output logic                                      o_hvr_rsp_valid,
    output hvr_rsp_t                                  o_hvr_rsp,
    input  logic                                      i_key_loaded,
    input  logic     [  EPOCH_W-1:0]                  i_epoch,
    input  logic     [  NONCE_W-1:0]                  i_nonce,
    output logic                                      o_job_valid,
    input  logic                                      i_job_taken,
    output logic     [MESSAGE_W-1:0]                  o_job_message,
    output logic     [ JOB_ID_W-1:0]                  o_job_id,
    input  logic                                      i_mac_valid,
    input  logic     [ JOB_ID_W-1:0]                  i_mac_id,
    input  logic     [    MAC_W-1:0]                  i_mac,
    input  logic     [ HM_SLOTS-1:0]                  i_slot_active,
    input  logic     [ HM_SLOTS-1:0][SUBREGION_W-1:0] i_slot_subregion,
    input  logic     [ HM_SLOTS-1:0][      GEN_W-1:0] i_slot_generation,
    output logic                                      o_check_valid,
    output hcheck_t                                   o_check,
    input  logic                                      i_answer_valid,
    input  hvr_rsp_t                                  i_answer,
    output logic                                      o_idle
);

  localparam int REQ_W = $bits(hvr_req_t);
  localparam int CONTEXT_W = $clog2(CONTEXTS);
  localparam int FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int UNITS = 2 ** UID_W;

  // Request queue
  hvr_req_t                            head;
  logic                                queue_empty;
  logic                                queue_full;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   FILL_W-1:0]            queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                push;
  logic                                pop;
  logic                                head_fails_tag;
  logic                                early_pop;

  // Tags in flight
  logic     [ CONTEXTS-1:0]            busy_r;
  logic                                context_free;
  logic     [CONTEXT_W-1:0]            free_context;
  logic     [ CONTEXTS-1:0][UID_W-1:0] uid_r;
  logic     [ CONTEXTS-1:0][LBA_W-1:0] lba_r;
  logic     [ CONTEXTS-1:0][MAC_W-1:0] mac_r;
  logic     [ CONTEXTS-1:0]            mapped_r;
  logic     [ CONTEXTS-1:0][GEN_W-1:0] generation_r;
  logic                                result;
  logic     [CONTEXT_W-1:0]            result_context;

  // Tag and type stage
  logic                                tag_valid_r;
  logic     [    MAC_W-1:0]            tag_mac_r;
  logic     [    MAC_W-1:0]            tag_expect_r;
  logic                                tag_mapped_r;
  logic     [    UID_W-1:0]            tag_uid_r;
  logic     [    LBA_W-1:0]            tag_lba_r;
  logic     [    GEN_W-1:0]            tag_generation_r;
  logic                                tag_hit;
  logic     [   SLOT_W-1:0]            tag_slot;

  // Slot stage
  logic                                slot_valid_r;
  logic                                slot_tag_ok_r;
  logic                                slot_mapped_r;
  logic                                slot_hit_r;
  logic     [   SLOT_W-1:0]            slot_r;
  logic     [    UID_W-1:0]            slot_uid_r;
  logic     [    LBA_W-1:0]            slot_lba_r;
  logic     [    GEN_W-1:0]            slot_generation_r;
  logic                                slot_holds;

  // Answer register
  logic                                rsp_valid_r;
  hvr_rsp_t                            rsp_r;

  // Queue requests
  assign o_hvr_ready = i_enable && !queue_full;
  assign push = i_hvr_valid && o_hvr_ready;

  cfl_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(REQ_W)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_push_data(i_hvr),
      .i_pop      (pop),
      .o_head     (head),
      .o_empty    (queue_empty),
      .o_full     (queue_full),
      .o_count    (queue_count)
  );

  // Answer TAG at once without a key or with an old epoch
  assign head_fails_tag = !i_key_loaded || (head.entry.epoch != i_epoch);
  assign early_pop = i_enable && !queue_empty && head_fails_tag && !i_answer_valid;

  // Find a free context
  always_comb begin
    free_context = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (!busy_r[index]) begin
        free_context = CONTEXT_W'(index);
      end
    end
  end

  assign context_free = !(&busy_r);

  // Offer the head as a MAC job
  assign o_job_valid = i_enable && !queue_empty && !head_fails_tag && context_free;
  assign o_job_message = mac_message(
      i_nonce, head.lba, head.entry.epoch, head.entry.generation, head.entry.l2p
  );
  assign o_job_id = JOB_ID_W'(free_context);
  assign pop = early_pop || i_job_taken;

  // Keep what the checks need while the MAC runs
  assign result = i_mac_valid && !i_mac_id[JOB_ID_W-1];
  assign result_context = i_mac_id[CONTEXT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (i_job_taken) begin
        busy_r[free_context] <= 1'b1;
      end
      if (result) begin
        busy_r[result_context] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_taken) begin
      uid_r[free_context]        <= head.uid;
      lba_r[free_context]        <= head.lba;
      mac_r[free_context]        <= head.entry.mac;
      mapped_r[free_context]     <= head.entry.l2p.kind == L2P_MAPPED;
      generation_r[free_context] <= head.entry.generation;
    end
  end

  // Register the result with its context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result) begin
      tag_mac_r        <= i_mac;
      tag_expect_r     <= mac_r[result_context];
      tag_mapped_r     <= mapped_r[result_context];
      tag_uid_r        <= uid_r[result_context];
      tag_lba_r        <= lba_r[result_context];
      tag_generation_r <= generation_r[result_context];
    end
  end

  // Look up the subregion
  cfl_hmap_cam u_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_active   (i_slot_active),
      .i_subregion(i_slot_subregion),
      .i_key      (tag_lba_r[LBA_W-1-:SUBREGION_W]),
      .o_hit      (tag_hit),
      .o_slot     (tag_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
    end else begin
      slot_valid_r <= tag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_valid_r) begin
      slot_tag_ok_r     <= tag_mac_r == tag_expect_r;
      slot_mapped_r     <= tag_mapped_r;
      slot_hit_r        <= tag_hit;
      slot_r            <= tag_slot;
      slot_uid_r        <= tag_uid_r;
      slot_lba_r        <= tag_lba_r;
      slot_generation_r <= tag_generation_r;
    end
  end

  // Compare the generation and name the first failing check
  assign slot_holds = slot_hit_r && i_slot_active[slot_r] &&
      (i_slot_subregion[slot_r] == slot_lba_r[LBA_W-1-:SUBREGION_W]) &&
      (i_slot_generation[slot_r] == slot_generation_r);

  always_comb begin
    o_check            = '0;
    o_check.uid        = slot_uid_r;
    o_check.slot       = slot_r;
    o_check.subregion  = slot_lba_r[LBA_W-1-:SUBREGION_W];
    o_check.generation = slot_generation_r;
    o_check.offset     = slot_lba_r[SUBREGION_OFS_W-1:0];
    if (!slot_tag_ok_r) begin
      o_check.reason = HFB_TAG;
    end else if (!slot_mapped_r) begin
      o_check.reason = HFB_TYPE;
    end else if (!slot_holds) begin
      o_check.reason = HFB_SUBREGION;
    end else begin
      o_check.reason = HFB_NONE;
    end
  end

  assign o_check_valid = slot_valid_r;
  assign o_idle = (busy_r == '0) && !tag_valid_r && !slot_valid_r;

  // Send answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_answer_valid || early_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_answer_valid) begin
      rsp_r <= i_answer;
    end else if (early_pop) begin
      rsp_r        <= '0;
      rsp_r.uid    <= head.uid;
      rsp_r.reason <= HFB_TAG;
    end
  end

  assign o_hvr_rsp_valid = rsp_valid_r;
  assign o_hvr_rsp = rsp_r;

`ifndef SYNTHESIS
  logic [UNITS-1:0] waiting_r;

  // Track units that wait for an answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      if (rsp_valid_r) begin
        waiting_r[rsp_r.uid] <= 1'b0;
      end
      if (push) begin
        waiting_r[i_hvr.uid] <= 1'b1;
      end
    end
  end

  // Every request gets exactly one answer
  a_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) push |-> !waiting_r[i_hvr.uid] || (rsp_valid_r && (rsp_r.uid == i_hvr.uid)))
  else $error("cfl_hmap_verify: unit %0d asked twice", i_hvr.uid);

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rsp_valid_r |-> waiting_r[rsp_r.uid])
  else $error("cfl_hmap_verify: unit %0d answered without a request", rsp_r.uid);

  // A passing answer carries no reason
  a_pass_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rsp_valid_r |-> rsp_r.pass == (rsp_r.reason == HFB_NONE))
  else $error("cfl_hmap_verify: answer reason and pass disagree");

  // Requests hold until taken
  a_hvr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_hvr_valid && !o_hvr_ready |=> i_hvr_valid && $stable(
      i_hvr
  ))
  else $error("cfl_hmap_verify: verify request changed before it was taken");

  // Jobs and results match busy contexts
  a_job_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_job_taken |-> o_job_valid)
  else $error("cfl_hmap_verify: job taken without an offer");

  a_result_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) result |-> busy_r[result_context])
  else $error("cfl_hmap_verify: MAC result for an idle context");

  // No answer and no job while disabled
  a_enable_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !i_enable |-> !early_pop && !o_job_valid)
  else $error("cfl_hmap_verify: verify started while disabled");
`endif

endmodule
