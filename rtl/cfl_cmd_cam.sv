// Command unit table and hazard CAM
module cfl_cmd_cam
  import cfl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Units from the splitter
    input  logic               i_ins_valid,
    output logic               o_ins_ready,
    input  hop_e               i_ins_op,
    input  logic [  TAG_W-1:0] i_ins_tag,
    input  logic [  LBA_W-1:0] i_ins_lba,
    input  logic [HSLOT_W-1:0] i_ins_slot,

    // Map unit requests, responses, wakes and epoch leaves
    output logic              o_ureq_valid,
    input  logic              i_ureq_ready,
    output mreq_t             o_ureq,
    input  logic              i_ursp_valid,
    input  mrsp_t             i_ursp,
    input  logic              i_wake_valid,
    input  logic  [WBI_W-1:0] i_wake_wbi,
    output logic              o_eleave_valid,
    output logic              o_eleave_epoch,

    // Write-buffer allocation
    output logic               o_wba_valid,
    input  logic               i_wba_ready,
    output logic [  LBA_W-1:0] o_wba_lba,
    output logic [HSLOT_W-1:0] o_wba_slot,
    input  logic [  WBI_W-1:0] i_wb_index,

    // Pads for parked reads
    output logic             o_pad_valid,
    input  logic             i_pad_ready,
    output logic [WBI_W-1:0] o_pad_wbi,

    // Host reads
    output logic      o_hrd_valid,
    input  logic      i_hrd_ready,
    output hrd_req_t  o_hrd,
    input  logic      i_hrd_done_valid,
    input  hrd_done_t i_hrd_done,

    // Completed units
    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic             o_done_integrity,
    output logic             o_done_media,

    // Unit events
    output logic o_evt_integrity,
    output logic o_evt_read_fail,
    output logic o_evt_write_unit,
    output logic o_evt_read_unit,
    output logic o_evt_fallback_disabled
);

  localparam int ENTRIES = CAM_ENTRIES;

  localparam int UNIT_STATES = 13;
  localparam int UNIT_STATE_W = $clog2(UNIT_STATES);
  localparam int UNIT_RESULTS = 4;
  localparam int UNIT_RESULT_W = $clog2(UNIT_RESULTS);

  typedef enum logic [UNIT_STATE_W-1:0] {
    UNIT_FREE,
    UNIT_WAIT,
    UNIT_ALLOC,
    UNIT_ALLOC_ISSUE,
    UNIT_REQUEST,
    UNIT_REQUEST_ISSUE,
    UNIT_MAPPING,
    UNIT_PARKED,
    UNIT_READ,
    UNIT_READ_ISSUE,
    UNIT_READING,
    UNIT_DONE,
    UNIT_RETIRE
  } unit_state_e;

  typedef enum logic [UNIT_RESULT_W-1:0] {
    RESULT_OK,
    RESULT_LOST,
    RESULT_READ_FAIL,
    RESULT_INTEGRITY
  } unit_result_e;

  typedef struct packed {
    logic [UID_W-1:0]   uid;
    logic [LBA_W-1:0]   lba;
    logic [HSLOT_W-1:0] slot;
  } wba_t;

  // Unit table
  unit_state_e                state_r                 [ENTRIES];
  unit_state_e                state_nxt               [ENTRIES];
  logic         [ENTRIES-1:0] dep_r                   [ENTRIES];
  logic         [ENTRIES-1:0] dep_nxt                 [ENTRIES];
  logic         [ENTRIES-1:0] pad_r;
  logic         [ENTRIES-1:0] pad_nxt;
  hop_e                       op_r                    [ENTRIES];
  logic         [  TAG_W-1:0] tag_r                   [ENTRIES];
  logic         [  LBA_W-1:0] lba_r                   [ENTRIES];
  logic         [HSLOT_W-1:0] slot_r                  [ENTRIES];
  logic         [  WBI_W-1:0] wbi_r                   [ENTRIES];
  ppa_t                       ppa_r                   [ENTRIES];
  logic         [ENTRIES-1:0] zero_r;
  logic         [ENTRIES-1:0] joined_r;
  logic         [ENTRIES-1:0] epoch_r;
  unit_result_e               result_r                [ENTRIES];

  // State decode
  logic         [ENTRIES-1:0] free;
  logic         [ENTRIES-1:0] active;
  logic         [ENTRIES-1:0] writer;
  logic         [ENTRIES-1:0] ordered;
  logic         [ENTRIES-1:0] parked;
  logic         [ENTRIES-1:0] retiring;
  logic         [ENTRIES-1:0] completed;
  logic         [ENTRIES-1:0] alloc_request;
  logic         [ENTRIES-1:0] ureq_request;
  logic         [ENTRIES-1:0] read_request;
  logic         [ENTRIES-1:0] retire_request;

  // Insert
  logic                       insert;
  logic                       insert_writer;
  logic                       free_any;
  logic         [ENTRIES-1:0] free_grant;
  logic         [ENTRIES-1:0] insert_grant;
  logic         [ENTRIES-1:0] conflict;

  // Registered map and flash inputs
  logic                       ursp_valid_r;
  mrsp_t                      ursp_r;
  logic                       wake_valid_r;
  logic         [  WBI_W-1:0] wake_wbi_r;
  logic                       hrd_done_valid_r;
  hrd_done_t                  hrd_done_r;
  logic         [ENTRIES-1:0] ursp_hit;
  logic         [ENTRIES-1:0] wake_hit;
  logic         [ENTRIES-1:0] hrd_done_hit;
  logic                       ursp_wakes_itself;
  logic                       hrd_oob_bad;
  unit_result_e               hrd_result;

  // Write-buffer allocation path
  wba_t                       wba_payload;
  wba_t                       wba;
  logic         [ENTRIES-1:0] alloc_picked;
  logic         [  UID_W-1:0] alloc_pick_index;
  logic                       wba_fire;

  // Unit request path
  logic         [ENTRIES-1:0] ureq_picked;
  logic         [  UID_W-1:0] ureq_pick_index;
  mreq_t                      ureq_payload;
  logic                       ureq_fire;

  // Host read path
  logic         [ENTRIES-1:0] read_picked;
  logic         [  UID_W-1:0] read_pick_index;
  hrd_req_t                   hrd_payload;
  logic                       hrd_fire;

  // Pad path
  logic         [ENTRIES-1:0] pad_picked;
  logic         [  UID_W-1:0] pad_pick_index;

  // Retire path
  logic                       retire_any;
  logic         [ENTRIES-1:0] retire_grant;
  logic         [  UID_W-1:0] retire_index;
  logic                       retire_valid_r;
  logic         [  UID_W-1:0] retire_index_r;
  hop_e                       retire_op;
  unit_result_e               retire_result;
  logic                       done_valid_r;
  logic         [  TAG_W-1:0] done_tag_r;
  logic                       done_integrity_r;
  logic                       done_media_r;
  logic                       eleave_valid_r;
  logic                       eleave_epoch_r;
  logic                       evt_integrity_r;
  logic                       evt_read_fail_r;
  logic                       evt_write_unit_r;
  logic                       evt_read_unit_r;
  logic                       evt_fallback_disabled_r;

  // Decode entry states
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = state_r[entry] == UNIT_FREE;
      active[entry] = !(state_r[entry] inside {UNIT_FREE, UNIT_DONE, UNIT_RETIRE});
      writer[entry] = op_r[entry] inside {HOP_WRITE, HOP_UNMAP};
      ordered[entry] = dep_r[entry] == '0;
      parked[entry] = state_r[entry] == UNIT_PARKED;
      retiring[entry] = state_r[entry] == UNIT_RETIRE;
      completed[entry] = state_r[entry] inside {UNIT_DONE, UNIT_RETIRE};
      alloc_request[entry] = state_r[entry] == UNIT_ALLOC;
      ureq_request[entry] = state_r[entry] == UNIT_REQUEST;
      read_request[entry] = state_r[entry] == UNIT_READ;
      retire_request[entry] = state_r[entry] == UNIT_DONE;
    end
  end

  // Pick a free entry
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_free_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(free),
      .i_advance(insert),
      .o_valid  (free_any),
      .o_grant  (free_grant)
  );

  assign o_ins_ready = free_any;
  assign insert = i_ins_valid && free_any;
  assign insert_grant = insert ? free_grant : '0;
  assign insert_writer = i_ins_op inside {HOP_WRITE, HOP_UNMAP};

  // Compare the new unit with every live unit
  // Completed units are left out because their effect is already visible.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      conflict[entry] = active[entry] && (lba_r[entry] == i_ins_lba)
          && (writer[entry] || insert_writer);
    end
  end

  // Update the dependency matrix
  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      dep_nxt[row] = dep_r[row] & ~completed;
      if (insert_grant[row]) begin
        dep_nxt[row] = conflict;
      end
    end
  end

  // Register map and flash inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ursp_valid_r <= 1'b0;
      wake_valid_r <= 1'b0;
      hrd_done_valid_r <= 1'b0;
    end else begin
      ursp_valid_r <= i_ursp_valid;
      wake_valid_r <= i_wake_valid;
      hrd_done_valid_r <= i_hrd_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ursp_r <= i_ursp;
    wake_wbi_r <= i_wake_wbi;
    hrd_done_r <= i_hrd_done;
  end

  // Match responses, wakes and read completions
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ursp_hit[entry] = ursp_valid_r && (ursp_r.uid == UID_W'(entry));
      wake_hit[entry] = wake_valid_r && parked[entry] && (wbi_r[entry] == wake_wbi_r);
      hrd_done_hit[entry] = hrd_done_valid_r && (hrd_done_r.uid == UID_W'(entry));
    end
  end

  // A wake in the same cycle as the park goes straight back to the map
  assign ursp_wakes_itself = wake_valid_r && (wake_wbi_r == ursp_r.entry.value[WBI_W-1:0]);

  // Check a finished host read
  assign hrd_oob_bad = !zero_r[hrd_done_r.uid]
      && ((hrd_done_r.oob.kind != OOB_DATA) || (hrd_done_r.oob.lba != lba_r[hrd_done_r.uid]));

  always_comb begin
    hrd_result = RESULT_OK;
    if (hrd_done_r.fail) begin
      hrd_result = RESULT_READ_FAIL;
    end else if (hrd_oob_bad) begin
      hrd_result = RESULT_INTEGRITY;
    end
  end

  // Write-buffer allocation path
  assign wba_payload.uid  = alloc_pick_index;
  assign wba_payload.lba  = lba_r[alloc_pick_index];
  assign wba_payload.slot = slot_r[alloc_pick_index];

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(wba_t))
  ) u_alloc_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (alloc_request),
      .o_picked      (alloc_picked),
      .o_pick_index  (alloc_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(wba_payload),
      .o_valid       (o_wba_valid),
      .i_ready       (i_wba_ready),
      .o_payload     (wba)
  );

  assign wba_fire   = o_wba_valid && i_wba_ready;
  assign o_wba_lba  = wba.lba;
  assign o_wba_slot = wba.slot;

  // Unit request path
  always_comb begin
    ureq_payload.uid = ureq_pick_index;
    ureq_payload.lba = lba_r[ureq_pick_index];
    ureq_payload.wbi = '0;
    case (op_r[ureq_pick_index])
      HOP_WRITE: begin
        ureq_payload.op  = MREQ_WRITE;
        ureq_payload.wbi = wbi_r[ureq_pick_index];
      end
      HOP_UNMAP: ureq_payload.op = MREQ_UNMAP;
      default:   ureq_payload.op = MREQ_LOOKUP;
    endcase
  end

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(mreq_t))
  ) u_ureq_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (ureq_request),
      .o_picked      (ureq_picked),
      .o_pick_index  (ureq_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(ureq_payload),
      .o_valid       (o_ureq_valid),
      .i_ready       (i_ureq_ready),
      .o_payload     (o_ureq)
  );

  assign ureq_fire = o_ureq_valid && i_ureq_ready;

  // Host read path
  assign hrd_payload.uid = read_pick_index;
  assign hrd_payload.ppa = ppa_r[read_pick_index];
  assign hrd_payload.slot = slot_r[read_pick_index];
  assign hrd_payload.zero = zero_r[read_pick_index];

  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W ($bits(hrd_req_t))
  ) u_read_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (read_request),
      .o_picked      (read_picked),
      .o_pick_index  (read_pick_index),
      .i_pick_keep   (1'b1),
      .i_pick_payload(hrd_payload),
      .o_valid       (o_hrd_valid),
      .i_ready       (i_hrd_ready),
      .o_payload     (o_hrd)
  );

  assign hrd_fire = o_hrd_valid && i_hrd_ready;

  // Pad path
  // A pick whose unit has woken in the meantime is dropped, because its entry is programmed.
  cfl_cmd_issue #(
      .REQUESTERS(ENTRIES),
      .PAYLOAD_W (WBI_W)
  ) u_pad_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (pad_r),
      .o_picked      (pad_picked),
      .o_pick_index  (pad_pick_index),
      .i_pick_keep   (parked[pad_pick_index]),
      .i_pick_payload(wbi_r[pad_pick_index]),
      .o_valid       (o_pad_valid),
      .i_ready       (i_pad_ready),
      .o_payload     (o_pad_wbi)
  );

  // Retire path
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_retire_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(retire_request),
      .i_advance(retire_any),
      .o_valid  (retire_any),
      .o_grant  (retire_grant)
  );

  cfl_cmd_encode #(
      .WIDTH(ENTRIES)
  ) u_retire_encode (
      .i_onehot(retire_grant),
      .o_index (retire_index)
  );

  assign retire_op = op_r[retire_index_r];
  assign retire_result = result_r[retire_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
      eleave_valid_r <= 1'b0;
      evt_integrity_r <= 1'b0;
      evt_read_fail_r <= 1'b0;
      evt_write_unit_r <= 1'b0;
      evt_read_unit_r <= 1'b0;
      evt_fallback_disabled_r <= 1'b0;
    end else begin
      retire_valid_r <= retire_any;
      done_valid_r <= retire_valid_r;
      eleave_valid_r <= retire_valid_r && joined_r[retire_index_r];
      evt_integrity_r <= retire_valid_r && (retire_result == RESULT_INTEGRITY);
      evt_read_fail_r <= retire_valid_r && (retire_result == RESULT_READ_FAIL);
      evt_write_unit_r <= retire_valid_r && (retire_op == HOP_WRITE);
      evt_read_unit_r <= retire_valid_r && (retire_op inside {HOP_READ, HOP_HMREAD});
      evt_fallback_disabled_r <= retire_valid_r && (retire_op == HOP_HMREAD);
    end
  end

  always_ff @(posedge i_clk) begin
    retire_index_r <= retire_index;
    done_tag_r <= tag_r[retire_index_r];
    done_integrity_r <= retire_result == RESULT_INTEGRITY;
    done_media_r <= retire_result inside {RESULT_LOST, RESULT_READ_FAIL};
    eleave_epoch_r <= epoch_r[retire_index_r];
  end

  assign o_done_valid = done_valid_r;
  assign o_done_tag = done_tag_r;
  assign o_done_integrity = done_integrity_r;
  assign o_done_media = done_media_r;
  assign o_eleave_valid = eleave_valid_r;
  assign o_eleave_epoch = eleave_epoch_r;
  assign o_evt_integrity = evt_integrity_r;
  assign o_evt_read_fail = evt_read_fail_r;
  assign o_evt_write_unit = evt_write_unit_r;
  assign o_evt_read_unit = evt_read_unit_r;
  assign o_evt_fallback_disabled = evt_fallback_disabled_r;

  // Step every unit
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      state_nxt[entry] = state_r[entry];
      pad_nxt[entry]   = pad_r[entry] && !pad_picked[entry];
      case (state_r[entry])
        UNIT_FREE: begin
          if (insert_grant[entry]) begin
            state_nxt[entry] = UNIT_WAIT;
          end
        end
        UNIT_WAIT: begin
          if (ordered[entry]) begin
            state_nxt[entry] = (op_r[entry] == HOP_WRITE) ? UNIT_ALLOC : UNIT_REQUEST;
          end
        end
        UNIT_ALLOC: begin
          if (alloc_picked[entry]) begin
            state_nxt[entry] = UNIT_ALLOC_ISSUE;
          end
        end
        UNIT_ALLOC_ISSUE: begin
          if (wba_fire && (wba.uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_REQUEST;
          end
        end
        UNIT_REQUEST: begin
          if (ureq_picked[entry]) begin
            state_nxt[entry] = UNIT_REQUEST_ISSUE;
          end
        end
        UNIT_REQUEST_ISSUE: begin
          if (ureq_fire && (o_ureq.uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_MAPPING;
          end
        end
        UNIT_MAPPING: begin
          if (ursp_hit[entry]) begin
            if (writer[entry]) begin
              state_nxt[entry] = UNIT_DONE;
            end else begin
              case (ursp_r.entry.kind)
                L2P_MAPPED, L2P_UNMAPPED: state_nxt[entry] = UNIT_READ;
                L2P_BUFFERED: begin
                  if (ursp_wakes_itself) begin
                    state_nxt[entry] = UNIT_REQUEST;
                  end else begin
                    state_nxt[entry] = UNIT_PARKED;
                    pad_nxt[entry]   = 1'b1;
                  end
                end
                default: state_nxt[entry] = UNIT_DONE;
              endcase
            end
          end
        end
        UNIT_PARKED: begin
          if (wake_hit[entry]) begin
            state_nxt[entry] = UNIT_REQUEST;
            pad_nxt[entry]   = 1'b0;
          end
        end
        UNIT_READ: begin
          if (read_picked[entry]) begin
            state_nxt[entry] = UNIT_READ_ISSUE;
          end
        end
        UNIT_READ_ISSUE: begin
          if (hrd_fire && (o_hrd.uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_READING;
          end
        end
        UNIT_READING: begin
          if (hrd_done_hit[entry]) begin
            state_nxt[entry] = UNIT_DONE;
          end
        end
        UNIT_DONE: begin
          if (retire_grant[entry]) begin
            state_nxt[entry] = UNIT_RETIRE;
          end
        end
        UNIT_RETIRE: state_nxt[entry] = UNIT_FREE;
        default: state_nxt[entry] = UNIT_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        state_r[entry] <= UNIT_FREE;
        dep_r[entry]   <= '0;
      end
      pad_r <= '0;
    end else begin
      state_r <= state_nxt;
      dep_r   <= dep_nxt;
      pad_r   <= pad_nxt;
    end
  end

  // Write unit fields
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (insert_grant[entry]) begin
        op_r[entry] <= i_ins_op;
        tag_r[entry] <= i_ins_tag;
        lba_r[entry] <= i_ins_lba;
        slot_r[entry] <= i_ins_slot;
        joined_r[entry] <= 1'b0;
        result_r[entry] <= RESULT_OK;
      end
      if (wba_fire && (wba.uid == UID_W'(entry))) begin
        wbi_r[entry] <= i_wb_index;
      end
      if (ursp_hit[entry] && !writer[entry]) begin
        ppa_r[entry] <= ursp_r.entry.value;
        zero_r[entry] <= ursp_r.entry.kind != L2P_MAPPED;
        joined_r[entry] <= ursp_r.joined;
        epoch_r[entry] <= ursp_r.epoch;
        if (ursp_r.entry.kind == L2P_BUFFERED) begin
          wbi_r[entry] <= ursp_r.entry.value[WBI_W-1:0];
        end
        if (ursp_r.entry.kind == L2P_LOST) begin
          result_r[entry] <= RESULT_LOST;
        end
      end
      if (hrd_done_hit[entry]) begin
        result_r[entry] <= hrd_result;
      end
    end
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] dep_bad;
  logic [ENTRIES-1:0] order_bad;

  // Check every dependency against the entries it joins
  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      dep_bad[row]   = 1'b0;
      order_bad[row] = 1'b0;
      for (int column = 0; column < ENTRIES; column++) begin
        if (dep_r[row][column]) begin
          if ((row == column) || (state_r[row] != UNIT_WAIT) || free[column]
              || dep_r[column][row] || (lba_r[row] != lba_r[column])
              || !(writer[row] || writer[column])) begin
            dep_bad[row] = 1'b1;
          end
        end
        if ((row != column) && active[row] && active[column] && (state_r[row] != UNIT_WAIT)
            && (state_r[column] != UNIT_WAIT) && (lba_r[row] == lba_r[column])
            && (writer[row] || writer[column])) begin
          order_bad[row] = 1'b1;
        end
      end
    end
  end

  property p_dep_consistent;
    @(posedge i_clk) disable iff (!i_rst_n) dep_bad == '0;
  endproperty
  a_dep_consistent :
  assert property (p_dep_consistent);

  property p_conflicts_serialized;
    @(posedge i_clk) disable iff (!i_rst_n) order_bad == '0;
  endproperty
  a_conflicts_serialized :
  assert property (p_conflicts_serialized);

  property p_insert_into_free;
    @(posedge i_clk) disable iff (!i_rst_n) insert |-> $onehot(
        insert_grant & free
    );
  endproperty
  a_insert_into_free :
  assert property (p_insert_into_free);

  property p_ursp_expected;
    @(posedge i_clk) disable iff (!i_rst_n) ursp_valid_r |-> state_r[ursp_r.uid] == UNIT_MAPPING;
  endproperty
  a_ursp_expected :
  assert property (p_ursp_expected);

  property p_joined_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
        ursp_valid_r && ursp_r.joined |-> ursp_r.entry.kind == L2P_MAPPED
        && !writer[ursp_r.uid];
  endproperty
  a_joined_mapped :
  assert property (p_joined_mapped);

  property p_hrd_done_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
        hrd_done_valid_r |-> state_r[hrd_done_r.uid] == UNIT_READING;
  endproperty
  a_hrd_done_expected :
  assert property (p_hrd_done_expected);

  property p_pad_parked;
    @(posedge i_clk) disable iff (!i_rst_n) (pad_r & ~parked) == '0;
  endproperty
  a_pad_parked :
  assert property (p_pad_parked);

  property p_one_retire;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        retiring
    ) && (retire_valid_r == |retiring);
  endproperty
  a_one_retire :
  assert property (p_one_retire);
`endif

endmodule
