// Command intake and responses
module cfl_cmd
  import cfl_pkg::*;
#(
    parameter int USER_LBAS   = 2 ** 27,
    parameter bit HOST_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_ready,
    input logic i_read_only,

    // Host commands and responses
    input  logic  i_cmd_valid,
    output logic  o_cmd_ready,
    input  hcmd_t i_cmd,
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output hrsp_t o_rsp,

    // Map
    output logic              o_ureq_valid,
    input  logic              i_ureq_ready,
    output mreq_t             o_ureq,
    input  logic              i_ursp_valid,
    input  mrsp_t             i_ursp,
    input  logic              i_wake_valid,
    input  logic  [WBI_W-1:0] i_wake_wbi,
    output logic              o_eleave_valid,
    output logic              o_eleave_epoch,

    // Write buffer
    output logic               o_wba_valid,
    input  logic               i_wba_ready,
    output logic [  LBA_W-1:0] o_wba_lba,
    output logic [HSLOT_W-1:0] o_wba_slot,
    input  logic [    WBI_W:0] i_wb_head,
    input  logic [    WBI_W:0] i_wb_tail,
    output logic               o_padw_valid,
    input  logic               i_padw_ready,
    output logic [  WBI_W-1:0] o_padw_wbi,

    // Host reads
    output logic      o_hrd_valid,
    input  logic      i_hrd_ready,
    output hrd_req_t  o_hrd,
    input  logic      i_hrd_done_valid,
    input  hrd_done_t i_hrd_done,

    // Host-held map
    output logic                       o_hvr_valid,
    input  logic                       i_hvr_ready,
    output hvr_req_t                   o_hvr,
    input  logic                       i_hvr_rsp_valid,
    input  hvr_rsp_t                   i_hvr_rsp,
    output logic                       o_hmc_valid,
    input  logic                       i_hmc_ready,
    output hmc_req_t                   o_hmc,
    input  logic                       i_hmr_valid,
    output logic                       o_hmr_ready,
    input  hmc_rsp_t                   i_hmr,
    input  logic                       i_hint_valid,
    output logic                       o_hint_ready,
    input  logic     [SUBREGION_W-1:0] i_hint_subregion,

    // Events
    output logic o_evt_busy_tag,
    output logic o_evt_invalid,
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

  localparam logic [LBA_W:0] LBA_LIMIT = (LBA_W + 1)'(USER_LBAS);
  localparam int FILL_W = $clog2(TAGS + 1);

  localparam int TAG_STATES = 6;
  localparam int TAG_STATE_W = $clog2(TAG_STATES);

  typedef enum logic [TAG_STATE_W-1:0] {
    TAG_FREE,
    TAG_UNITS,
    TAG_FLUSH,
    TAG_HOST_MAP,
    TAG_RESPONSE,
    TAG_SENT
  } tag_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    hop_e               op;
    logic [LBA_W-1:0]   lba;
    logic [LEN_W-1:0]   len;
    logic [HSLOT_W-1:0] slot;
  } cmd_t;

  // Intake
  logic                     take;
  logic                     cmd_valid_r;
  cmd_t                     cmd_r;
  hmentry_t                 cmd_entry_r;
  logic                     cmd_busy_at_take_r;
  logic                     cmd_read_only_r;
  logic       [    WBI_W:0] cmd_head_r;
  logic       [    WBI_W:0] cmd_tail_r;

  // Decode
  logic       [    LBA_W:0] range_end;
  logic                     length_ok;
  logic                     range_ok;
  logic                     lba_ok;
  logic                     legal;
  logic                     cmd_busy;
  logic                     cmd_writer;
  logic                     cmd_unit_op;
  logic                     accept;
  logic                     act_invalid;
  logic                     act_read_only;
  logic                     act_host_map;
  logic                     act_host_map_send;
  logic                     act_flush;
  logic                     act_units;
  logic                     act_immediate;
  hstat_e                   immediate_status;
  logic                     evt_busy_tag_r;
  logic                     evt_invalid_r;

  // Tag table
  tag_state_e               tag_state_r        [TAGS];
  tag_state_e               tag_state_nxt      [TAGS];
  hstat_e                   status_r           [TAGS];
  hstat_e                   status_nxt         [TAGS];
  logic       [  LEN_W-1:0] units_left_r       [TAGS];
  logic       [  LEN_W-1:0] units_left_nxt     [TAGS];
  logic       [    WBI_W:0] flush_head_r       [TAGS];
  logic       [   TAGS-1:0] flush_pad_r;
  logic       [   TAGS-1:0] flush_pad_nxt;
  logic       [   TAGS-1:0] tag_busy;
  logic       [   TAGS-1:0] flush_reached;
  logic       [   TAGS-1:0] response_request;

  // Splitter
  logic                     unit_valid;
  logic                     unit_ready;
  logic       [  TAG_W-1:0] unit_tag;
  hop_e                     unit_op;
  logic       [  LBA_W-1:0] unit_lba;
  logic       [HSLOT_W-1:0] unit_slot;

  // Completed units
  logic                     done_valid;
  logic       [  TAG_W-1:0] done_tag;
  logic                     done_integrity;
  logic                     done_media;

  // Host-map commands
  hmc_req_t                 hmc_push;
  logic                     hmc_empty;
  logic                     hmc_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ FILL_W-1:0] hmc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     hmc_fire;
  logic                     hmr_fire;

  // Responses
  logic       [   TAGS-1:0] response_grant;
  logic                     response_load;
  logic                     rsp_fire;

  // Pads
  logic                     unit_pad_valid;
  logic                     unit_pad_ready;
  logic       [  WBI_W-1:0] unit_pad_wbi;
  logic       [   TAGS-1:0] flush_pad_grant;
  logic                     flush_pad_load;

  // Accept commands once the block is ready
  // The reset gates the ready itself, because the ready input can still be high in the first
  // cycle of a reset.
  assign o_cmd_ready = i_rst_n && i_block_ready;
  assign take = i_cmd_valid && o_cmd_ready;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_busy[tag] = tag_state_r[tag] != TAG_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else begin
      cmd_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cmd_r.tag <= i_cmd.tag;
      cmd_r.op <= i_cmd.op;
      cmd_r.lba <= i_cmd.lba;
      cmd_r.len <= i_cmd.len;
      cmd_r.slot <= i_cmd.slot;
      cmd_busy_at_take_r <= tag_busy[i_cmd.tag];
      cmd_read_only_r <= i_read_only;
      cmd_head_r <= i_wb_head;
      cmd_tail_r <= i_wb_tail;
      cmd_entry_r <= i_cmd.entry;
    end
  end

  // Check legality
  assign range_end = {1'b0, cmd_r.lba} + (LBA_W + 1)'(cmd_r.len);
  assign length_ok = (cmd_r.len != '0) && (cmd_r.len <= LEN_W'(MAX_LEN));
  assign range_ok = range_end <= LBA_LIMIT;
  assign lba_ok = {1'b0, cmd_r.lba} < LBA_LIMIT;

  always_comb begin
    case (cmd_r.op)
      HOP_READ, HOP_WRITE, HOP_UNMAP: legal = length_ok && range_ok;
      HOP_HMREAD: legal = (cmd_r.len == LEN_W'(1)) && lba_ok;
      HOP_FLUSH: legal = 1'b1;
      HOP_EXPORT, HOP_DEACTIVATE: legal = lba_ok;
      default: legal = 1'b0;
    endcase
  end

  // Choose the action
  // A tag whose response leaves in the acceptance cycle still counts as busy.
  assign cmd_busy = cmd_busy_at_take_r || tag_busy[cmd_r.tag];
  assign cmd_writer = cmd_r.op inside {HOP_WRITE, HOP_UNMAP};
  assign cmd_unit_op = cmd_r.op inside {HOP_READ, HOP_WRITE, HOP_UNMAP, HOP_HMREAD};
  assign accept = cmd_valid_r && !cmd_busy;
  assign act_invalid = accept && !legal;
  assign act_read_only = accept && legal && cmd_writer && cmd_read_only_r;
  assign act_host_map = accept && legal && (cmd_r.op inside {HOP_EXPORT, HOP_DEACTIVATE});
  assign act_flush = accept && legal && (cmd_r.op == HOP_FLUSH);
  assign act_units = accept && legal && cmd_unit_op && !(cmd_writer && cmd_read_only_r);
  assign act_host_map_send = HOST_MAP_EN && act_host_map;
  assign act_immediate = act_invalid || act_read_only || (act_host_map && !HOST_MAP_EN);

  always_comb begin
    immediate_status = ST_UNSUPPORTED;
    if (act_invalid) begin
      immediate_status = ST_INVALID;
    end else if (act_read_only) begin
      immediate_status = ST_READ_ONLY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_busy_tag_r <= 1'b0;
      evt_invalid_r  <= 1'b0;
    end else begin
      evt_busy_tag_r <= cmd_valid_r && cmd_busy;
      evt_invalid_r  <= act_invalid;
    end
  end

  assign o_evt_busy_tag = evt_busy_tag_r;
  assign o_evt_invalid  = evt_invalid_r;

  // Split unit commands into units
  cfl_cmd_split u_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (act_units),
      .i_cmd_tag   (cmd_r.tag),
      .i_cmd_op    (cmd_r.op),
      .i_cmd_lba   (cmd_r.lba),
      .i_cmd_len   (cmd_r.len),
      .i_cmd_slot  (cmd_r.slot),
      .o_unit_valid(unit_valid),
      .i_unit_ready(unit_ready),
      .o_unit_tag  (unit_tag),
      .o_unit_op   (unit_op),
      .o_unit_lba  (unit_lba),
      .o_unit_slot (unit_slot)
  );

  // Queue EXPORT and DEACTIVATE for the host-held map in acceptance order
  // The queue holds one command a tag, so it never overflows.
  assign hmc_push.op = (cmd_r.op == HOP_EXPORT) ? HMC_EXPORT : HMC_DEACTIVATE;
  assign hmc_push.tag = cmd_r.tag;
  assign hmc_push.subregion = SUBREGION_W'(cmd_r.lba >> SUBREGION_OFS_W);
  assign hmc_fire = o_hmc_valid && i_hmc_ready;
  assign o_hmc_valid = !hmc_empty;

  cfl_fifo #(
      .DEPTH(TAGS),
      .WIDTH($bits(hmc_req_t))
  ) u_hmc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (act_host_map_send),
      .i_push_data(hmc_push),
      .i_pop      (hmc_fire),
      .o_head     (o_hmc),
      .o_empty    (hmc_empty),
      .o_full     (hmc_full),
      .o_count    (hmc_count)
  );

  // Take host-map responses as they come
  assign o_hmr_ready = i_rst_n;
  assign hmr_fire = i_hmr_valid && o_hmr_ready;

  // Unit table
  cfl_cmd_cam #(
      .HOST_MAP_EN(HOST_MAP_EN)
  ) u_cam (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_ins_valid             (unit_valid),
      .o_ins_ready             (unit_ready),
      .i_ins_op                (unit_op),
      .i_ins_tag               (unit_tag),
      .i_ins_lba               (unit_lba),
      .i_ins_slot              (unit_slot),
      .o_ureq_valid            (o_ureq_valid),
      .i_ureq_ready            (i_ureq_ready),
      .o_ureq                  (o_ureq),
      .i_ursp_valid            (i_ursp_valid),
      .i_ursp                  (i_ursp),
      .i_wake_valid            (i_wake_valid),
      .i_wake_wbi              (i_wake_wbi),
      .o_eleave_valid          (o_eleave_valid),
      .o_eleave_epoch          (o_eleave_epoch),
      .o_wba_valid             (o_wba_valid),
      .i_wba_ready             (i_wba_ready),
      .o_wba_lba               (o_wba_lba),
      .o_wba_slot              (o_wba_slot),
      .i_wb_index              (i_wb_head[WBI_W-1:0]),
      .o_pad_valid             (unit_pad_valid),
      .i_pad_ready             (unit_pad_ready),
      .o_pad_wbi               (unit_pad_wbi),
      .o_hrd_valid             (o_hrd_valid),
      .i_hrd_ready             (i_hrd_ready),
      .o_hrd                   (o_hrd),
      .i_hrd_done_valid        (i_hrd_done_valid),
      .i_hrd_done              (i_hrd_done),
      .i_entry_write           (act_units && (cmd_r.op == HOP_HMREAD)),
      .i_entry_tag             (cmd_r.tag),
      .i_entry                 (cmd_entry_r),
      .o_hvr_valid             (o_hvr_valid),
      .i_hvr_ready             (i_hvr_ready),
      .o_hvr                   (o_hvr),
      .i_hvr_rsp_valid         (i_hvr_rsp_valid),
      .i_hvr_rsp               (i_hvr_rsp),
      .o_done_valid            (done_valid),
      .o_done_tag              (done_tag),
      .o_done_integrity        (done_integrity),
      .o_done_media            (done_media),
      .o_evt_integrity         (o_evt_integrity),
      .o_evt_read_fail         (o_evt_read_fail),
      .o_evt_write_unit        (o_evt_write_unit),
      .o_evt_read_unit         (o_evt_read_unit),
      .o_evt_fallback_tag      (o_evt_fallback_tag),
      .o_evt_fallback_type     (o_evt_fallback_type),
      .o_evt_fallback_subregion(o_evt_fallback_subregion),
      .o_evt_fallback_dirty    (o_evt_fallback_dirty),
      .o_evt_fallback_oob      (o_evt_fallback_oob),
      .o_evt_fallback_disabled (o_evt_fallback_disabled)
  );

  // Check flushes against the write-buffer tail
  // The tail has reached the recorded head once it is less than half the buffer past it.
  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      logic [WBI_W:0] distance;
      distance = i_wb_tail - flush_head_r[tag];
      flush_reached[tag] = !distance[WBI_W];
      response_request[tag] = tag_state_r[tag] == TAG_RESPONSE;
    end
  end

  // Step every tag
  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_state_nxt[tag] = tag_state_r[tag];
      status_nxt[tag] = status_r[tag];
      units_left_nxt[tag] = units_left_r[tag];
      flush_pad_nxt[tag] = flush_pad_r[tag] && !(flush_pad_load && flush_pad_grant[tag]);
      case (tag_state_r[tag])
        TAG_FREE: begin
          if (accept && (cmd_r.tag == TAG_W'(tag))) begin
            if (act_immediate) begin
              tag_state_nxt[tag] = TAG_RESPONSE;
              status_nxt[tag] = immediate_status;
            end else if (act_host_map_send) begin
              tag_state_nxt[tag] = TAG_HOST_MAP;
              status_nxt[tag] = ST_OK;
            end else if (act_flush) begin
              tag_state_nxt[tag] = TAG_FLUSH;
              status_nxt[tag] = ST_OK;
              flush_pad_nxt[tag] = cmd_head_r != cmd_tail_r;
            end else if (act_units) begin
              tag_state_nxt[tag] = TAG_UNITS;
              status_nxt[tag] = ST_OK;
              units_left_nxt[tag] = cmd_r.len;
            end
          end
        end
        TAG_UNITS: begin
          if (done_valid && (done_tag == TAG_W'(tag))) begin
            units_left_nxt[tag] = units_left_r[tag] - 1'b1;
            if (done_integrity) begin
              status_nxt[tag] = ST_INTEGRITY;
            end else if (done_media && (status_r[tag] != ST_INTEGRITY)) begin
              status_nxt[tag] = ST_MEDIA_ERROR;
            end
            if (units_left_r[tag] == LEN_W'(1)) begin
              tag_state_nxt[tag] = TAG_RESPONSE;
            end
          end
        end
        TAG_FLUSH: begin
          if (flush_reached[tag]) begin
            tag_state_nxt[tag] = TAG_RESPONSE;
            flush_pad_nxt[tag] = 1'b0;
          end
        end
        TAG_HOST_MAP: begin
          if (hmr_fire && (i_hmr.tag == TAG_W'(tag))) begin
            tag_state_nxt[tag] = TAG_RESPONSE;
            status_nxt[tag] = i_hmr.status;
          end
        end
        TAG_RESPONSE: begin
          if (response_load && response_grant[tag]) begin
            tag_state_nxt[tag] = TAG_SENT;
          end
        end
        TAG_SENT: begin
          if (rsp_fire && (o_rsp.tag == TAG_W'(tag))) begin
            tag_state_nxt[tag] = TAG_FREE;
          end
        end
        default: tag_state_nxt[tag] = TAG_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_state_r[tag] <= TAG_FREE;
        status_r[tag] <= ST_OK;
        units_left_r[tag] <= '0;
      end
      flush_pad_r <= '0;
    end else begin
      tag_state_r <= tag_state_nxt;
      status_r <= status_nxt;
      units_left_r <= units_left_nxt;
      flush_pad_r <= flush_pad_nxt;
    end
  end

  // Record the write-buffer head of each flush
  always_ff @(posedge i_clk) begin
    if (act_flush) begin
      flush_head_r[cmd_r.tag] <= cmd_head_r;
    end
  end

  // Send responses
  cfl_cmd_respond u_respond (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_request       (response_request),
      .i_status        (status_r),
      .o_grant         (response_grant),
      .o_load          (response_load),
      .i_hint_valid    (i_hint_valid),
      .o_hint_ready    (o_hint_ready),
      .i_hint_subregion(i_hint_subregion),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp           (o_rsp)
  );

  assign rsp_fire = o_rsp_valid && i_rsp_ready;

  // Merge unit and flush pads
  cfl_cmd_pad u_pad (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush_write  (act_flush),
      .i_flush_tag    (cmd_r.tag),
      .i_flush_head   (cmd_head_r[WBI_W-1:0]),
      .i_flush_request(flush_pad_r),
      .o_flush_grant  (flush_pad_grant),
      .o_flush_load   (flush_pad_load),
      .i_unit_valid   (unit_pad_valid),
      .o_unit_ready   (unit_pad_ready),
      .i_unit_wbi     (unit_pad_wbi),
      .o_padw_valid   (o_padw_valid),
      .i_padw_ready   (i_padw_ready),
      .o_padw_wbi     (o_padw_wbi)
  );

`ifndef SYNTHESIS
  property p_rsp_busy_tag;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_rsp_valid |-> tag_state_r[o_rsp.tag] == TAG_SENT;
  endproperty
  a_rsp_busy_tag :
  assert property (p_rsp_busy_tag);

  property p_done_expected;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) done_valid |-> (tag_state_r[done_tag] == TAG_UNITS) && (units_left_r[done_tag] != '0);
  endproperty
  a_done_expected :
  assert property (p_done_expected);

  property p_unit_tag_busy;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) unit_valid |-> tag_state_r[unit_tag] == TAG_UNITS;
  endproperty
  a_unit_tag_busy :
  assert property (p_unit_tag_busy);

  logic [TAGS-1:0] flush_waiting;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      flush_waiting[tag] = tag_state_r[tag] == TAG_FLUSH;
    end
  end

  property p_hmr_expected;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) i_hmr_valid |-> tag_state_r[i_hmr.tag] == TAG_HOST_MAP;
  endproperty
  a_hmr_expected :
  assert property (p_hmr_expected);

  property p_hmc_stable;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_hmc_valid && !i_hmc_ready |=> o_hmc_valid && $stable(
        o_hmc
    );
  endproperty
  a_hmc_stable :
  assert property (p_hmc_stable);

  property p_hmc_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) act_host_map_send |-> !hmc_full;
  endproperty
  a_hmc_no_overflow :
  assert property (p_hmc_no_overflow);

  property p_hmc_tag_waits;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) o_hmc_valid |-> tag_state_r[o_hmc.tag] == TAG_HOST_MAP;
  endproperty
  a_hmc_tag_waits :
  assert property (p_hmc_tag_waits);

  property p_flush_pad_owner;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) (flush_pad_r & ~flush_waiting) == '0;
  endproperty
  a_flush_pad_owner :
  assert property (p_flush_pad_owner);
`endif

endmodule
