// Command unit table and hazard CAM
module cfl_cmd_cam
  import cfl_pkg::*;
#(
    parameter bit HOST_MAP_EN = 1'b1
) (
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

    // Host-held map verify
    input  logic                 i_entry_write,
    input  logic     [TAG_W-1:0] i_entry_tag,
    input  hmentry_t             i_entry,
    output logic                 o_hvr_valid,
    input  logic                 i_hvr_ready,
    output hvr_req_t             o_hvr,
    input  logic                 i_hvr_rsp_valid,
    input  hvr_rsp_t             i_hvr_rsp,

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
    output logic o_evt_fallback_tag,
    output logic o_evt_fallback_type,
    output logic o_evt_fallback_subregion,
    output logic o_evt_fallback_dirty,
    output logic o_evt_fallback_oob,
    output logic o_evt_fallback_disabled
);

  localparam int ENTRIES = CAM_ENTRIES;

  localparam int UNIT_STATES = 18;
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
    UNIT_RETIRE,
    UNIT_VERIFY,
    UNIT_VERIFY_ISSUE,
    UNIT_VERIFYING,
    UNIT_FALLBACK,
    UNIT_LEAVE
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
  unit_state_e                           state_r             [ENTRIES];
  unit_state_e                           state_nxt           [ENTRIES];
  logic         [ENTRIES-1:0]            pad_r;
  logic         [ENTRIES-1:0]            pad_nxt;
  hop_e                                  op_r                [ENTRIES];
  logic         [  TAG_W-1:0]            tag_r               [ENTRIES];
  logic         [ENTRIES-1:0][LBA_W-1:0] lba_r;
  logic         [HSLOT_W-1:0]            slot_r              [ENTRIES];
  logic         [  WBI_W-1:0]            wbi_r               [ENTRIES];
  ppa_t                                  ppa_r               [ENTRIES];
  logic         [ENTRIES-1:0]            zero_r;
  logic         [ENTRIES-1:0]            joined_r;
  logic         [ENTRIES-1:0]            epoch_r;
  logic         [ENTRIES-1:0]            host_mapped_r;
  unit_result_e                          result_r            [ENTRIES];

  // State decode
  logic         [ENTRIES-1:0]            free;
  logic         [ENTRIES-1:0]            active;
  logic         [ENTRIES-1:0]            writer;
  logic         [ENTRIES-1:0]            waiting;
  logic         [ENTRIES-1:0]            ordered;
  logic         [ENTRIES-1:0]            parked;
  logic         [ENTRIES-1:0]            exiting;
  logic         [ENTRIES-1:0]            completed;
  logic         [ENTRIES-1:0]            alloc_request;
  logic         [ENTRIES-1:0]            ureq_request;
  logic         [ENTRIES-1:0]            read_request;
  logic         [ENTRIES-1:0]            verify_request;
  logic         [ENTRIES-1:0]            exit_request;

  // Insert
  logic                                  insert;
  logic                                  insert_writer;
  logic                                  free_any;
  logic         [ENTRIES-1:0]            free_grant;
  logic         [ENTRIES-1:0]            insert_grant;

  // Registered map and flash inputs
  logic                                  ursp_valid_r;
  mrsp_t                                 ursp_r;
  logic                                  wake_valid_r;
  logic         [  WBI_W-1:0]            wake_wbi_r;
  logic         [ENTRIES-1:0]            ursp_hit;
  logic         [ENTRIES-1:0]            wake_hit;
  logic         [ENTRIES-1:0]            hrd_done_hit;
  logic                                  ursp_wakes_itself;

  // Write-buffer allocation path
  wba_t                                  wba_payload;
  wba_t                                  wba;
  logic         [ENTRIES-1:0]            alloc_picked;
  logic         [  UID_W-1:0]            alloc_pick_index;
  logic                                  wba_fire;

  // Unit request path
  logic         [ENTRIES-1:0]            ureq_picked;
  logic         [  UID_W-1:0]            ureq_pick_index;
  mreq_t                                 ureq_payload;
  logic                                  ureq_fire;

  // Host read path
  logic         [ENTRIES-1:0]            read_picked;
  logic         [  UID_W-1:0]            read_pick_index;
  logic                                  hrd_fire;
  logic                                  read_done_valid;
  logic         [  UID_W-1:0]            read_done_uid;
  logic                                  read_done_fail;
  logic                                  read_done_integrity;
  logic                                  read_done_fallback;
  unit_result_e                          read_result;

  // Pad path
  logic         [ENTRIES-1:0]            pad_picked;
  logic         [  UID_W-1:0]            pad_pick_index;

  // Verify path
  logic         [ENTRIES-1:0]            verify_picked;
  logic         [  UID_W-1:0]            verify_pick_index;
  logic                                  verify_fire;
  logic                                  answer_valid;
  logic         [  UID_W-1:0]            answer_uid;
  logic                                  answer_pass;
  logic                                  answer_epoch;
  logic         [ENTRIES-1:0]            answer_hit;

  // Exit path
  logic         [ENTRIES-1:0]            exit_grant;
  logic                                  exit_valid;
  logic         [  UID_W-1:0]            exit_index;
  unit_result_e                          exit_result;

  // Decode entry states
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = state_r[entry] == UNIT_FREE;
      active[entry] = !(state_r[entry] inside {UNIT_FREE, UNIT_DONE, UNIT_RETIRE});
      writer[entry] = op_r[entry] inside {HOP_WRITE, HOP_UNMAP};
      waiting[entry] = state_r[entry] == UNIT_WAIT;
      parked[entry] = state_r[entry] == UNIT_PARKED;
      exiting[entry] = state_r[entry] inside {UNIT_RETIRE, UNIT_LEAVE};
      completed[entry] = state_r[entry] inside {UNIT_DONE, UNIT_RETIRE};
      alloc_request[entry] = state_r[entry] == UNIT_ALLOC;
      ureq_request[entry] = state_r[entry] == UNIT_REQUEST;
      read_request[entry] = state_r[entry] == UNIT_READ;
      verify_request[entry] = state_r[entry] == UNIT_VERIFY;
      exit_request[entry] = state_r[entry] inside {UNIT_DONE, UNIT_FALLBACK};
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

  // Order units on one LBA
  cfl_cmd_hazard #(
      .ENTRIES(ENTRIES)
  ) u_hazard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_insert_grant(insert_grant),
      .i_ins_lba     (i_ins_lba),
      .i_ins_writer  (insert_writer),
      .i_lba         (lba_r),
      .i_writer      (writer),
      .i_free        (free),
      .i_waiting     (waiting),
      .i_active      (active),
      .i_completed   (completed),
      .o_ordered     (ordered)
  );

  // Register map and flash inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ursp_valid_r <= 1'b0;
      wake_valid_r <= 1'b0;
    end else begin
      ursp_valid_r <= i_ursp_valid;
      wake_valid_r <= i_wake_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ursp_r <= i_ursp;
    wake_wbi_r <= i_wake_wbi;
  end

  // Match responses, wakes and read completions
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ursp_hit[entry] = ursp_valid_r && (ursp_r.uid == UID_W'(entry));
      wake_hit[entry] = wake_valid_r && parked[entry] && (wbi_r[entry] == wake_wbi_r);
      hrd_done_hit[entry] = read_done_valid && (read_done_uid == UID_W'(entry));
      answer_hit[entry] = answer_valid && (answer_uid == UID_W'(entry));
    end
  end

  // A wake in the same cycle as the park goes straight back to the map
  assign ursp_wakes_itself = wake_valid_r && (wake_wbi_r == ursp_r.entry.value[WBI_W-1:0]);

  // Write-buffer allocation path
  assign wba_payload.uid   = alloc_pick_index;
  assign wba_payload.lba   = lba_r[alloc_pick_index];
  assign wba_payload.slot  = slot_r[alloc_pick_index];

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
  cfl_cmd_read #(
      .ENTRIES(ENTRIES)
  ) u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request         (read_request),
      .o_picked          (read_picked),
      .o_pick_index      (read_pick_index),
      .i_pick_ppa        (ppa_r[read_pick_index]),
      .i_pick_slot       (slot_r[read_pick_index]),
      .i_pick_zero       (zero_r[read_pick_index]),
      .o_hrd_valid       (o_hrd_valid),
      .i_hrd_ready       (i_hrd_ready),
      .o_hrd             (o_hrd),
      .i_hrd_done_valid  (i_hrd_done_valid),
      .i_hrd_done        (i_hrd_done),
      .o_done_valid      (read_done_valid),
      .o_done_uid        (read_done_uid),
      .i_done_lba        (lba_r[read_done_uid]),
      .i_done_zero       (zero_r[read_done_uid]),
      .i_done_host_mapped(host_mapped_r[read_done_uid]),
      .o_done_fail       (read_done_fail),
      .o_done_integrity  (read_done_integrity),
      .o_done_fallback   (read_done_fallback)
  );

  assign hrd_fire = o_hrd_valid && i_hrd_ready;

  always_comb begin
    read_result = RESULT_OK;
    if (read_done_fail) begin
      read_result = RESULT_READ_FAIL;
    end else if (read_done_integrity) begin
      read_result = RESULT_INTEGRITY;
    end
  end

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

  // Verify path
  cfl_cmd_verify #(
      .ENTRIES    (ENTRIES),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_verify (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_entry_write           (i_entry_write),
      .i_entry_tag             (i_entry_tag),
      .i_entry                 (i_entry),
      .i_request               (verify_request),
      .o_picked                (verify_picked),
      .o_pick_index            (verify_pick_index),
      .i_pick_lba              (lba_r[verify_pick_index]),
      .i_pick_tag              (tag_r[verify_pick_index]),
      .o_hvr_valid             (o_hvr_valid),
      .i_hvr_ready             (i_hvr_ready),
      .o_hvr                   (o_hvr),
      .i_hvr_rsp_valid         (i_hvr_rsp_valid),
      .i_hvr_rsp               (i_hvr_rsp),
      .o_answer_valid          (answer_valid),
      .o_answer_uid            (answer_uid),
      .o_answer_pass           (answer_pass),
      .o_answer_epoch          (answer_epoch),
      .o_evt_fallback_tag      (o_evt_fallback_tag),
      .o_evt_fallback_type     (o_evt_fallback_type),
      .o_evt_fallback_subregion(o_evt_fallback_subregion),
      .o_evt_fallback_dirty    (o_evt_fallback_dirty)
  );

  assign verify_fire = o_hvr_valid && i_hvr_ready;

  // Exit path
  assign exit_result = result_r[exit_index];

  cfl_cmd_retire #(
      .ENTRIES    (ENTRIES),
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_retire (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_request              (exit_request),
      .o_grant                (exit_grant),
      .o_exit_valid           (exit_valid),
      .o_exit_index           (exit_index),
      .i_exit_fallback        (state_r[exit_index] == UNIT_LEAVE),
      .i_exit_op              (op_r[exit_index]),
      .i_exit_tag             (tag_r[exit_index]),
      .i_exit_lost            (exit_result == RESULT_LOST),
      .i_exit_read_fail       (exit_result == RESULT_READ_FAIL),
      .i_exit_integrity       (exit_result == RESULT_INTEGRITY),
      .i_exit_joined          (joined_r[exit_index]),
      .i_exit_epoch           (epoch_r[exit_index]),
      .o_done_valid           (o_done_valid),
      .o_done_tag             (o_done_tag),
      .o_done_integrity       (o_done_integrity),
      .o_done_media           (o_done_media),
      .o_eleave_valid         (o_eleave_valid),
      .o_eleave_epoch         (o_eleave_epoch),
      .o_evt_integrity        (o_evt_integrity),
      .o_evt_read_fail        (o_evt_read_fail),
      .o_evt_write_unit       (o_evt_write_unit),
      .o_evt_read_unit        (o_evt_read_unit),
      .o_evt_fallback_oob     (o_evt_fallback_oob),
      .o_evt_fallback_disabled(o_evt_fallback_disabled)
  );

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
            if (op_r[entry] == HOP_WRITE) begin
              state_nxt[entry] = UNIT_ALLOC;
            end else if (HOST_MAP_EN && (op_r[entry] == HOP_HMREAD)) begin
              state_nxt[entry] = UNIT_VERIFY;
            end else begin
              state_nxt[entry] = UNIT_REQUEST;
            end
          end
        end
        UNIT_VERIFY: begin
          if (verify_picked[entry]) begin
            state_nxt[entry] = UNIT_VERIFY_ISSUE;
          end
        end
        UNIT_VERIFY_ISSUE: begin
          if (verify_fire && (o_hvr.uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_VERIFYING;
          end
        end
        UNIT_VERIFYING: begin
          if (answer_hit[entry]) begin
            state_nxt[entry] = answer_pass ? UNIT_READ : UNIT_REQUEST;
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
            state_nxt[entry] = read_done_fallback ? UNIT_FALLBACK : UNIT_DONE;
          end
        end
        UNIT_FALLBACK: begin
          if (exit_grant[entry]) begin
            state_nxt[entry] = UNIT_LEAVE;
          end
        end
        UNIT_LEAVE: state_nxt[entry] = UNIT_REQUEST;
        UNIT_DONE: begin
          if (exit_grant[entry]) begin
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
      end
      pad_r <= '0;
    end else begin
      state_r <= state_nxt;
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
        host_mapped_r[entry] <= 1'b0;
        result_r[entry] <= RESULT_OK;
      end
      if (verify_fire && (o_hvr.uid == UID_W'(entry))) begin
        ppa_r[entry]  <= o_hvr.entry.l2p.value;
        zero_r[entry] <= 1'b0;
      end
      if (answer_hit[entry] && answer_pass) begin
        joined_r[entry] <= 1'b1;
        epoch_r[entry] <= answer_epoch;
        host_mapped_r[entry] <= 1'b1;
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
        result_r[entry] <= read_result;
        host_mapped_r[entry] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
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
        read_done_valid |-> state_r[read_done_uid] == UNIT_READING;
  endproperty
  a_hrd_done_expected :
  assert property (p_hrd_done_expected);

  property p_pad_parked;
    @(posedge i_clk) disable iff (!i_rst_n) (pad_r & ~parked) == '0;
  endproperty
  a_pad_parked :
  assert property (p_pad_parked);

  property p_one_exit;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        exiting
    ) && (exit_valid == |exiting);
  endproperty
  a_one_exit :
  assert property (p_one_exit);

  property p_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n) answer_valid |-> state_r[answer_uid] == UNIT_VERIFYING;
  endproperty
  a_answer_expected :
  assert property (p_answer_expected);

  property p_verify_host_map;
    @(posedge i_clk) disable iff (!i_rst_n) o_hvr_valid |-> (op_r[o_hvr.uid] == HOP_HMREAD)
        && (state_r[o_hvr.uid] == UNIT_VERIFY_ISSUE) && (o_hvr.lba == lba_r[o_hvr.uid]);
  endproperty
  a_verify_host_map :
  assert property (p_verify_host_map);

  property p_host_mapped_read;
    @(posedge i_clk) disable iff (!i_rst_n)
        read_done_valid && host_mapped_r[read_done_uid] |-> joined_r[read_done_uid]
        && !zero_r[read_done_uid];
  endproperty
  a_host_mapped_read :
  assert property (p_host_mapped_read);
`endif

endmodule
