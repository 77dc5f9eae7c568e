// Collector liveness checks
module cfl_gc_check
  import cfl_pkg::*;
#(
    localparam int K_W = $clog2(SUMMARY_WORDS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,

    // Summary entries
    input  logic             i_entry_valid,
    output logic             o_entry_ready,
    input  logic             i_entry_bank,
    input  logic [  K_W-1:0] i_entry_k,
    input  logic             i_entry_map,
    input  logic [LBA_W-1:0] i_entry_value,
    input  ppa_t             i_entry_ppa,

    // Units found by a walk
    input  logic                 i_wchk_valid,
    output logic                 o_wchk_ready,
    input  logic [GC_SLOT_W-1:0] i_wchk_slot,
    input  logic [    LBA_W-1:0] i_wchk_lba,
    input  ppa_t                 i_wchk_ppa,
    input  logic                 i_wmap_valid,
    output logic                 o_wmap_ready,
    input  logic [    SEG_W-1:0] i_wmap_segment,
    input  ppa_t                 i_wmap_ppa,

    // Results
    output logic                 o_live_valid,
    output logic                 o_live_bank,
    output logic [      K_W-1:0] o_live_k,
    output logic                 o_answer_valid,
    output logic                 o_answer_bank,
    output logic                 o_wres_valid,
    output logic [GC_SLOT_W-1:0] o_wres_slot,
    output logic                 o_wres_live,

    // Map
    output logic                 o_gchk_valid,
    input  logic                 i_gchk_ready,
    output logic [    LBA_W-1:0] o_gchk_lba,
    output ppa_t                 o_gchk_ppa,
    output logic [GC_PEND_W-1:0] o_gchk_id,
    input  logic                 i_gchk_rsp_valid,
    input  logic [GC_PEND_W-1:0] i_gchk_rsp_id,
    input  logic                 i_gchk_rsp_live,
    output logic                 o_gmchk_valid,
    input  logic                 i_gmchk_ready,
    output logic [    SEG_W-1:0] o_gmchk_segment,
    output ppa_t                 o_gmchk_ppa,
    input  logic                 i_gmchk_rsp_valid,
    input  logic                 i_gmchk_rsp_live,
    output logic                 o_gforce_valid,
    input  logic                 i_gforce_ready,
    output logic [    SEG_W-1:0] o_gforce_segment
);

  localparam int CHECKS = 2 ** GC_PEND_W;
  localparam int CTX_W = 2 + K_W;
  localparam int OUT_DEPTH = 2;
  localparam int MAP_DEPTH = 8;
  localparam int FORCES = 8;
  localparam int FORCE_W = $clog2(FORCES);
  localparam int POLL_W = 9;
  localparam int GCHK_W = LBA_W + PPA_W + GC_PEND_W;
  localparam int GMCHK_W = SEG_W + PPA_W;
  localparam int RECORD_W = 1 + FORCE_W + SEG_W + PPA_W;

  // Context of a check, by bank and entry or by GC slot
  typedef struct packed {
    logic           walk;
    logic           bank;
    logic [K_W-1:0] index;
  } context_t;

  typedef struct packed {
    logic               poll;
    logic [FORCE_W-1:0] entry;
    logic [SEG_W-1:0]   segment;
    ppa_t               ppa;
  } record_t;

  // Data checks
  logic id_any;
  logic id_all;
  logic [GC_PEND_W-1:0] id_head;
  logic id_alloc;
  logic [$clog2(OUT_DEPTH+1)-1:0] gchk_count;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic gchk_full;
  logic gmchk_full;
  logic pending_force_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic gchk_empty;
  logic [GCHK_W-1:0] gchk_head;
  logic gchk_room;
  logic take_wchk;
  logic take_entry_data;
  logic [LBA_W-1:0] gchk_lba;
  ppa_t gchk_ppa;
  context_t issue_context;

  // Answers of data checks
  logic answer_valid_r;
  logic answer_live_r;
  logic [GC_PEND_W-1:0] answer_id_r;
  context_t answer_context;

  // Map checks
  logic [$clog2(OUT_DEPTH+1)-1:0] gmchk_count;
  logic gmchk_empty;
  logic [GMCHK_W-1:0] gmchk_head;
  logic gmchk_room;
  logic [$clog2(MAP_DEPTH+1)-1:0] record_count;
  logic record_empty;
  logic record_full;
  logic [RECORD_W-1:0] record_head_bits;
  record_t record_head;
  record_t record_push;
  logic [$clog2(MAP_DEPTH+1)-1:0] pending_force_count;
  logic pending_force_empty;
  logic [GMCHK_W-1:0] pending_force_head;
  logic map_capacity;
  logic take_wmap;
  logic take_entry_map;
  logic take_poll;
  logic gmchk_push;
  logic force_push;

  // Forced writebacks and their polls
  logic [FORCES-1:0] force_valid_r;
  logic [FORCES-1:0] force_due_r;
  logic [FORCES-1:0] force_polling_r;
  logic [FORCES-1:0][SEG_W-1:0] force_segment_r;
  ppa_t [FORCES-1:0] force_ppa_r;
  logic [POLL_W-1:0] poll_timer_r;
  logic [FORCE_W-1:0] free_entry;
  logic any_free_entry;
  logic [FORCE_W-1:0] due_entry;
  logic any_due;
  logic gforce_valid_r;
  logic [SEG_W-1:0] gforce_segment_r;
  logic force_load;
  logic retire_poll;

  // Pick the lowest set bit of a force-table mask
  function automatic logic [FORCE_W:0] lowest(input logic [FORCES-1:0] mask);
    lowest = '0;
    for (int index = FORCES - 1; index >= 0; index--) begin
      if (mask[index]) begin
        lowest = {1'b1, FORCE_W'(index)};
      end
    end
  endfunction

  // Issue data checks, walked units first because they hold GC slots
  assign gchk_room = (int'(gchk_count) < OUT_DEPTH);
  assign take_wchk = i_wchk_valid && gchk_room && id_any;
  assign take_entry_data = i_entry_valid && !i_entry_map && gchk_room && id_any && !i_wchk_valid;
  assign id_alloc = take_wchk || take_entry_data;
  assign o_wchk_ready = gchk_room && id_any;
  assign gchk_lba = i_wchk_valid ? i_wchk_lba : i_entry_value;
  assign gchk_ppa = i_wchk_valid ? i_wchk_ppa : i_entry_ppa;

  always_comb begin
    issue_context = '0;
    if (i_wchk_valid) begin
      issue_context.walk  = 1'b1;
      issue_context.index = K_W'(i_wchk_slot);
    end else begin
      issue_context.bank  = i_entry_bank;
      issue_context.index = i_entry_k;
    end
  end

  cfl_gc_freelist #(
      .COUNT(CHECKS)
  ) u_ids (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_alloc  (id_alloc),
      .o_id     (id_head),
      .o_any    (id_any),
      .o_all    (id_all),
      .i_free   (answer_valid_r),
      .i_free_id(answer_id_r)
  );

  cfl_ram_1r1w #(
      .DEPTH(CHECKS),
      .WIDTH(CTX_W)
  ) u_contexts (
      .i_clk  (i_clk),
      .i_re   (i_gchk_rsp_valid),
      .i_raddr(i_gchk_rsp_id),
      .o_rdata(answer_context),
      .i_we   (id_alloc),
      .i_waddr(id_head),
      .i_wdata(issue_context)
  );

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(GCHK_W)
  ) u_gchk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (id_alloc),
      .i_push_data({gchk_lba, gchk_ppa, id_head}),
      .i_pop      (o_gchk_valid && i_gchk_ready),
      .o_head     (gchk_head),
      .o_empty    (gchk_empty),
      .o_full     (gchk_full),
      .o_count    (gchk_count)
  );

  assign o_gchk_valid = !gchk_empty;
  assign o_gchk_lba = gchk_head[GCHK_W-1-:LBA_W];
  assign o_gchk_ppa = gchk_head[GC_PEND_W+:PPA_W];
  assign o_gchk_id = gchk_head[GC_PEND_W-1:0];

  // Route data check answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
    end else begin
      answer_valid_r <= i_gchk_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    answer_live_r <= i_gchk_rsp_live;
    answer_id_r   <= i_gchk_rsp_id;
  end

  assign o_live_valid = answer_valid_r && !answer_context.walk && answer_live_r;
  assign o_live_bank = answer_context.bank;
  assign o_live_k = answer_context.index;
  assign o_answer_valid = answer_valid_r && !answer_context.walk;
  assign o_answer_bank = answer_context.bank;
  assign o_wres_valid = answer_valid_r && answer_context.walk;
  assign o_wres_slot = answer_context.index[GC_SLOT_W-1:0];
  assign o_wres_live = answer_live_r;

  // Issue map checks for walked units, then summary entries, then polls of
  // forced writebacks. A check that may find a live page needs room to hold
  // its force, and while it waits for room the polls go ahead, because only
  // a poll frees room.
  assign gmchk_room = (int'(gmchk_count) < OUT_DEPTH);
  assign map_capacity = (int'(record_count) + int'(pending_force_count)) < MAP_DEPTH;
  assign take_wmap = i_wmap_valid && gmchk_room && map_capacity;
  assign take_entry_map = i_entry_valid && i_entry_map && gmchk_room && map_capacity &&
      !i_wmap_valid;
  assign take_poll = any_due && gmchk_room && !record_full && !take_wmap && !take_entry_map;
  assign gmchk_push = take_wmap || take_entry_map || take_poll;
  assign o_wmap_ready = gmchk_room && map_capacity;
  assign o_entry_ready = i_entry_map ? (gmchk_room && map_capacity && !i_wmap_valid) :
      (gchk_room && id_any && !i_wchk_valid);

  always_comb begin
    record_push = '0;
    if (take_wmap) begin
      record_push.segment = i_wmap_segment;
      record_push.ppa = i_wmap_ppa;
    end else if (take_entry_map) begin
      record_push.segment = i_entry_value[SEG_W-1:0];
      record_push.ppa = i_entry_ppa;
    end else begin
      record_push.poll = 1'b1;
      record_push.entry = due_entry;
      record_push.segment = force_segment_r[due_entry];
      record_push.ppa = force_ppa_r[due_entry];
    end
  end

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(GMCHK_W)
  ) u_gmchk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (gmchk_push),
      .i_push_data({record_push.segment, record_push.ppa}),
      .i_pop      (o_gmchk_valid && i_gmchk_ready),
      .o_head     (gmchk_head),
      .o_empty    (gmchk_empty),
      .o_full     (gmchk_full),
      .o_count    (gmchk_count)
  );

  assign o_gmchk_valid = !gmchk_empty;
  assign o_gmchk_segment = gmchk_head[GMCHK_W-1-:SEG_W];
  assign o_gmchk_ppa = gmchk_head[PPA_W-1:0];

  // Match answers to checks in issue order
  cfl_fifo #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (gmchk_push),
      .i_push_data(record_push),
      .i_pop      (i_gmchk_rsp_valid),
      .o_head     (record_head_bits),
      .o_empty    (record_empty),
      .o_full     (record_full),
      .o_count    (record_count)
  );

  assign record_head = record_t'(record_head_bits);
  assign force_push  = i_gmchk_rsp_valid && !record_head.poll && i_gmchk_rsp_live;
  assign retire_poll = i_gmchk_rsp_valid && record_head.poll && !i_gmchk_rsp_live;

  cfl_fifo #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(GMCHK_W)
  ) u_pending_forces (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (force_push),
      .i_push_data({record_head.segment, record_head.ppa}),
      .i_pop      (force_load),
      .o_head     (pending_force_head),
      .o_empty    (pending_force_empty),
      .o_full     (pending_force_full),
      .o_count    (pending_force_count)
  );

  // Send a force once a table entry can watch it
  assign {any_free_entry, free_entry} = lowest(~force_valid_r);
  assign {any_due, due_entry} = lowest(force_due_r);
  assign force_load = !gforce_valid_r && !pending_force_empty && any_free_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gforce_valid_r <= 1'b0;
    end else if (force_load) begin
      gforce_valid_r <= 1'b1;
    end else if (i_gforce_ready) begin
      gforce_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (force_load) begin
      gforce_segment_r <= pending_force_head[GMCHK_W-1-:SEG_W];
    end
  end

  assign o_gforce_valid   = gforce_valid_r;
  assign o_gforce_segment = gforce_segment_r;

  // Poll every forced page until the directory has moved off it, so that the
  // victim is not released while its count can still drop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_valid_r   <= '0;
      force_due_r     <= '0;
      force_polling_r <= '0;
      poll_timer_r    <= '0;
    end else begin
      poll_timer_r <= poll_timer_r + 1'b1;
      for (int entry = 0; entry < FORCES; entry++) begin
        if (force_load && (free_entry == FORCE_W'(entry))) begin
          force_valid_r[entry] <= 1'b1;
          force_due_r[entry]   <= 1'b0;
        end else begin
          if (retire_poll && (record_head.entry == FORCE_W'(entry))) begin
            force_valid_r[entry] <= 1'b0;
          end
          if (take_poll && (due_entry == FORCE_W'(entry))) begin
            force_due_r[entry] <= 1'b0;
            force_polling_r[entry] <= 1'b1;
          end else if (i_gmchk_rsp_valid && record_head.poll &&
                       (record_head.entry == FORCE_W'(entry))) begin
            force_polling_r[entry] <= 1'b0;
          end else if ((poll_timer_r == '1) && force_valid_r[entry] && !force_polling_r[entry]) begin
            force_due_r[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (force_load) begin
      force_segment_r[free_entry] <= pending_force_head[GMCHK_W-1-:SEG_W];
      force_ppa_r[free_entry] <= pending_force_head[PPA_W-1:0];
    end
  end

  assign o_idle = id_all && gchk_empty && !answer_valid_r && gmchk_empty && record_empty &&
      pending_force_empty && !gforce_valid_r && (force_valid_r == '0);

`ifndef SYNTHESIS
  a_gchk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gchk_valid && !i_gchk_ready |=> o_gchk_valid && $stable(
      gchk_head
  ))
  else $error("cfl_gc_check: data check changed before it was taken");

  a_gmchk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gmchk_valid && !i_gmchk_ready |=> o_gmchk_valid && $stable(
      gmchk_head
  ))
  else $error("cfl_gc_check: map check changed before it was taken");

  a_gforce_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gforce_valid && !i_gforce_ready |=> o_gforce_valid && $stable(
      o_gforce_segment
  ))
  else $error("cfl_gc_check: forced writeback changed before it was taken");

  a_map_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gmchk_rsp_valid |-> !record_empty)
  else $error("cfl_gc_check: map check answer with none outstanding");

  a_map_answer_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gmchk_rsp_valid |-> (int'(record_count) > int'(gmchk_count)))
  else $error("cfl_gc_check: map check answered before the map took it");

  a_force_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) force_push |-> (int'(pending_force_count) < MAP_DEPTH))
  else $error("cfl_gc_check: no room for a forced writeback");

  a_poll_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gmchk_rsp_valid && record_head.poll |-> force_valid_r[record_head.entry])
  else $error("cfl_gc_check: poll answer for an idle force entry");

  a_one_poll_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) take_poll |-> !force_polling_r[due_entry] && force_valid_r[due_entry])
  else $error("cfl_gc_check: second poll of force entry %0d", due_entry);

  a_entry_ppa_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (take_entry_data || take_entry_map) |-> !$isunknown(
      {i_entry_value, i_entry_ppa}
  ))
  else $error("cfl_gc_check: unknown summary entry");
`endif

endmodule
