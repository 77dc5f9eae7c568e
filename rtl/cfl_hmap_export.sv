// Export and deactivate engine
module cfl_hmap_export
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
#(
    parameter int REORDER = 64,
    parameter int SIGNS   = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_enable,
    input  logic                                      i_stop,
    input  logic                                      i_hmc_valid,
    output logic                                      o_hmc_ready,
    input  hmc_req_t                                  i_hmc,
    output logic                                      o_hmr_valid,
    input  logic                                      i_hmr_ready,
    output hmc_rsp_t                                  o_hmr,
    input  logic                                      i_key_loaded,
    input  logic                                      i_gen_exhausted,
    input  logic     [    GEN_W-1:0]                  i_next_generation,
    output logic                                      o_take_generation,
    input  logic     [  EPOCH_W-1:0]                  i_epoch,
    input  logic     [  NONCE_W-1:0]                  i_nonce,
    input  logic     [ HM_SLOTS-1:0]                  i_slot_active,
    input  logic     [ HM_SLOTS-1:0][SUBREGION_W-1:0] i_slot_subregion,
    output logic                                      o_op_valid,
    input  logic                                      i_op_ready,
    output slot_op_t                                  o_op,
    input  logic                                      i_op_done,
    output logic                                      o_slot_busy,
    output logic                                      o_xrd_valid,
    input  logic                                      i_xrd_ready,
    output logic     [    LBA_W-1:0]                  o_xrd_lba,
    input  logic                                      i_xrd_rsp_valid,
    input  logic     [    LBA_W-1:0]                  i_xrd_rsp_lba,
    input  l2p_t                                      i_xrd_rsp_entry,
    output logic                                      o_job_valid,
    input  logic                                      i_job_taken,
    output logic     [MESSAGE_W-1:0]                  o_job_message,
    output logic     [ JOB_ID_W-1:0]                  o_job_id,
    input  logic                                      i_mac_valid,
    input  logic     [ JOB_ID_W-1:0]                  i_mac_id,
    input  logic     [    MAC_W-1:0]                  i_mac,
    output logic                                      o_exp_tvalid,
    input  logic                                      i_exp_tready,
    output logic     [   BEAT_W-1:0]                  o_exp_tdata,
    output logic                                      o_exp_tlast
);

  localparam int REORDER_W = $clog2(REORDER);
  localparam int SIGN_W = $clog2(SIGNS);
  localparam int OUTSTANDING_W = $clog2(REORDER + 1);
  localparam logic [EXPORT_COUNT_W-1:0] ENTRIES = EXPORT_COUNT_W'(SUBREGION_LBAS);
  localparam logic [EXPORT_COUNT_W-1:0] LAST_ENTRY = EXPORT_COUNT_W'(SUBREGION_LBAS - 1);

  typedef enum logic [2:0] {
    X_IDLE,
    X_DECIDE,
    X_SLOT,
    X_RUN,
    X_RESPOND
  } export_state_e;

  export_state_e                                 state_r;
  hmc_req_t                                      cmd_r;
  hstat_e                                        status_r;
  logic          [        SLOT_W-1:0]            slot_r;
  logic          [         GEN_W-1:0]            generation_r;
  logic          [       EPOCH_W-1:0]            epoch_r;
  logic                                          op_valid_r;
  logic                                          op_taken_r;
  logic                                          cut_r;
  logic                                          stop;
  logic                                          accept;

  // Slot choice
  logic                                          hit;
  logic          [        SLOT_W-1:0]            hit_slot;
  logic                                          free_any;
  logic          [        SLOT_W-1:0]            free_slot;

  // Entry pointers, counted from the first LBA of the subregion
  logic          [EXPORT_COUNT_W-1:0]            read_ptr_r;
  logic          [EXPORT_COUNT_W-1:0]            sign_ptr_r;
  logic          [EXPORT_COUNT_W-1:0]            send_ptr_r;
  logic          [EXPORT_COUNT_W-1:0]            read_ahead;
  logic          [EXPORT_COUNT_W-1:0]            sign_ahead;
  logic          [EXPORT_COUNT_W-1:0]            send_next;
  logic                                          start_run;

  // Reads and reorder buffer
  logic                                          xrd_valid_r;
  logic          [         LBA_W-1:0]            xrd_lba_r;
  logic                                          xrd_load;
  logic                                          xrd_sent;
  logic          [ OUTSTANDING_W-1:0]            outstanding_r;
  logic          [       REORDER-1:0]            rob_valid_r;
  l2p_t          [       REORDER-1:0]            rob_entry_r;
  logic          [     REORDER_W-1:0]            answer_index;
  logic          [     REORDER_W-1:0]            sign_index;
  logic          [     REORDER_W-1:0]            send_index;

  // Signs and beats
  logic          [         SIGNS-1:0]            signed_r;
  logic          [         SIGNS-1:0][MAC_W-1:0] mac_value_r;
  logic                                          sign_result;
  logic          [        SIGN_W-1:0]            result_sign;
  logic          [        SIGN_W-1:0]            sign_slot;
  logic          [        SIGN_W-1:0]            send_slot;
  logic                                          beat_valid_r;
  hmentry_t                                      beat_r;
  logic                                          beat_last_r;
  logic                                          beat_room;
  logic                                          beat_ready;
  logic                                          beat_load;
  logic                                          beat_final;
  logic                                          finished;

  // Response
  logic                                          hmr_valid_r;

  // Take one command at a time
  assign o_hmc_ready = i_enable && (state_r == X_IDLE);
  assign accept = i_hmc_valid && o_hmc_ready;
  assign stop = i_stop || cut_r;

  // Find the subregion's slot and the lowest free slot
  cfl_hmap_cam u_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_active   (i_slot_active),
      .i_subregion(i_slot_subregion),
      .i_key      (cmd_r.subregion),
      .o_hit      (hit),
      .o_slot     (hit_slot)
  );

  always_comb begin
    free_slot = '0;
    for (int slot = HM_SLOTS - 1; slot >= 0; slot--) begin
      if (!i_slot_active[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  assign free_any = !(&i_slot_active);

  // A rotation ends the key's generations, so the decision checks the key
  // before the slots, and an export granted a slot takes its generation.
  assign o_take_generation = (state_r == X_DECIDE) && (cmd_r.op == HMC_EXPORT) &&
      i_key_loaded && !i_gen_exhausted && (hit || free_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= X_IDLE;
      op_valid_r  <= 1'b0;
      op_taken_r  <= 1'b0;
      hmr_valid_r <= 1'b0;
      cut_r       <= 1'b0;
    end else begin
      case (state_r)
        X_IDLE: begin
          cut_r <= 1'b0;
          if (accept) begin
            state_r <= X_DECIDE;
          end
        end
        X_DECIDE: begin
          if (cmd_r.op == HMC_DEACTIVATE) begin
            if (hit) begin
              op_valid_r <= 1'b1;
              state_r    <= X_SLOT;
            end else begin
              hmr_valid_r <= 1'b1;
              state_r     <= X_RESPOND;
            end
          end else if (o_take_generation) begin
            op_valid_r <= 1'b1;
            state_r    <= X_SLOT;
          end else begin
            hmr_valid_r <= 1'b1;
            state_r     <= X_RESPOND;
          end
        end
        X_SLOT: begin
          if (op_valid_r && i_op_ready) begin
            op_valid_r <= 1'b0;
            op_taken_r <= 1'b1;
          end
          if (op_taken_r && i_op_done) begin
            op_taken_r <= 1'b0;
            if (cmd_r.op == HMC_DEACTIVATE) begin
              hmr_valid_r <= 1'b1;
              state_r     <= X_RESPOND;
            end else begin
              state_r <= X_RUN;
            end
          end
        end
        X_RUN: begin
          if (i_stop) begin
            cut_r <= 1'b1;
          end
          if (finished) begin
            hmr_valid_r <= 1'b1;
            state_r     <= X_RESPOND;
          end
        end
        default: begin
          if (i_hmr_ready) begin
            hmr_valid_r <= 1'b0;
            state_r     <= X_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cmd_r <= i_hmc;
    end
    if (state_r == X_DECIDE) begin
      slot_r       <= hit ? hit_slot : free_slot;
      generation_r <= i_next_generation;
      epoch_r      <= i_epoch;
      if ((cmd_r.op == HMC_EXPORT) && !o_take_generation) begin
        status_r <= (!i_key_loaded || i_gen_exhausted) ? ST_ROTATE_KEY : ST_NO_SLOT;
      end else begin
        status_r <= ST_OK;
      end
    end else if ((state_r == X_RUN) && finished) begin
      status_r <= (send_ptr_r == ENTRIES) ? ST_OK : ST_ROTATE_KEY;
    end
  end

  // Slot operation
  always_comb begin
    o_op            = '0;
    o_op.slot       = slot_r;
    o_op.subregion  = cmd_r.subregion;
    o_op.generation = generation_r;
    o_op.op         = (cmd_r.op == HMC_DEACTIVATE) ? SOP_FREE : SOP_ACTIVATE;
  end

  assign o_op_valid = op_valid_r;
  assign o_slot_busy = (state_r == X_DECIDE) || (state_r == X_SLOT);
  assign start_run = (state_r == X_SLOT) && op_taken_r && i_op_done && (cmd_r.op == HMC_EXPORT);

  // Read ahead while the reorder buffer has room
  assign read_ahead = read_ptr_r - send_ptr_r;
  assign xrd_sent = xrd_valid_r && i_xrd_ready;
  assign xrd_load = (state_r == X_RUN) && !stop && (read_ptr_r != ENTRIES) &&
      (read_ahead < EXPORT_COUNT_W'(REORDER)) && (!xrd_valid_r || i_xrd_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xrd_valid_r   <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (xrd_load) begin
        xrd_valid_r <= 1'b1;
      end else if (i_xrd_ready) begin
        xrd_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(xrd_sent) - OUTSTANDING_W'(i_xrd_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (xrd_load) begin
      xrd_lba_r <= {cmd_r.subregion, read_ptr_r[SUBREGION_OFS_W-1:0]};
    end
  end

  assign o_xrd_valid = xrd_valid_r;
  assign o_xrd_lba = xrd_lba_r;

  // Place answers by LBA, since answers of different segments can pass
  assign answer_index = i_xrd_rsp_lba[REORDER_W-1:0];
  assign sign_index = sign_ptr_r[REORDER_W-1:0];
  assign send_index = send_ptr_r[REORDER_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rob_valid_r <= '0;
    end else if (start_run) begin
      rob_valid_r <= '0;
    end else begin
      if (beat_load) begin
        rob_valid_r[send_index] <= 1'b0;
      end
      if (i_xrd_rsp_valid) begin
        rob_valid_r[answer_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_xrd_rsp_valid) begin
      rob_entry_r[answer_index] <= i_xrd_rsp_entry;
    end
  end

  // Offer the next entry for signing
  assign sign_ahead = sign_ptr_r - send_ptr_r;
  assign sign_slot = sign_ptr_r[SIGN_W-1:0];
  assign o_job_valid = (state_r == X_RUN) && !stop && (sign_ptr_r != ENTRIES) &&
      rob_valid_r[sign_index] && (sign_ahead < EXPORT_COUNT_W'(SIGNS));
  assign o_job_message = mac_message(
      i_nonce,
      {
        cmd_r.subregion, sign_ptr_r[SUBREGION_OFS_W-1:0]
      },
      epoch_r,
      generation_r,
      rob_entry_r[sign_index]
  );
  assign o_job_id = {1'b1, (JOB_ID_W - 1)'(sign_slot)};

  // Collect MACs, which return in job order
  assign sign_result = i_mac_valid && i_mac_id[JOB_ID_W-1];
  assign result_sign = i_mac_id[SIGN_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      signed_r <= '0;
    end else begin
      if (beat_load) begin
        signed_r[send_slot] <= 1'b0;
      end
      if (sign_result) begin
        signed_r[result_sign] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sign_result) begin
      mac_value_r[result_sign] <= i_mac;
    end
  end

  // Load a beat only once a later sign has started, or as the last. A
  // beat's tlast cannot change once offered, and a rotation may leave the
  // offered beat as the last one sent.
  assign send_slot = send_ptr_r[SIGN_W-1:0];
  assign send_next = send_ptr_r + 1'b1;
  assign beat_final = (send_ptr_r == LAST_ENTRY) || (stop && (send_next == sign_ptr_r));
  assign beat_room = !beat_valid_r || i_exp_tready;
  assign beat_ready = (send_ptr_r != sign_ptr_r) && signed_r[send_slot] &&
      ((send_next != sign_ptr_r) || beat_final);
  assign beat_load = (state_r == X_RUN) && beat_room && beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_last_r  <= 1'b0;
    end else if (beat_load) begin
      beat_valid_r <= 1'b1;
      beat_last_r  <= beat_final;
    end else if (i_exp_tready) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      beat_r.mac        <= mac_value_r[send_slot];
      beat_r.epoch      <= epoch_r;
      beat_r.generation <= generation_r;
      beat_r.l2p        <= rob_entry_r[send_index];
    end
  end

  assign o_exp_tvalid = beat_valid_r;
  assign o_exp_tdata  = beat_r;
  assign o_exp_tlast  = beat_last_r;

  // Advance the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      sign_ptr_r <= '0;
      send_ptr_r <= '0;
    end else if (start_run) begin
      read_ptr_r <= '0;
      sign_ptr_r <= '0;
      send_ptr_r <= '0;
    end else begin
      if (xrd_load) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      if (i_job_taken) begin
        sign_ptr_r <= sign_ptr_r + 1'b1;
      end
      if (beat_load) begin
        send_ptr_r <= send_next;
      end
    end
  end

  // Finish once every signed beat is accepted and every read answered
  assign finished = !beat_valid_r && !xrd_valid_r && (outstanding_r == '0) &&
      ((send_ptr_r == ENTRIES) || (stop && (send_ptr_r == sign_ptr_r)));

  assign o_hmr_valid = hmr_valid_r;
  assign o_hmr.tag = cmd_r.tag;
  assign o_hmr.status = status_r;

`ifndef SYNTHESIS
  // Outputs hold until taken
  a_hmr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hmr_valid && !i_hmr_ready |=> o_hmr_valid && $stable(
      o_hmr
  ))
  else $error("cfl_hmap_export: response changed before it was taken");

  a_xrd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_xrd_valid && !i_xrd_ready |=> o_xrd_valid && $stable(
      o_xrd_lba
  ))
  else $error("cfl_hmap_export: export read changed before it was taken");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_exp_tvalid && !i_exp_tready |=> o_exp_tvalid && $stable(
      o_exp_tdata
  ) && $stable(
      o_exp_tlast
  ))
  else $error("cfl_hmap_export: beat changed before it was taken");

  // Commands wait for the previous response
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hmc_ready |-> !o_hmr_valid)
  else $error("cfl_hmap_export: command taken while a response waits");

  // No sign starts during a rotation or after a cut
  a_no_sign_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) stop |-> !i_job_taken)
  else $error("cfl_hmap_export: sign started during a rotation");

  a_job_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_job_taken |-> o_job_valid)
  else $error("cfl_hmap_export: sign taken without an offer");

  // A beat after the rotation start is an entry already signed
  a_beat_signed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) beat_load |-> (send_ptr_r < sign_ptr_r) && signed_r[send_slot])
  else $error("cfl_hmap_export: beat without a signed entry");

  // Every answer was asked for and lands in an empty entry
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_xrd_rsp_valid |-> outstanding_r != '0)
  else $error("cfl_hmap_export: export read answer without a read");

  a_answer_subregion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_xrd_rsp_valid |-> i_xrd_rsp_lba[LBA_W-1-:SUBREGION_W] == cmd_r.subregion)
  else $error("cfl_hmap_export: export read answer for another subregion");

  a_answer_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_xrd_rsp_valid |-> (EXPORT_COUNT_W'(i_xrd_rsp_lba[SUBREGION_OFS_W-1:0]) - send_ptr_r) <
      read_ahead)
  else $error("cfl_hmap_export: export read answer outside the read window");

  a_answer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_xrd_rsp_valid |-> !rob_valid_r[answer_index])
  else $error("cfl_hmap_export: export read answer overwrites an entry");

  // The last beat carries tlast, and none follows it
  a_tlast_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_exp_tvalid && o_exp_tlast && i_exp_tready |=> !o_exp_tvalid || (state_r != X_RUN))
  else $error("cfl_hmap_export: beat after tlast");

  a_response_after_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (state_r == X_RUN) && finished && (send_ptr_r != '0) |-> beat_last_r)
  else $error("cfl_hmap_export: export ended without tlast");

  // Record each answer by offset and count the beats taken since the run began
  l2p_t [SUBREGION_LBAS-1:0] answered_r;
  logic [EXPORT_COUNT_W-1:0] beats_sent_r;
  logic beat_sent;

  assign beat_sent = o_exp_tvalid && i_exp_tready;

  always_ff @(posedge i_clk) begin
    if (i_xrd_rsp_valid) begin
      answered_r[i_xrd_rsp_lba[SUBREGION_OFS_W-1:0]] <= i_xrd_rsp_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_run) begin
      beats_sent_r <= '0;
    end else if (beat_sent) begin
      beats_sent_r <= beats_sent_r + 1'b1;
    end
  end

  // Beats leave in LBA order, each entry once and with its own answer
  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) beat_sent |-> beats_sent_r < ENTRIES &&
      beat_r.l2p == answered_r[beats_sent_r[SUBREGION_OFS_W-1:0]])
  else $error("cfl_hmap_export: beat %0d out of order", beats_sent_r);

  // An export that ends OK has sent every entry
  a_ok_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hmr_valid && (cmd_r.op == HMC_EXPORT) && (o_hmr.status == ST_OK) |-> beats_sent_r == ENTRIES)
  else $error("cfl_hmap_export: export ended OK after %0d beats", beats_sent_r);

  // Sign results belong to signs in flight
  a_sign_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) sign_result |-> !signed_r[result_sign])
  else $error("cfl_hmap_export: MAC result for a slot already signed");
`endif

endmodule
