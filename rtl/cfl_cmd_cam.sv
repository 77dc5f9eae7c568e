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

  typedef enum logic [3:0] {
    UNIT_FREE          = 4'd0,
    UNIT_WAIT          = 4'd1,
    UNIT_ALLOC         = 4'd2,
    UNIT_ALLOC_ISSUE   = 4'd3,
    UNIT_REQUEST       = 4'd4,
    UNIT_REQUEST_ISSUE = 4'd5,
    UNIT_MAPPING       = 4'd6,
    UNIT_PARKED        = 4'd7,
    UNIT_READ          = 4'd8,
    UNIT_READ_ISSUE    = 4'd9,
    UNIT_READING       = 4'd10,
    UNIT_DONE          = 4'd11,
    UNIT_RETIRE        = 4'd12
  } unit_state_e;

  typedef enum logic [1:0] {
    RESULT_OK        = 2'd0,
    RESULT_LOST      = 2'd1,
    RESULT_READ_FAIL = 2'd2,
    RESULT_INTEGRITY = 2'd3
  } unit_result_e;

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
  logic         [  UID_W-1:0] unused_free_index;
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
  logic                       alloc_any;
  logic         [ENTRIES-1:0] alloc_grant;
  logic         [  UID_W-1:0] alloc_index;
  logic                       alloc_pick_open;
  logic                       alloc_pick_load;
  logic                       alloc_pick_valid_r;
  logic                       alloc_pick_valid_nxt;
  logic         [  UID_W-1:0] alloc_pick_index_r;
  logic                       alloc_out_load;
  logic                       wba_valid_r;
  logic                       wba_valid_nxt;
  logic         [  UID_W-1:0] wba_index_r;
  logic         [  LBA_W-1:0] wba_lba_r;
  logic         [HSLOT_W-1:0] wba_slot_r;
  logic                       wba_fire;

  // Unit request path
  logic                       ureq_any;
  logic         [ENTRIES-1:0] ureq_grant;
  logic         [  UID_W-1:0] ureq_index;
  logic                       ureq_pick_open;
  logic                       ureq_pick_load;
  logic                       ureq_pick_valid_r;
  logic                       ureq_pick_valid_nxt;
  logic         [  UID_W-1:0] ureq_pick_index_r;
  logic                       ureq_out_load;
  logic                       ureq_valid_r;
  logic                       ureq_valid_nxt;
  mreq_t                      ureq_r;
  mreq_t                      ureq_payload;
  logic                       ureq_fire;

  // Host read path
  logic                       read_any;
  logic         [ENTRIES-1:0] read_grant;
  logic         [  UID_W-1:0] read_index;
  logic                       read_pick_open;
  logic                       read_pick_load;
  logic                       read_pick_valid_r;
  logic                       read_pick_valid_nxt;
  logic         [  UID_W-1:0] read_pick_index_r;
  logic                       read_out_load;
  logic                       hrd_valid_r;
  logic                       hrd_valid_nxt;
  hrd_req_t                   hrd_r;
  logic                       hrd_fire;

  // Pad path
  logic                       pad_any;
  logic         [ENTRIES-1:0] pad_grant;
  logic         [  UID_W-1:0] pad_index;
  logic                       pad_pick_open;
  logic                       pad_pick_load;
  logic                       pad_pick_valid_r;
  logic                       pad_pick_valid_nxt;
  logic         [  UID_W-1:0] pad_pick_index_r;
  logic                       pad_out_load;
  logic                       pad_valid_r;
  logic                       pad_valid_nxt;
  logic         [  WBI_W-1:0] pad_wbi_r;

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
      .o_grant  (free_grant),
      .o_index  (unused_free_index)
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
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_alloc_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(alloc_request),
      .i_advance(alloc_pick_load),
      .o_valid  (alloc_any),
      .o_grant  (alloc_grant),
      .o_index  (alloc_index)
  );

  assign wba_fire = wba_valid_r && i_wba_ready;
  assign alloc_out_load = alloc_pick_valid_r && (!wba_valid_r || i_wba_ready);
  assign alloc_pick_open = !alloc_pick_valid_r || alloc_out_load;
  assign alloc_pick_load = alloc_pick_open && alloc_any;
  assign alloc_pick_valid_nxt = alloc_pick_open ? alloc_any : alloc_pick_valid_r;
  assign wba_valid_nxt = alloc_out_load || (wba_valid_r && !i_wba_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_pick_valid_r <= 1'b0;
      wba_valid_r <= 1'b0;
    end else begin
      alloc_pick_valid_r <= alloc_pick_valid_nxt;
      wba_valid_r <= wba_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_pick_load) begin
      alloc_pick_index_r <= alloc_index;
    end
    if (alloc_out_load) begin
      wba_index_r <= alloc_pick_index_r;
      wba_lba_r   <= lba_r[alloc_pick_index_r];
      wba_slot_r  <= slot_r[alloc_pick_index_r];
    end
  end

  assign o_wba_valid = wba_valid_r;
  assign o_wba_lba   = wba_lba_r;
  assign o_wba_slot  = wba_slot_r;

  // Unit request path
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_ureq_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(ureq_request),
      .i_advance(ureq_pick_load),
      .o_valid  (ureq_any),
      .o_grant  (ureq_grant),
      .o_index  (ureq_index)
  );

  assign ureq_fire = ureq_valid_r && i_ureq_ready;
  assign ureq_out_load = ureq_pick_valid_r && (!ureq_valid_r || i_ureq_ready);
  assign ureq_pick_open = !ureq_pick_valid_r || ureq_out_load;
  assign ureq_pick_load = ureq_pick_open && ureq_any;
  assign ureq_pick_valid_nxt = ureq_pick_open ? ureq_any : ureq_pick_valid_r;
  assign ureq_valid_nxt = ureq_out_load || (ureq_valid_r && !i_ureq_ready);

  always_comb begin
    ureq_payload.uid = ureq_pick_index_r;
    ureq_payload.lba = lba_r[ureq_pick_index_r];
    ureq_payload.wbi = '0;
    case (op_r[ureq_pick_index_r])
      HOP_WRITE: begin
        ureq_payload.op  = MREQ_WRITE;
        ureq_payload.wbi = wbi_r[ureq_pick_index_r];
      end
      HOP_UNMAP: ureq_payload.op = MREQ_UNMAP;
      default:   ureq_payload.op = MREQ_LOOKUP;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ureq_pick_valid_r <= 1'b0;
      ureq_valid_r <= 1'b0;
    end else begin
      ureq_pick_valid_r <= ureq_pick_valid_nxt;
      ureq_valid_r <= ureq_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ureq_pick_load) begin
      ureq_pick_index_r <= ureq_index;
    end
    if (ureq_out_load) begin
      ureq_r <= ureq_payload;
    end
  end

  assign o_ureq_valid = ureq_valid_r;
  assign o_ureq = ureq_r;

  // Host read path
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_read_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(read_request),
      .i_advance(read_pick_load),
      .o_valid  (read_any),
      .o_grant  (read_grant),
      .o_index  (read_index)
  );

  assign hrd_fire = hrd_valid_r && i_hrd_ready;
  assign read_out_load = read_pick_valid_r && (!hrd_valid_r || i_hrd_ready);
  assign read_pick_open = !read_pick_valid_r || read_out_load;
  assign read_pick_load = read_pick_open && read_any;
  assign read_pick_valid_nxt = read_pick_open ? read_any : read_pick_valid_r;
  assign hrd_valid_nxt = read_out_load || (hrd_valid_r && !i_hrd_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pick_valid_r <= 1'b0;
      hrd_valid_r <= 1'b0;
    end else begin
      read_pick_valid_r <= read_pick_valid_nxt;
      hrd_valid_r <= hrd_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pick_load) begin
      read_pick_index_r <= read_index;
    end
    if (read_out_load) begin
      hrd_r.uid  <= read_pick_index_r;
      hrd_r.ppa  <= ppa_r[read_pick_index_r];
      hrd_r.slot <= slot_r[read_pick_index_r];
      hrd_r.zero <= zero_r[read_pick_index_r];
    end
  end

  assign o_hrd_valid = hrd_valid_r;
  assign o_hrd = hrd_r;

  // Pad path
  // A pick whose unit has woken in the meantime is dropped, because its entry is programmed.
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_pad_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(pad_r),
      .i_advance(pad_pick_load),
      .o_valid  (pad_any),
      .o_grant  (pad_grant),
      .o_index  (pad_index)
  );

  assign pad_out_load = pad_pick_valid_r && (!pad_valid_r || i_pad_ready);
  assign pad_pick_open = !pad_pick_valid_r || pad_out_load;
  assign pad_pick_load = pad_pick_open && pad_any;
  assign pad_pick_valid_nxt = pad_pick_open ? pad_any : pad_pick_valid_r;
  assign pad_valid_nxt = (pad_out_load && parked[pad_pick_index_r])
      || (pad_valid_r && !i_pad_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_pick_valid_r <= 1'b0;
      pad_valid_r <= 1'b0;
    end else begin
      pad_pick_valid_r <= pad_pick_valid_nxt;
      pad_valid_r <= pad_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pad_pick_load) begin
      pad_pick_index_r <= pad_index;
    end
    if (pad_out_load) begin
      pad_wbi_r <= wbi_r[pad_pick_index_r];
    end
  end

  assign o_pad_valid = pad_valid_r;
  assign o_pad_wbi   = pad_wbi_r;

  // Retire path
  cfl_cmd_arb #(
      .REQUESTERS(ENTRIES)
  ) u_retire_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(retire_request),
      .i_advance(retire_any),
      .o_valid  (retire_any),
      .o_grant  (retire_grant),
      .o_index  (retire_index)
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
      pad_nxt[entry]   = pad_r[entry] && !(pad_pick_load && pad_grant[entry]);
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
          if (alloc_pick_load && alloc_grant[entry]) begin
            state_nxt[entry] = UNIT_ALLOC_ISSUE;
          end
        end
        UNIT_ALLOC_ISSUE: begin
          if (wba_fire && (wba_index_r == UID_W'(entry))) begin
            state_nxt[entry] = UNIT_REQUEST;
          end
        end
        UNIT_REQUEST: begin
          if (ureq_pick_load && ureq_grant[entry]) begin
            state_nxt[entry] = UNIT_REQUEST_ISSUE;
          end
        end
        UNIT_REQUEST_ISSUE: begin
          if (ureq_fire && (ureq_r.uid == UID_W'(entry))) begin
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
          if (read_pick_load && read_grant[entry]) begin
            state_nxt[entry] = UNIT_READ_ISSUE;
          end
        end
        UNIT_READ_ISSUE: begin
          if (hrd_fire && (hrd_r.uid == UID_W'(entry))) begin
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
      if (wba_fire && (wba_index_r == UID_W'(entry))) begin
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

  property p_wba_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_wba_valid && !i_wba_ready |=> o_wba_valid && $stable(
        o_wba_lba
    ) && $stable(
        o_wba_slot
    );
  endproperty
  a_wba_stable :
  assert property (p_wba_stable);

  property p_ureq_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ureq_valid && !i_ureq_ready |=> o_ureq_valid && $stable(
        o_ureq
    );
  endproperty
  a_ureq_stable :
  assert property (p_ureq_stable);

  property p_hrd_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_hrd_valid && !i_hrd_ready |=> o_hrd_valid && $stable(
        o_hrd
    );
  endproperty
  a_hrd_stable :
  assert property (p_hrd_stable);

  property p_pad_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_pad_valid && !i_pad_ready |=> o_pad_valid && $stable(
        o_pad_wbi
    );
  endproperty
  a_pad_stable :
  assert property (p_pad_stable);
`endif

endmodule
