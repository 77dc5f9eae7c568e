// Command unit states and fields
module cfl_cmd_units
  import cfl_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES,
    parameter bit HOST_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Inserted units and their order on one LBA
    input logic [ENTRIES-1:0] i_insert_grant,
    input hop_e i_ins_op,
    input logic [TAG_W-1:0] i_ins_tag,
    input logic [LBA_W-1:0] i_ins_lba,
    input logic [HSLOT_W-1:0] i_ins_slot,
    input logic [ENTRIES-1:0] i_ordered,

    // Map responses and wakes
    input logic i_ursp_valid,
    input mrsp_t i_ursp,
    input logic i_wake_valid,
    input logic [WBI_W-1:0] i_wake_wbi,

    // Write-buffer allocations
    input logic [ENTRIES-1:0] i_alloc_picked,
    input logic i_wba_valid,
    input logic i_wba_ready,
    input logic [UID_W-1:0] i_wba_uid,
    input logic [WBI_W-1:0] i_wb_index,

    // Unit requests
    input logic [ENTRIES-1:0] i_ureq_picked,
    input logic i_ureq_valid,
    input logic i_ureq_ready,
    input logic [UID_W-1:0] i_ureq_uid,

    // Host reads and their checked completions
    input logic [ENTRIES-1:0] i_read_picked,
    input logic i_hrd_valid,
    input logic i_hrd_ready,
    input logic [UID_W-1:0] i_hrd_uid,
    input logic i_read_done_valid,
    input logic [UID_W-1:0] i_read_done_uid,
    input logic i_read_done_fail,
    input logic i_read_done_integrity,
    input logic i_read_done_fallback,

    // Pads, verifies and exits
    input logic [ENTRIES-1:0] i_pad_picked,
    input logic [ENTRIES-1:0] i_verify_picked,
    input logic i_hvr_valid,
    input logic i_hvr_ready,
    input logic [UID_W-1:0] i_hvr_uid,
    input logic [LBA_W-1:0] i_hvr_lba,
    input logic [PPA_W-1:0] i_hvr_ppa,
    input logic i_answer_valid,
    input logic [UID_W-1:0] i_answer_uid,
    input logic i_answer_pass,
    input logic i_answer_epoch,
    input logic [ENTRIES-1:0] i_exit_grant,
    input logic i_exit_valid,

    // Decoded states
    output logic [ENTRIES-1:0] o_free,
    output logic [ENTRIES-1:0] o_active,
    output logic [ENTRIES-1:0] o_writer,
    output logic [ENTRIES-1:0] o_waiting,
    output logic [ENTRIES-1:0] o_parked,
    output logic [ENTRIES-1:0] o_completed,
    output logic [ENTRIES-1:0] o_alloc_request,
    output logic [ENTRIES-1:0] o_ureq_request,
    output logic [ENTRIES-1:0] o_read_request,
    output logic [ENTRIES-1:0] o_verify_request,
    output logic [ENTRIES-1:0] o_exit_request,
    output logic [ENTRIES-1:0] o_pad_request,
    output logic [ENTRIES-1:0] o_leave,
    output logic [ENTRIES-1:0] o_lost,
    output logic [ENTRIES-1:0] o_read_fail,
    output logic [ENTRIES-1:0] o_integrity,

    // Unit fields
    output hop_e o_op[ENTRIES],
    output logic [TAG_W-1:0] o_tag[ENTRIES],
    output logic [ENTRIES-1:0][LBA_W-1:0] o_lba,
    output logic [HSLOT_W-1:0] o_slot[ENTRIES],
    output logic [WBI_W-1:0] o_wbi[ENTRIES],
    output ppa_t o_ppa[ENTRIES],
    output logic [ENTRIES-1:0] o_zero,
    output logic [ENTRIES-1:0] o_joined,
    output logic [ENTRIES-1:0] o_epoch,
    output logic [ENTRIES-1:0] o_host_mapped
);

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

  // Unit table
  unit_state_e                           state_r           [ENTRIES];
  unit_state_e                           state_nxt         [ENTRIES];
  logic         [ENTRIES-1:0]            pad_r;
  logic         [ENTRIES-1:0]            pad_nxt;
  hop_e                                  op_r              [ENTRIES];
  logic         [  TAG_W-1:0]            tag_r             [ENTRIES];
  logic         [ENTRIES-1:0][LBA_W-1:0] lba_r;
  logic         [HSLOT_W-1:0]            slot_r            [ENTRIES];
  logic         [  WBI_W-1:0]            wbi_r             [ENTRIES];
  ppa_t                                  ppa_r             [ENTRIES];
  logic         [ENTRIES-1:0]            zero_r;
  logic         [ENTRIES-1:0]            joined_r;
  logic         [ENTRIES-1:0]            epoch_r;
  logic         [ENTRIES-1:0]            host_mapped_r;
  unit_result_e                          result_r          [ENTRIES];

  // State decode
  logic         [ENTRIES-1:0]            free;
  logic         [ENTRIES-1:0]            active;
  logic         [ENTRIES-1:0]            writer;
  logic         [ENTRIES-1:0]            waiting;
  logic         [ENTRIES-1:0]            parked;
  logic         [ENTRIES-1:0]            exiting;
  logic         [ENTRIES-1:0]            completed;
  logic         [ENTRIES-1:0]            alloc_request;
  logic         [ENTRIES-1:0]            ureq_request;
  logic         [ENTRIES-1:0]            read_request;
  logic         [ENTRIES-1:0]            verify_request;
  logic         [ENTRIES-1:0]            exit_request;

  // Registered map and flash inputs
  logic                                  ursp_valid_r;
  mrsp_t                                 ursp_r;
  logic                                  wake_valid_r;
  logic         [  WBI_W-1:0]            wake_wbi_r;
  logic         [ENTRIES-1:0]            ursp_hit;
  logic         [ENTRIES-1:0]            wake_hit;
  logic         [ENTRIES-1:0]            hrd_done_hit;
  logic         [ENTRIES-1:0]            answer_hit;
  logic                                  ursp_wakes_itself;

  // Handshakes and results
  logic                                  wba_fire;
  logic                                  ureq_fire;
  logic                                  hrd_fire;
  logic                                  verify_fire;
  unit_result_e                          read_result;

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
      hrd_done_hit[entry] = i_read_done_valid && (i_read_done_uid == UID_W'(entry));
      answer_hit[entry] = i_answer_valid && (i_answer_uid == UID_W'(entry));
    end
  end

  // A wake in the same cycle as the park goes straight back to the map
  assign ursp_wakes_itself = wake_valid_r && (wake_wbi_r == ursp_r.entry.value[WBI_W-1:0]);

  // Handshakes
  assign wba_fire = i_wba_valid && i_wba_ready;
  assign ureq_fire = i_ureq_valid && i_ureq_ready;
  assign hrd_fire = i_hrd_valid && i_hrd_ready;
  assign verify_fire = i_hvr_valid && i_hvr_ready;

  // Classify read completions
  always_comb begin
    read_result = RESULT_OK;
    if (i_read_done_fail) begin
      read_result = RESULT_READ_FAIL;
    end else if (i_read_done_integrity) begin
      read_result = RESULT_INTEGRITY;
    end
  end

  // Step every unit
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      state_nxt[entry] = state_r[entry];
      pad_nxt[entry]   = pad_r[entry] && !i_pad_picked[entry];
      case (state_r[entry])
        UNIT_FREE: begin
          if (i_insert_grant[entry]) begin
            state_nxt[entry] = UNIT_WAIT;
          end
        end
        UNIT_WAIT: begin
          if (i_ordered[entry]) begin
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
          if (i_verify_picked[entry]) begin
            state_nxt[entry] = UNIT_VERIFY_ISSUE;
          end
        end
        UNIT_VERIFY_ISSUE: begin
          if (verify_fire && (i_hvr_uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_VERIFYING;
          end
        end
        UNIT_VERIFYING: begin
          if (answer_hit[entry]) begin
            state_nxt[entry] = i_answer_pass ? UNIT_READ : UNIT_REQUEST;
          end
        end
        UNIT_ALLOC: begin
          if (i_alloc_picked[entry]) begin
            state_nxt[entry] = UNIT_ALLOC_ISSUE;
          end
        end
        UNIT_ALLOC_ISSUE: begin
          if (wba_fire && (i_wba_uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_REQUEST;
          end
        end
        UNIT_REQUEST: begin
          if (i_ureq_picked[entry]) begin
            state_nxt[entry] = UNIT_REQUEST_ISSUE;
          end
        end
        UNIT_REQUEST_ISSUE: begin
          if (ureq_fire && (i_ureq_uid == UID_W'(entry))) begin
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
          if (i_read_picked[entry]) begin
            state_nxt[entry] = UNIT_READ_ISSUE;
          end
        end
        UNIT_READ_ISSUE: begin
          if (hrd_fire && (i_hrd_uid == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_READING;
          end
        end
        UNIT_READING: begin
          if (hrd_done_hit[entry]) begin
            state_nxt[entry] = i_read_done_fallback ? UNIT_FALLBACK : UNIT_DONE;
          end
        end
        UNIT_FALLBACK: begin
          if (i_exit_grant[entry]) begin
            state_nxt[entry] = UNIT_LEAVE;
          end
        end
        UNIT_LEAVE: state_nxt[entry] = UNIT_REQUEST;
        UNIT_DONE: begin
          if (i_exit_grant[entry]) begin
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
      if (i_insert_grant[entry]) begin
        op_r[entry] <= i_ins_op;
        tag_r[entry] <= i_ins_tag;
        lba_r[entry] <= i_ins_lba;
        slot_r[entry] <= i_ins_slot;
        joined_r[entry] <= 1'b0;
        host_mapped_r[entry] <= 1'b0;
        result_r[entry] <= RESULT_OK;
      end
      if (verify_fire && (i_hvr_uid == UID_W'(entry))) begin
        ppa_r[entry]  <= i_hvr_ppa;
        zero_r[entry] <= 1'b0;
      end
      if (answer_hit[entry] && i_answer_pass) begin
        joined_r[entry] <= 1'b1;
        epoch_r[entry] <= i_answer_epoch;
        host_mapped_r[entry] <= 1'b1;
      end
      if (wba_fire && (i_wba_uid == UID_W'(entry))) begin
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

  // Drive decoded states and fields
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_leave[entry] = state_r[entry] == UNIT_LEAVE;
      o_lost[entry] = result_r[entry] == RESULT_LOST;
      o_read_fail[entry] = result_r[entry] == RESULT_READ_FAIL;
      o_integrity[entry] = result_r[entry] == RESULT_INTEGRITY;
    end
  end

  assign o_free = free;
  assign o_active = active;
  assign o_writer = writer;
  assign o_waiting = waiting;
  assign o_parked = parked;
  assign o_completed = completed;
  assign o_alloc_request = alloc_request;
  assign o_ureq_request = ureq_request;
  assign o_read_request = read_request;
  assign o_verify_request = verify_request;
  assign o_exit_request = exit_request;
  assign o_pad_request = pad_r;
  assign o_op = op_r;
  assign o_tag = tag_r;
  assign o_lba = lba_r;
  assign o_slot = slot_r;
  assign o_wbi = wbi_r;
  assign o_ppa = ppa_r;
  assign o_zero = zero_r;
  assign o_joined = joined_r;
  assign o_epoch = epoch_r;
  assign o_host_mapped = host_mapped_r;

`ifndef SYNTHESIS
  property p_ursp_expected;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) ursp_valid_r |-> state_r[ursp_r.uid] == UNIT_MAPPING;
  endproperty
  a_ursp_expected :
  assert property (p_ursp_expected);

  property p_joined_mapped;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) ursp_valid_r && ursp_r.joined |-> ursp_r.entry.kind == L2P_MAPPED && !writer[ursp_r.uid];
  endproperty
  a_joined_mapped :
  assert property (p_joined_mapped);

  property p_hrd_done_expected;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_read_done_valid |-> state_r[i_read_done_uid] == UNIT_READING;
  endproperty
  a_hrd_done_expected :
  assert property (p_hrd_done_expected);

  property p_pad_parked;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) (pad_r & ~parked) == '0;
  endproperty
  a_pad_parked :
  assert property (p_pad_parked);

  property p_one_exit;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) $onehot0(
        exiting
    ) && (i_exit_valid == |exiting);
  endproperty
  a_one_exit :
  assert property (p_one_exit);

  property p_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_answer_valid |-> state_r[i_answer_uid] == UNIT_VERIFYING;
  endproperty
  a_answer_expected :
  assert property (p_answer_expected);

  property p_verify_host_map;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_hvr_valid |-> (op_r[i_hvr_uid] == HOP_HMREAD) &&
        (state_r[i_hvr_uid] == UNIT_VERIFY_ISSUE) && (i_hvr_lba == lba_r[i_hvr_uid]);
  endproperty
  a_verify_host_map :
  assert property (p_verify_host_map);

  property p_host_mapped_read;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_read_done_valid &&
        host_mapped_r[i_read_done_uid] |-> joined_r[i_read_done_uid] && !zero_r[i_read_done_uid];
  endproperty
  a_host_mapped_read :
  assert property (p_host_mapped_read);
`endif

endmodule
