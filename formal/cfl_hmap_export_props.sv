// Export reorder buffer properties
module cfl_hmap_export_props
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
#(
    parameter  int REORDER = 2,
    parameter  int SIGNS   = 2,
    localparam int PENDING = REORDER,
    localparam int PEND_W  = $clog2(PENDING),
    localparam int L2P_W   = $bits(l2p_t)
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_enable,
    input logic                                     i_stop,
    input logic                                     i_hmc_valid,
    input hmc_req_t                                 i_hmc,
    input logic                                     i_hmr_ready,
    input logic                                     i_key_loaded,
    input logic                                     i_gen_exhausted,
    input logic     [   GEN_W-1:0]                  i_next_generation,
    input logic     [ EPOCH_W-1:0]                  i_epoch,
    input logic     [ NONCE_W-1:0]                  i_nonce,
    input logic     [HM_SLOTS-1:0]                  i_slot_active,
    input logic     [HM_SLOTS-1:0][SUBREGION_W-1:0] i_slot_subregion,
    input logic                                     i_op_ready,
    input logic                                     i_op_done,
    input logic                                     i_xrd_ready,
    input logic                                     i_xrd_answer,
    input logic     [  PEND_W-1:0]                  i_xrd_pick,
    input logic                                     i_job_taken,
    input logic                                     i_verify_result,
    input logic     [JOB_ID_W-1:0]                  i_verify_id,
    input logic     [   MAC_W-1:0]                  i_verify_mac,
    input logic                                     i_exp_tready
);

  localparam int MAC_LATENCY = 2;
  localparam int COUNT_W = EXPORT_COUNT_W + 1;
  localparam int MARK_W = LBA_W;
  localparam int MESSAGE_LBA_LSB = EPOCH_W + GEN_W + L2P_W;

  logic                     hmc_ready;
  logic                     hmr_valid;
  hmc_rsp_t                 hmr;
  logic                     take_generation;
  logic                     op_valid;
  slot_op_t                 op;
  logic                     slot_busy;
  logic                     xrd_valid;
  logic     [    LBA_W-1:0] xrd_lba;
  logic                     xrd_rsp_valid;
  logic     [    LBA_W-1:0] xrd_rsp_lba;
  l2p_t                     xrd_rsp_entry;
  logic                     job_valid;
  logic     [MESSAGE_W-1:0] job_message;
  logic     [ JOB_ID_W-1:0] job_id;
  logic                     mac_valid;
  logic     [ JOB_ID_W-1:0] mac_id;
  logic     [    MAC_W-1:0] mac;
  logic                     exp_tvalid;
  logic     [   BEAT_W-1:0] exp_tdata;
  logic                     exp_tlast;

  cfl_hmap_export #(
      .REORDER(REORDER),
      .SIGNS  (SIGNS)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_stop           (i_stop),
      .i_hmc_valid      (i_hmc_valid),
      .o_hmc_ready      (hmc_ready),
      .i_hmc            (i_hmc),
      .o_hmr_valid      (hmr_valid),
      .i_hmr_ready      (i_hmr_ready),
      .o_hmr            (hmr),
      .i_key_loaded     (i_key_loaded),
      .i_gen_exhausted  (i_gen_exhausted),
      .i_next_generation(i_next_generation),
      .o_take_generation(take_generation),
      .i_epoch          (i_epoch),
      .i_nonce          (i_nonce),
      .i_slot_active    (i_slot_active),
      .i_slot_subregion (i_slot_subregion),
      .o_op_valid       (op_valid),
      .i_op_ready       (i_op_ready),
      .o_op             (op),
      .i_op_done        (i_op_done),
      .o_slot_busy      (slot_busy),
      .o_xrd_valid      (xrd_valid),
      .i_xrd_ready      (i_xrd_ready),
      .o_xrd_lba        (xrd_lba),
      .i_xrd_rsp_valid  (xrd_rsp_valid),
      .i_xrd_rsp_lba    (xrd_rsp_lba),
      .i_xrd_rsp_entry  (xrd_rsp_entry),
      .o_job_valid      (job_valid),
      .i_job_taken      (i_job_taken),
      .o_job_message    (job_message),
      .o_job_id         (job_id),
      .i_mac_valid      (mac_valid),
      .i_mac_id         (mac_id),
      .i_mac            (mac),
      .o_exp_tvalid     (exp_tvalid),
      .i_exp_tready     (i_exp_tready),
      .o_exp_tdata      (exp_tdata),
      .o_exp_tlast      (exp_tlast)
  );

  logic started_r = 1'b0;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Slot operation in flight
  logic op_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_taken_r <= 1'b0;
    end else if (op_valid && i_op_ready) begin
      op_taken_r <= 1'b1;
    end else if (i_op_done) begin
      op_taken_r <= 1'b0;
    end
  end

  // Answer each export read once, in any order, with an entry that depends on its LBA
  logic [PENDING-1:0]            pend_valid_r;
  logic [PENDING-1:0][LBA_W-1:0] pend_lba_r;
  logic [ PEND_W-1:0]            pend_free;
  logic                          pend_full;
  logic                          xrd_fire;

  // Mark each entry with its LBA, and each MAC with the LBA and entry of its message
  function automatic l2p_t entry_of(input logic [LBA_W-1:0] lba);
    return l2p_t'(lba[MARK_W-1:0]);
  endfunction

  always_comb begin
    pend_free = '0;
    pend_full = 1'b1;
    for (int index = PENDING - 1; index >= 0; index--) begin
      if (!pend_valid_r[index]) begin
        pend_free = PEND_W'(index);
        pend_full = 1'b0;
      end
    end
  end

  assign xrd_fire      = xrd_valid && i_xrd_ready;
  assign xrd_rsp_valid = i_xrd_answer && pend_valid_r[i_xrd_pick];
  assign xrd_rsp_lba   = pend_lba_r[i_xrd_pick];
  assign xrd_rsp_entry = entry_of(xrd_rsp_lba);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      if (xrd_rsp_valid) begin
        pend_valid_r[i_xrd_pick] <= 1'b0;
      end
      if (xrd_fire) begin
        pend_valid_r[pend_free] <= 1'b1;
        pend_lba_r[pend_free]   <= xrd_lba;
      end
    end
  end

  // Return each MAC a fixed time after its job, here the entry's LBA and value,
  // with verify results in the free cycles
  logic [MAC_LATENCY-1:0]               pipe_valid_r;
  logic [MAC_LATENCY-1:0][JOB_ID_W-1:0] pipe_id_r;
  logic [MAC_LATENCY-1:0][   MAC_W-1:0] pipe_mac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[MAC_LATENCY-2:0], i_job_taken};
    end
    pipe_id_r <= {pipe_id_r[MAC_LATENCY-2:0], job_id};
    pipe_mac_r <= {
      pipe_mac_r[MAC_LATENCY-2:0],
      MAC_W'({job_message[MESSAGE_LBA_LSB+:MARK_W], job_message[MARK_W-1:0]})
    };
  end

  assign mac_valid = pipe_valid_r[MAC_LATENCY-1] || (i_verify_result && !i_verify_id[JOB_ID_W-1]);
  assign mac_id    = pipe_valid_r[MAC_LATENCY-1] ? pipe_id_r[MAC_LATENCY-1] : i_verify_id;
  assign mac       = pipe_valid_r[MAC_LATENCY-1] ? pipe_mac_r[MAC_LATENCY-1] : i_verify_mac;

  // Count the beats of the export in progress
  logic                   exporting_r;
  logic     [  LBA_W-1:0] base_r;
  logic     [COUNT_W-1:0] beats_r;
  logic                   stopped_r;
  logic                   beat_fire;
  logic     [  LBA_W-1:0] beat_lba;
  hmentry_t               beat;

  assign beat_fire = exp_tvalid && i_exp_tready;
  assign beat      = hmentry_t'(exp_tdata);
  assign beat_lba  = base_r + LBA_W'(beats_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exporting_r <= 1'b0;
      base_r      <= '0;
      beats_r     <= '0;
      stopped_r   <= 1'b0;
    end else begin
      if (i_hmc_valid && hmc_ready) begin
        exporting_r <= i_hmc.op == HMC_EXPORT;
        base_r      <= {i_hmc.subregion, SUBREGION_OFS_W'(0)};
        beats_r     <= '0;
        stopped_r   <= 1'b0;
      end else if (beat_fire) begin
        beats_r <= beats_r + 1'b1;
      end
      if (i_stop) begin
        stopped_r <= 1'b1;
      end
    end
  end

  // Take slot operations and jobs as the interface rules allow. Every slot is
  // free and the nonce is zero, because the beat order depends on neither.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_op_done || op_taken_r);
      assume (!i_job_taken || job_valid);
      assume (i_slot_active == '0);
      assume (i_slot_subregion == '0);
      assume (i_nonce == '0);
    end
  end

  // Beats leave in LBA order, each entry once, with its own value and MAC,
  // and an export that ends OK has sent every entry
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (!xrd_fire || !pend_full);
      assert (!beat_fire || exporting_r);
      assert (!beat_fire || beats_r < COUNT_W'(SUBREGION_LBAS));
      assert (!beat_fire || beat.l2p == entry_of(beat_lba));
      assert (!beat_fire || beat.mac == MAC_W'({beat_lba[MARK_W-1:0], beat_lba[MARK_W-1:0]}));
      assert (!(beat_fire && exp_tlast) || stopped_r || beats_r == COUNT_W'(SUBREGION_LBAS - 1));
      assert (!(hmr_valid && exporting_r && hmr.status == ST_OK)
          || beats_r == COUNT_W'(SUBREGION_LBAS));
    end
  end

  // Invariants that make the proof inductive
  localparam int PTR_W = EXPORT_COUNT_W;
  localparam int ROB_W = $clog2(REORDER);
  localparam int SLOT_SEL_W = $clog2(SIGNS);
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] STATE_IDLE = STATE_W'(0);
  localparam logic [STATE_W-1:0] STATE_DECIDE = STATE_W'(1);
  localparam logic [STATE_W-1:0] STATE_SLOT = STATE_W'(2);
  localparam logic [STATE_W-1:0] STATE_RUN = STATE_W'(3);
  localparam logic [STATE_W-1:0] STATE_RESPOND = STATE_W'(4);

  logic running_r;
  logic [PTR_W-1:0] send_ptr;
  logic [PTR_W-1:0] sign_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [STATE_W-1:0] state;
  logic [PTR_W-1:0] held;

  assign send_ptr = u_dut.send_ptr_r;
  assign sign_ptr = u_dut.sign_ptr_r;
  assign read_ptr = u_dut.read_ptr_r;
  assign state = u_dut.state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (i_hmc_valid && hmc_ready) begin
      running_r <= 1'b0;
    end else if (u_dut.start_run) begin
      running_r <= 1'b1;
    end
  end

  function automatic logic [MAC_W-1:0] mark_mac(input logic [LBA_W-1:0] lba);
    return MAC_W'({lba[MARK_W-1:0], lba[MARK_W-1:0]});
  endfunction

  function automatic logic [PTR_W-1:0] rob_ptr(input int index, input logic [PTR_W-1:0] send);
    logic [ROB_W-1:0] offset;
    offset = ROB_W'(index) - send[ROB_W-1:0];
    return send + PTR_W'(offset);
  endfunction

  function automatic logic [PTR_W-1:0] sign_slot_ptr(input logic [SLOT_SEL_W-1:0] slot,
                                                     input logic [PTR_W-1:0] send);
    logic [SLOT_SEL_W-1:0] offset;
    offset = slot - send[SLOT_SEL_W-1:0];
    return send + PTR_W'(offset);
  endfunction

  always_comb begin
    held = PTR_W'(u_dut.xrd_valid_r);
    for (int index = 0; index < REORDER; index++) begin
      held = held + PTR_W'(u_dut.rob_valid_r[index]) + PTR_W'(pend_valid_r[index]);
    end
  end

  logic [PTR_W-1:0] signing;
  always_comb begin
    signing = '0;
    for (int slot = 0; slot < SIGNS; slot++) begin
      signing = signing + PTR_W'(u_dut.signed_r[slot]);
    end
    for (int stage = 0; stage < MAC_LATENCY; stage++) begin
      signing = signing + PTR_W'(pipe_valid_r[stage]);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (state <= STATE_RESPOND);
      assert (beats_r <= COUNT_W'(SUBREGION_LBAS));
      assert (state == STATE_RUN || send_ptr == sign_ptr);
      assert (base_r[SUBREGION_OFS_W-1:0] == '0);
      assert (state == STATE_IDLE || base_r == {u_dut.cmd_r.subregion, SUBREGION_OFS_W'(0)});
      assert (!(state == STATE_DECIDE || state == STATE_SLOT) || (beats_r == '0 && !running_r));
      assert (send_ptr <= sign_ptr && sign_ptr <= read_ptr && read_ptr <= PTR_W'(SUBREGION_LBAS));
      assert (read_ptr - send_ptr <= PTR_W'(REORDER) && sign_ptr - send_ptr <= PTR_W'(SIGNS));
      assert (state != STATE_RUN || running_r);
      assert (!running_r || base_r == {u_dut.cmd_r.subregion, SUBREGION_OFS_W'(0)});
      assert (!running_r || exporting_r);
      assert (!running_r || COUNT_W'(send_ptr) == beats_r + COUNT_W'(u_dut.beat_valid_r));
      assert (state == STATE_RUN || (!u_dut.beat_valid_r && !u_dut.xrd_valid_r && pend_valid_r == '0));
      assert (!u_dut.beat_valid_r || (beat.l2p == entry_of(
          beat_lba
      ) && beat.mac == MAC_W'({beat_lba[MARK_W-1:0], beat_lba[MARK_W-1:0]})));
      assert (!(u_dut.beat_valid_r && u_dut.beat_last_r) || stopped_r
          || beats_r == COUNT_W'(SUBREGION_LBAS - 1));
      assert (!u_dut.cut_r || stopped_r);
      assert (PTR_W'(u_dut.outstanding_r) == PTR_W'($countones(pend_valid_r)));
      assert (held == read_ptr - send_ptr);
      assert (signing == sign_ptr - send_ptr);
      assert (!u_dut.xrd_valid_r || (u_dut.xrd_lba_r[SUBREGION_OFS_W-1:0] == SUBREGION_OFS_W'(read_ptr - 1'b1)
          && read_ptr != '0 && !u_dut.rob_valid_r[ROB_W'(read_ptr - 1'b1)]
          && (!running_r || u_dut.xrd_lba_r[LBA_W-1:SUBREGION_OFS_W] == u_dut.cmd_r.subregion)));
      for (int index = 0; index < REORDER; index++) begin
        assert (!u_dut.rob_valid_r[index] || rob_ptr(index, send_ptr) < read_ptr);
        assert (!(rob_ptr(index, send_ptr) < sign_ptr) || u_dut.rob_valid_r[index]);
        assert (!(running_r && u_dut.rob_valid_r[index]) || u_dut.rob_entry_r[index] == entry_of(
            base_r + LBA_W'(rob_ptr(index, send_ptr))
        ));
        assert (!pend_valid_r[index] || (PTR_W'(pend_lba_r[index][SUBREGION_OFS_W-1:0]) >= sign_ptr
            && PTR_W'(pend_lba_r[index][SUBREGION_OFS_W-1:0]) < read_ptr
            && !u_dut.rob_valid_r[ROB_W'(pend_lba_r[index])]
            && !(u_dut.xrd_valid_r && pend_lba_r[index] == u_dut.xrd_lba_r)
            && (!running_r || pend_lba_r[index][LBA_W-1:SUBREGION_OFS_W] == u_dut.cmd_r.subregion)));
        for (int other = 0; other < REORDER; other++) begin
          assert (other == index || !(pend_valid_r[index] && pend_valid_r[other])
              || pend_lba_r[index] != pend_lba_r[other]);
        end
      end
      for (int slot = 0; slot < SIGNS; slot++) begin
        assert (!u_dut.signed_r[slot] || sign_slot_ptr(SLOT_SEL_W'(slot), send_ptr) < sign_ptr);
        assert (!(running_r && u_dut.signed_r[slot]) || u_dut.mac_value_r[slot] == mark_mac(
            base_r + LBA_W'(sign_slot_ptr(SLOT_SEL_W'(slot), send_ptr))
        ));
      end
      for (int stage = 0; stage < MAC_LATENCY; stage++) begin
        assert (!pipe_valid_r[stage] || (pipe_id_r[stage][JOB_ID_W-1] && sign_slot_ptr(
            SLOT_SEL_W'(pipe_id_r[stage]), send_ptr
        ) < sign_ptr && !u_dut.signed_r[SLOT_SEL_W'(pipe_id_r[stage])]));
        assert (!(running_r && pipe_valid_r[stage]) || pipe_mac_r[stage] == mark_mac(
            base_r + LBA_W'(sign_slot_ptr(SLOT_SEL_W'(pipe_id_r[stage]), send_ptr))
        ));
        for (int other = 0; other < MAC_LATENCY; other++) begin
          assert (other == stage || !(pipe_valid_r[stage] && pipe_valid_r[other])
              || pipe_id_r[stage] != pipe_id_r[other]);
        end
      end
      assert (!(state == STATE_RESPOND && exporting_r && !running_r) || u_dut.status_r != ST_OK);
      assert (!(state == STATE_RESPOND && running_r)
          || ((u_dut.status_r == ST_OK) == (send_ptr == PTR_W'(SUBREGION_LBAS))));
      assert (u_dut.hmr_valid_r == (state == STATE_RESPOND));
      assert (state == STATE_IDLE || exporting_r == (u_dut.cmd_r.op == HMC_EXPORT));
    end
  end

endmodule
