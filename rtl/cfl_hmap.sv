// Host-held map
module cfl_hmap
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_hvr_valid,
    output logic                              o_hvr_ready,
    input  hvr_req_t                          i_hvr,
    output logic                              o_hvr_rsp_valid,
    output hvr_rsp_t                          o_hvr_rsp,
    input  logic                              i_hmc_valid,
    output logic                              o_hmc_ready,
    input  hmc_req_t                          i_hmc,
    output logic                              o_hmr_valid,
    input  logic                              i_hmr_ready,
    output hmc_rsp_t                          o_hmr,
    output logic                              o_hint_valid,
    input  logic                              i_hint_ready,
    output logic       [     SUBREGION_W-1:0] o_hint_subregion,
    input  logic                              i_dirty_valid,
    output logic                              o_dirty_ready,
    input  logic       [           LBA_W-1:0] i_dirty_lba,
    output logic                              o_xrd_valid,
    input  logic                              i_xrd_ready,
    output logic       [           LBA_W-1:0] o_xrd_lba,
    input  logic                              i_xrd_rsp_valid,
    input  logic       [           LBA_W-1:0] i_xrd_rsp_lba,
    input  l2p_t                              i_xrd_rsp_entry,
    output logic                              o_hjoin_valid,
    input  logic                              i_epoch,
    output logic                              o_exp_tvalid,
    input  logic                              i_exp_tready,
    output logic       [          BEAT_W-1:0] o_exp_tdata,
    output logic                              o_exp_tlast,
    input  logic                              i_rotate_valid,
    output logic                              o_rotate_ready,
    input  logic       [           KEY_W-1:0] i_stage_key,
    input  logic       [         NONCE_W-1:0] i_stage_nonce,
    output key_state_e                        o_key_state,
    output logic       [         EPOCH_W-1:0] o_epoch,
    output logic       [           GEN_W-1:0] o_generation,
    output logic                              o_gen_exhausted,
    input  logic       [HINT_THRESHOLD_W-1:0] i_hint_threshold
);

  localparam int PIPES = 4;

  typedef enum logic [2:0] {
    ROT_IDLE,
    ROT_DRAIN,
    ROT_FREE,
    ROT_REKEY,
    ROT_WAIT
  } rotate_state_e;

  // Key, epoch and generations
  logic                                           run_r;
  rotate_state_e                                  rotate_state_r;
  key_state_e                                     key_state_r;
  logic          [    KEY_W-1:0]                  staged_key_r;
  logic          [  NONCE_W-1:0]                  staged_nonce_r;
  logic          [  NONCE_W-1:0]                  nonce_r;
  logic          [  EPOCH_W-1:0]                  epoch_r;
  logic          [    GEN_W-1:0]                  next_generation_r;
  logic                                           gen_exhausted_r;
  logic                                           rotating;
  logic                                           rotate_take;
  logic                                           key_loaded;
  logic                                           take_generation;
  logic                                           enable;

  // MAC jobs
  logic                                           mac_job_valid;
  logic                                           mac_job_ready;
  logic          [MESSAGE_W-1:0]                  mac_job_message;
  logic          [ JOB_ID_W-1:0]                  mac_job_id;
  logic                                           mac_valid;
  logic          [ JOB_ID_W-1:0]                  mac_id;
  logic          [    MAC_W-1:0]                  mac;
  logic                                           mac_idle;
  logic                                           rekey_valid;
  logic                                           rekey_ready;
  logic                                           rekey_done;
  logic                                           verify_job_valid;
  logic                                           verify_job_taken;
  logic          [MESSAGE_W-1:0]                  verify_job_message;
  logic          [ JOB_ID_W-1:0]                  verify_job_id;
  logic                                           sign_job_valid;
  logic                                           sign_job_taken;
  logic          [MESSAGE_W-1:0]                  sign_job_message;
  logic          [ JOB_ID_W-1:0]                  sign_job_id;

  // Between verify, slots and export
  logic                                           verify_idle;
  logic                                           check_valid;
  hcheck_t                                        check;
  logic                                           checks_idle;
  logic                                           answer_valid;
  hvr_rsp_t                                       answer;
  logic          [ HM_SLOTS-1:0]                  slot_active;
  logic          [ HM_SLOTS-1:0][SUBREGION_W-1:0] slot_subregion;
  logic          [ HM_SLOTS-1:0][      GEN_W-1:0] slot_generation;
  logic                                           export_op_valid;
  slot_op_t                                       export_op;
  logic                                           export_slot_busy;
  logic                                           op_valid;
  logic                                           op_ready;
  slot_op_t                                       op;
  logic                                           op_done;

  // Leave reset with every ready low for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Rotate the key. Verifies and signs already started finish under the
  // old key, every slot is freed, and only then do the new midstates form.
  assign rotating = rotate_state_r != ROT_IDLE;
  assign o_rotate_ready = run_r && !rotating;
  assign rotate_take = i_rotate_valid && o_rotate_ready;
  assign rekey_valid = rotate_state_r == ROT_REKEY;
  assign key_loaded = key_state_r == KEY_LOADED;
  assign enable = run_r && !rotating;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_state_r <= ROT_IDLE;
      key_state_r    <= KEY_UNSET;
      epoch_r        <= '0;
    end else begin
      case (rotate_state_r)
        ROT_IDLE: begin
          if (rotate_take) begin
            key_state_r    <= KEY_ROTATING;
            rotate_state_r <= ROT_DRAIN;
          end
        end
        ROT_DRAIN: begin
          if (mac_idle && verify_idle && checks_idle && !export_slot_busy) begin
            rotate_state_r <= ROT_FREE;
          end
        end
        ROT_FREE: begin
          if (op_ready) begin
            rotate_state_r <= ROT_REKEY;
          end
        end
        ROT_REKEY: begin
          if (rekey_ready) begin
            rotate_state_r <= ROT_WAIT;
          end
        end
        default: begin
          if (rekey_done) begin
            key_state_r    <= KEY_LOADED;
            epoch_r        <= epoch_r + 1'b1;
            rotate_state_r <= ROT_IDLE;
          end
        end
      endcase
    end
  end

  // Copy the staged key and nonce when the rotation starts
  always_ff @(posedge i_clk) begin
    if (rotate_take) begin
      staged_key_r   <= i_stage_key;
      staged_nonce_r <= i_stage_nonce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonce_r <= '0;
    end else if ((rotate_state_r == ROT_WAIT) && rekey_done) begin
      nonce_r <= staged_nonce_r;
    end
  end

  // Hand out generations, restarting at 1 with each key
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_generation_r <= '0;
      gen_exhausted_r   <= 1'b0;
    end else if ((rotate_state_r == ROT_WAIT) && rekey_done) begin
      next_generation_r <= GEN_W'(1);
      gen_exhausted_r   <= 1'b0;
    end else if (take_generation) begin
      next_generation_r <= next_generation_r + 1'b1;
      if (next_generation_r == '1) begin
        gen_exhausted_r <= 1'b1;
      end
    end
  end

  assign o_key_state = key_state_r;
  assign o_epoch = epoch_r;
  assign o_generation = next_generation_r;
  assign o_gen_exhausted = gen_exhausted_r;

  // Offer a job only to a free pipe, verifies ahead of signs
  assign mac_job_valid = mac_job_ready && (verify_job_valid || sign_job_valid);
  assign mac_job_message = verify_job_valid ? verify_job_message : sign_job_message;
  assign mac_job_id = verify_job_valid ? verify_job_id : sign_job_id;
  assign verify_job_taken = mac_job_ready && verify_job_valid;
  assign sign_job_taken = mac_job_ready && !verify_job_valid && sign_job_valid;

  cfl_hmap_mac #(
      .PIPES(PIPES),
      .ID_W (JOB_ID_W)
  ) u_mac (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (mac_job_valid),
      .o_job_ready  (mac_job_ready),
      .i_job_message(mac_job_message),
      .i_job_id     (mac_job_id),
      .o_mac_valid  (mac_valid),
      .o_mac_id     (mac_id),
      .o_mac        (mac),
      .o_idle       (mac_idle),
      .i_rekey_valid(rekey_valid),
      .o_rekey_ready(rekey_ready),
      .i_rekey_key  (staged_key_r),
      .o_rekey_done (rekey_done)
  );

  // Verify requests
  cfl_hmap_verify u_verify (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable),
      .i_hvr_valid      (i_hvr_valid),
      .o_hvr_ready      (o_hvr_ready),
      .i_hvr            (i_hvr),
      .o_hvr_rsp_valid  (o_hvr_rsp_valid),
      .o_hvr_rsp        (o_hvr_rsp),
      .i_key_loaded     (key_loaded),
      .i_epoch          (epoch_r),
      .i_nonce          (nonce_r),
      .o_job_valid      (verify_job_valid),
      .i_job_taken      (verify_job_taken),
      .o_job_message    (verify_job_message),
      .o_job_id         (verify_job_id),
      .i_mac_valid      (mac_valid),
      .i_mac_id         (mac_id),
      .i_mac            (mac),
      .i_slot_active    (slot_active),
      .i_slot_subregion (slot_subregion),
      .i_slot_generation(slot_generation),
      .o_check_valid    (check_valid),
      .o_check          (check),
      .i_answer_valid   (answer_valid),
      .i_answer         (answer),
      .o_idle           (verify_idle)
  );

  // Slot operations come from the export engine, or from a rotation once
  // the engine holds no command between acceptance and its slot update
  assign op_valid = export_op_valid || (rotate_state_r == ROT_FREE);
  always_comb begin
    op = export_op;
    if (!export_op_valid) begin
      op    = '0;
      op.op = SOP_FREE_ALL;
    end
  end

  // Slots, dirty bitmaps and hints
  cfl_hmap_dirty u_dirty (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (run_r),
      .i_dirty_valid    (i_dirty_valid),
      .o_dirty_ready    (o_dirty_ready),
      .i_dirty_lba      (i_dirty_lba),
      .i_check_valid    (check_valid),
      .i_check          (check),
      .o_checks_idle    (checks_idle),
      .o_answer_valid   (answer_valid),
      .o_answer         (answer),
      .o_hjoin_valid    (o_hjoin_valid),
      .i_epoch          (i_epoch),
      .i_op_valid       (op_valid),
      .o_op_ready       (op_ready),
      .i_op             (op),
      .o_op_done        (op_done),
      .o_slot_active    (slot_active),
      .o_slot_subregion (slot_subregion),
      .o_slot_generation(slot_generation),
      .o_hint_valid     (o_hint_valid),
      .i_hint_ready     (i_hint_ready),
      .o_hint_subregion (o_hint_subregion),
      .i_hint_threshold (i_hint_threshold)
  );

  // Exports and deactivations
  cfl_hmap_export u_export (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable),
      .i_stop           (rotating),
      .i_hmc_valid      (i_hmc_valid),
      .o_hmc_ready      (o_hmc_ready),
      .i_hmc            (i_hmc),
      .o_hmr_valid      (o_hmr_valid),
      .i_hmr_ready      (i_hmr_ready),
      .o_hmr            (o_hmr),
      .i_key_loaded     (key_loaded),
      .i_gen_exhausted  (gen_exhausted_r),
      .i_next_generation(next_generation_r),
      .o_take_generation(take_generation),
      .i_epoch          (epoch_r),
      .i_nonce          (nonce_r),
      .i_slot_active    (slot_active),
      .i_slot_subregion (slot_subregion),
      .o_op_valid       (export_op_valid),
      .i_op_ready       (op_ready),
      .o_op             (export_op),
      .i_op_done        (op_done),
      .o_slot_busy      (export_slot_busy),
      .o_xrd_valid      (o_xrd_valid),
      .i_xrd_ready      (i_xrd_ready),
      .o_xrd_lba        (o_xrd_lba),
      .i_xrd_rsp_valid  (i_xrd_rsp_valid),
      .i_xrd_rsp_lba    (i_xrd_rsp_lba),
      .i_xrd_rsp_entry  (i_xrd_rsp_entry),
      .o_job_valid      (sign_job_valid),
      .i_job_taken      (sign_job_taken),
      .o_job_message    (sign_job_message),
      .o_job_id         (sign_job_id),
      .i_mac_valid      (mac_valid),
      .i_mac_id         (mac_id),
      .i_mac            (mac),
      .o_exp_tvalid     (o_exp_tvalid),
      .i_exp_tready     (i_exp_tready),
      .o_exp_tdata      (o_exp_tdata),
      .o_exp_tlast      (o_exp_tlast)
  );

`ifndef SYNTHESIS
  // Every ready is low in reset
  a_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |=> !(o_hvr_ready || o_hmc_ready || o_dirty_ready || o_rotate_ready))
  else $error("cfl_hmap: ready high in reset");

  // No verify, sign or command starts during a rotation
  a_rotation_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rotating |-> !mac_job_valid && !o_hvr_ready && !o_hmc_ready)
  else $error("cfl_hmap: work started during a rotation");

  // The new key forms on idle pipes with every slot free
  a_rekey_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rekey_valid && rekey_ready |-> mac_idle && (slot_active == '0))
  else $error("cfl_hmap: rekey with work in flight");

  // Slot operations never meet
  a_op_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(export_op_valid && (rotate_state_r == ROT_FREE)))
  else $error("cfl_hmap: export and rotation slot operations at once");

  // Jobs go to a ready pipe only
  a_job_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) mac_job_valid |-> mac_job_ready)
  else $error("cfl_hmap: job offered to a busy MAC");

  // A join is followed by its passing answer
  a_join_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_hjoin_valid |=> o_hvr_rsp_valid && o_hvr_rsp.pass)
  else $error("cfl_hmap: epoch join without a passing answer");

  // The epoch moves only at the end of a rotation. Skip the edge after a reset
  // edge, where the previous sample still holds the epoch from before the clear.
  a_epoch_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $past(
      i_rst_n
  ) && epoch_r != $past(
      epoch_r
  ) |-> $past(
      rotate_state_r == ROT_WAIT
  ))
  else $error("cfl_hmap: epoch changed outside a rotation");

  // Rotation requests hold until taken
  a_rotate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_rotate_valid && !o_rotate_ready |=> i_rotate_valid)
  else $error("cfl_hmap: rotate request dropped before it was taken");
`endif

endmodule
