// Collector pending relocations
module cfl_gc_pend
  import cfl_pkg::*;
#(
    localparam int K_W    = $clog2(SUMMARY_WORDS),
    localparam int BANKS  = 2,
    localparam int BANK_W = $clog2(BANKS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_sweep_done,
    output logic o_idle,
    output logic o_reloc_idle,
    input  logic i_cold,

    // Summary groups
    input  logic              i_victim_start,
    input  logic [ BANKS-1:0] i_group_start,
    input  logic              i_order_valid,
    input  logic [BANK_W-1:0] i_order_bank,
    input  logic [   K_W-1:0] i_order_k,
    input  logic              i_live_valid,
    input  logic [BANK_W-1:0] i_live_bank,
    input  logic [ BANKS-1:0] i_group_scanned,
    output logic [ BANKS-1:0] o_group_idle,

    // Tags for live units
    input  logic                 i_alloc_valid,
    output logic                 o_alloc_ready,
    input  logic [    LBA_W-1:0] i_alloc_lba,
    input  ppa_t                 i_alloc_ppa,
    input  logic                 i_alloc_summary,
    input  logic [   BANK_W-1:0] i_alloc_bank,
    input  logic [      K_W-1:0] i_alloc_k,
    output logic [GC_PEND_W-1:0] o_alloc_tag,

    // Units read into their slots, good or failed
    input  logic                 i_relq_valid,
    output logic                 o_relq_ready,
    input  logic [GC_PEND_W-1:0] i_relq_tag,
    input  logic [GC_SLOT_W-1:0] i_relq_slot,
    input  logic                 i_lost_valid,
    output logic                 o_lost_ready,
    input  logic [GC_PEND_W-1:0] i_lost_tag,

    // Units to read again, and slots given back
    output logic                 o_reread_valid,
    input  logic                 i_reread_ready,
    output logic [GC_PEND_W-1:0] o_reread_tag,
    output logic [    LBA_W-1:0] o_reread_lba,
    output ppa_t                 o_reread_ppa,
    output logic                 o_slot_free_valid,
    output logic [GC_SLOT_W-1:0] o_slot_free,

    // Allocator
    output logic       o_reloc_valid,
    input  logic       i_reloc_ready,
    output reloc_req_t o_reloc,
    input  logic       i_reloc_evt_valid,
    input  reloc_evt_t i_reloc_evt,

    // Map
    output logic     o_gcas_valid,
    input  logic     i_gcas_ready,
    output cas_req_t o_gcas,
    input  logic     i_gcas_rsp_valid,
    input  cas_rsp_t i_gcas_rsp,

    // Counter events
    output logic o_evt_relocation,
    output logic o_evt_cas_fail
);

  localparam int TAG_COUNT = 2 ** GC_PEND_W;
  localparam int SMALL_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int RELQ_W = GC_PEND_W + GC_SLOT_W;
  localparam int DONEQ_W = GC_PEND_W + 1;
  localparam int REREAD_W = GC_PEND_W + LBA_W + PPA_W;
  localparam int RELOC_W = $bits(reloc_req_t);
  localparam int CAS_W = $bits(cas_req_t);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SOURCES = 3;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int OPS = 4;
  localparam int OP_W = $clog2(OPS);
  localparam int ORIGIN_W = 1 + BANK_W + K_W;
  localparam int CAS_CNT_W = $clog2(TAG_COUNT + BANKS * SUMMARY_WORDS + 1);

  // Where a tag's unit came from
  typedef struct packed {
    logic              summary;
    logic [BANK_W-1:0] bank;
    logic [K_W-1:0]    k;
  } origin_t;

  // Table reads by source, and where their result goes
  typedef enum logic [SOURCE_W-1:0] {
    SRC_RELQ = SOURCE_W'(0),
    SRC_LOST = SOURCE_W'(1),
    SRC_DONE = SOURCE_W'(2)
  } source_e;

  typedef enum logic [OP_W-1:0] {
    OP_RELOC,
    OP_CAS,
    OP_LOST,
    OP_REREAD
  } op_e;

  // Tags
  logic tag_any;
  logic tag_all;
  logic tag_alloc;
  logic tag_free;
  logic [TAG_COUNT-1:0][GC_SLOT_W-1:0] slot_of_tag_r;
  logic [TAG_COUNT-1:0] held_r;
  origin_t origin_wdata;
  origin_t origin_rdata;

  // Source queues
  logic relq_push;
  logic relq_empty;
  logic relq_full;
  logic [RELQ_W-1:0] relq_head;
  logic lost_push;
  logic lost_empty;
  logic lost_full;
  logic [GC_PEND_W-1:0] lost_head;
  logic doneq_push;
  logic doneq_pop;
  logic doneq_empty;
  logic [DONEQ_W-1:0] doneq_head;
  logic [GC_PEND_W:0] doneq_count;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SMALL_DEPTH+1)-1:0] relq_count;
  logic [$clog2(SMALL_DEPTH+1)-1:0] lost_count;
  logic doneq_full;
  logic reloc_full;
  logic cas_full;
  logic reread_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done_take;
  logic done_load;
  logic done_bypass;
  logic done_valid_r;
  logic [DONEQ_W-1:0] done_head_r;
  logic done_fail;

  // Table read stage
  logic [SOURCES-1:0] eligible;
  logic [SOURCE_W-1:0] rr_r;
  logic select_valid;
  source_e select;
  logic [GC_PEND_W-1:0] select_tag;
  op_e select_op;
  logic rd_valid_r;
  op_e rd_op_r;
  logic [GC_PEND_W-1:0] rd_tag_r;
  logic [GC_SLOT_W-1:0] rd_slot_r;
  logic [LBA_W-1:0] lba_rdata;
  ppa_t old_rdata;
  ppa_t new_rdata;
  logic rd_finish;
  logic rd_to_group;
  logic rd_to_cas;

  // Output queues
  logic [OUT_COUNT_W-1:0] reloc_count;
  logic [OUT_COUNT_W-1:0] cas_count;
  logic [OUT_COUNT_W-1:0] reread_count;
  logic reloc_empty;
  logic cas_empty;
  logic reread_empty;
  logic [RELOC_W-1:0] reloc_head;
  logic [CAS_W-1:0] cas_head;
  logic [REREAD_W-1:0] reread_head;
  reloc_req_t reloc_push_data;
  cas_req_t cas_push_data;
  logic reloc_credit;
  logic cas_credit;
  logic reread_credit;

  // Events
  logic evt_placed;
  logic evt_taken;
  logic evt_done;
  logic release_slot;
  logic slot_free_valid_r;
  logic [GC_SLOT_W-1:0] slot_free_r;
  logic evt_relocation_r;
  logic evt_cas_fail_r;
  logic [CAS_CNT_W-1:0] cas_out_r;

  // Group commits
  logic commit_idle;
  logic commit_valid;
  cas_req_t commit_cas;
  logic cas_take;
  logic take_immediate;
  logic gcas_wait_r;
  logic gcas_commit_r;

  // Hand out tags and record each unit's LBA and old PPA
  assign tag_alloc = i_alloc_valid && tag_any;
  assign o_alloc_ready = tag_any;
  assign tag_free = rd_finish;

  cfl_gc_freelist #(
      .COUNT(TAG_COUNT)
  ) u_tags (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_alloc  (tag_alloc),
      .o_id     (o_alloc_tag),
      .o_any    (tag_any),
      .o_all    (tag_all),
      .i_free   (tag_free),
      .i_free_id(rd_tag_r)
  );

  assign origin_wdata = '{summary: i_alloc_summary, bank: i_alloc_bank, k: i_alloc_k};

  cfl_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH(ORIGIN_W)
  ) u_origin (
      .i_clk  (i_clk),
      .i_re   (select_valid),
      .i_raddr(select_tag),
      .o_rdata(origin_rdata),
      .i_we   (tag_alloc),
      .i_waddr(o_alloc_tag),
      .i_wdata(origin_wdata)
  );

  cfl_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH(LBA_W)
  ) u_lba (
      .i_clk  (i_clk),
      .i_re   (select_valid),
      .i_raddr(select_tag),
      .o_rdata(lba_rdata),
      .i_we   (tag_alloc),
      .i_waddr(o_alloc_tag),
      .i_wdata(i_alloc_lba)
  );

  cfl_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH(PPA_W)
  ) u_old_ppa (
      .i_clk  (i_clk),
      .i_re   (select_valid),
      .i_raddr(select_tag),
      .o_rdata(old_rdata),
      .i_we   (tag_alloc),
      .i_waddr(o_alloc_tag),
      .i_wdata(i_alloc_ppa)
  );

  // Record the placement of each relocation
  assign evt_placed = i_reloc_evt_valid && (i_reloc_evt.kind == RELOC_PLACED);
  assign evt_taken  = i_reloc_evt_valid && (i_reloc_evt.kind == RELOC_TAKEN);
  assign evt_done   = i_reloc_evt_valid && (i_reloc_evt.kind == RELOC_DONE);

  cfl_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH(PPA_W)
  ) u_new_ppa (
      .i_clk  (i_clk),
      .i_re   (select_valid),
      .i_raddr(select_tag),
      .o_rdata(new_rdata),
      .i_we   (evt_placed),
      .i_waddr(i_reloc_evt.tag),
      .i_wdata(i_reloc_evt.ppa)
  );

  // Queue units that were read
  assign o_relq_ready = !relq_full;
  assign relq_push = i_relq_valid && !relq_full;
  assign o_lost_ready = !lost_full;
  assign lost_push = i_lost_valid && !lost_full;

  cfl_fifo #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(RELQ_W)
  ) u_relq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (relq_push),
      .i_push_data({i_relq_tag, i_relq_slot}),
      .i_pop      (select_valid && (select == SRC_RELQ)),
      .o_head     (relq_head),
      .o_empty    (relq_empty),
      .o_full     (relq_full),
      .o_count    (relq_count)
  );

  cfl_fifo #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(GC_PEND_W)
  ) u_lostq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (lost_push),
      .i_push_data(i_lost_tag),
      .i_pop      (select_valid && (select == SRC_LOST)),
      .o_head     (lost_head),
      .o_empty    (lost_empty),
      .o_full     (lost_full),
      .o_count    (lost_count)
  );

  // Queue program results, which arrive without a ready and at most one per
  // tag. The head is held in a register so that the table read address does
  // not come through the queue's read mux. A result goes straight to the
  // head register when the queue behind it is empty, so it is seen in the
  // same cycle as before and the queue order is kept.
  assign done_take   = select_valid && (select == SRC_DONE);
  assign done_load   = !done_valid_r || done_take;
  assign doneq_pop   = done_load && !doneq_empty;
  assign done_bypass = done_load && doneq_empty && evt_done;
  assign doneq_push  = evt_done && !done_bypass;

  cfl_fifo #(
      .DEPTH(TAG_COUNT),
      .WIDTH(DONEQ_W)
  ) u_doneq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (doneq_push),
      .i_push_data({i_reloc_evt.tag, i_reloc_evt.fail}),
      .i_pop      (doneq_pop),
      .o_head     (doneq_head),
      .o_empty    (doneq_empty),
      .o_full     (doneq_full),
      .o_count    (doneq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else if (done_load) begin
      done_valid_r <= doneq_pop || done_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (doneq_pop) begin
      done_head_r <= doneq_head;
    end else if (done_bypass) begin
      done_head_r <= {i_reloc_evt.tag, i_reloc_evt.fail};
    end
  end

  assign done_fail = done_head_r[0];

  // Pick one queue a cycle, round robin, whose output has room
  assign reloc_credit = (int'(reloc_count) + int'(rd_valid_r && (rd_op_r == OP_RELOC))) < OUT_DEPTH;
  assign cas_credit = (int'(cas_count) +
      int'(rd_valid_r && ((rd_op_r == OP_CAS) || (rd_op_r == OP_LOST)))) < OUT_DEPTH;
  assign reread_credit = (int'(reread_count) + int'(rd_valid_r && (rd_op_r == OP_REREAD))) <
      OUT_DEPTH;
  assign eligible[SRC_RELQ] = !relq_empty && reloc_credit;
  assign eligible[SRC_LOST] = !lost_empty && cas_credit;
  assign eligible[SRC_DONE] = done_valid_r && (done_fail ? reread_credit : cas_credit);

  always_comb begin
    logic [ SOURCES-1:0] rotated;
    logic [SOURCE_W-1:0] pick;
    case (rr_r)
      SOURCE_W'(1): rotated = {eligible[0], eligible[2], eligible[1]};
      SOURCE_W'(2): rotated = {eligible[1], eligible[0], eligible[2]};
      default: rotated = eligible;
    endcase
    pick = rotated[0] ? SOURCE_W'(0) : (rotated[1] ? SOURCE_W'(1) : SOURCE_W'(2));
    select_valid = rotated != '0;
    case (rr_r)
      SOURCE_W'(1): select = source_e'((pick == SOURCE_W'(2)) ? SOURCE_W'(0) : pick + 1'b1);
      SOURCE_W'(2): select = source_e'((pick == SOURCE_W'(0)) ? SOURCE_W'(2) : pick - 1'b1);
      default: select = source_e'(pick);
    endcase
  end

  always_comb begin
    select_tag = relq_head[RELQ_W-1-:GC_PEND_W];
    select_op  = OP_RELOC;
    if (select == SRC_LOST) begin
      select_tag = lost_head;
      select_op  = OP_LOST;
    end else if (select == SRC_DONE) begin
      select_tag = done_head_r[DONEQ_W-1-:GC_PEND_W];
      select_op  = done_fail ? OP_REREAD : OP_CAS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r       <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= select_valid;
      if (select_valid) begin
        rr_r <= (select == SRC_DONE) ? SOURCE_W'(0) : select + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_valid) begin
      rd_op_r   <= select_op;
      rd_tag_r  <= select_tag;
      rd_slot_r <= relq_head[GC_SLOT_W-1:0];
    end
  end

  // A unit of a summary group waits for its group's commit, and a walked
  // unit is committed at once. Either way its tag is free again.
  assign rd_finish   = rd_valid_r && ((rd_op_r == OP_CAS) || (rd_op_r == OP_LOST));
  assign rd_to_group = rd_finish && origin_rdata.summary;
  assign rd_to_cas   = rd_finish && !origin_rdata.summary;

  // Build the requests from the table
  always_comb begin
    reloc_push_data = '0;
    reloc_push_data.tag = rd_tag_r;
    reloc_push_data.lba = lba_rdata;
    reloc_push_data.gslot = rd_slot_r;
    reloc_push_data.cold = i_cold;

    cas_push_data = '0;
    cas_push_data.lba = lba_rdata;
    cas_push_data.expect_entry.kind = L2P_MAPPED;
    cas_push_data.expect_entry.value = old_rdata;
    cas_push_data.id = WBI_W'(rd_op_r == OP_LOST);
    if (rd_op_r == OP_LOST) begin
      cas_push_data.new_entry.kind = L2P_LOST;
    end else begin
      cas_push_data.new_entry.kind  = L2P_MAPPED;
      cas_push_data.new_entry.value = new_rdata;
    end
  end

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(RELOC_W)
  ) u_reloc_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rd_valid_r && (rd_op_r == OP_RELOC)),
      .i_push_data(reloc_push_data),
      .i_pop      (o_reloc_valid && i_reloc_ready),
      .o_head     (reloc_head),
      .o_empty    (reloc_empty),
      .o_full     (reloc_full),
      .o_count    (reloc_count)
  );

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(CAS_W)
  ) u_cas_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rd_to_cas),
      .i_push_data(cas_push_data),
      .i_pop      (cas_take && take_immediate),
      .o_head     (cas_head),
      .o_empty    (cas_empty),
      .o_full     (cas_full),
      .o_count    (cas_count)
  );

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(REREAD_W)
  ) u_reread_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rd_valid_r && (rd_op_r == OP_REREAD)),
      .i_push_data({rd_tag_r, lba_rdata, old_rdata}),
      .i_pop      (o_reread_valid && i_reread_ready),
      .o_head     (reread_head),
      .o_empty    (reread_empty),
      .o_full     (reread_full),
      .o_count    (reread_count)
  );

  assign o_reloc_valid = !reloc_empty;
  assign o_reloc = reloc_req_t'(reloc_head);
  // Send walked units' CASes ahead of group commits, and hold the one shown
  // until it is taken
  assign take_immediate = gcas_wait_r ? !gcas_commit_r : !cas_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gcas_wait_r <= 1'b0;
    end else begin
      gcas_wait_r <= o_gcas_valid && !i_gcas_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    gcas_commit_r <= !take_immediate;
  end
  assign o_gcas_valid = !cas_empty || commit_valid;
  assign o_gcas = take_immediate ? cas_req_t'(cas_head) : commit_cas;
  assign cas_take = o_gcas_valid && i_gcas_ready;
  assign o_reread_valid = !reread_empty;
  assign o_reread_tag = reread_head[REREAD_W-1-:GC_PEND_W];
  assign o_reread_lba = reread_head[PPA_W+:LBA_W];
  assign o_reread_ppa = reread_head[PPA_W-1:0];

  // Give a slot back once its data is taken, or with a program result that
  // came without a taken report
  assign release_slot = (evt_taken || evt_done) && held_r[i_reloc_evt.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      slot_free_valid_r <= 1'b0;
    end else begin
      slot_free_valid_r <= release_slot;
      if (relq_push) begin
        held_r[i_relq_tag] <= 1'b1;
      end
      if (release_slot) begin
        held_r[i_reloc_evt.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (relq_push) begin
      slot_of_tag_r[i_relq_tag] <= i_relq_slot;
    end
    slot_free_r <= slot_of_tag_r[i_reloc_evt.tag];
  end

  assign o_slot_free_valid = slot_free_valid_r;
  assign o_slot_free = slot_free_r;

  // Count relocation CAS results and the CASes in flight. The ID of a CAS
  // only tells a loss from a relocation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_relocation_r <= 1'b0;
      evt_cas_fail_r   <= 1'b0;
      cas_out_r        <= '0;
    end else begin
      evt_relocation_r <= i_gcas_rsp_valid && !i_gcas_rsp.id[0] && i_gcas_rsp.ok;
      evt_cas_fail_r <= i_gcas_rsp_valid && !i_gcas_rsp.id[0] && !i_gcas_rsp.ok;
      cas_out_r <= cas_out_r + CAS_CNT_W'(cas_take) - CAS_CNT_W'(i_gcas_rsp_valid);
    end
  end

  // Commit each summary group's units once the group is complete
  cfl_gc_commit #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_sweep_done   (o_sweep_done),
      .o_idle         (commit_idle),
      .i_victim_start (i_victim_start),
      .i_group_start  (i_group_start),
      .i_order_valid  (i_order_valid),
      .i_order_bank   (i_order_bank),
      .i_order_k      (i_order_k),
      .i_live_valid   (i_live_valid),
      .i_live_bank    (i_live_bank),
      .i_group_scanned(i_group_scanned),
      .o_group_idle   (o_group_idle),
      .i_unit_valid   (rd_to_group),
      .i_unit_bank    (origin_rdata.bank),
      .i_unit_k       (origin_rdata.k),
      .i_unit_lost    (rd_op_r == OP_LOST),
      .i_unit_lba     (lba_rdata),
      .i_unit_old_ppa (old_rdata),
      .i_unit_new_ppa (new_rdata),
      .o_cas_valid    (commit_valid),
      .o_cas          (commit_cas),
      .i_cas_pop      (cas_take && !take_immediate)
  );


  assign o_evt_relocation = evt_relocation_r;
  assign o_evt_cas_fail = evt_cas_fail_r;

  assign o_idle = tag_all && relq_empty && lost_empty && doneq_empty && !done_valid_r &&
      !rd_valid_r && reloc_empty && cas_empty && reread_empty && !slot_free_valid_r &&
      commit_idle && (cas_out_r == '0);

  // Report that no read unit is on its way to the allocator
  assign o_reloc_idle = relq_empty && reloc_empty && !(rd_valid_r && (rd_op_r == OP_RELOC));

`ifndef SYNTHESIS
  // Shadow each tag through the allocator and the map
  logic [TAG_COUNT-1:0] in_alloc_r;
  logic [TAG_COUNT-1:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_alloc_r <= '0;
      placed_r   <= '0;
    end else begin
      if (o_reloc_valid && i_reloc_ready) begin
        in_alloc_r[o_reloc.tag] <= 1'b1;
        placed_r[o_reloc.tag]   <= 1'b0;
      end
      if (evt_placed) begin
        placed_r[i_reloc_evt.tag] <= 1'b1;
      end
      if (evt_done) begin
        in_alloc_r[i_reloc_evt.tag] <= 1'b0;
      end
    end
  end

  a_reloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_valid && i_reloc_ready |-> !in_alloc_r[o_reloc.tag])
  else $error("cfl_gc_pend: tag %0d relocated while still in the allocator", o_reloc.tag);

  a_event_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_reloc_evt_valid |-> in_alloc_r[i_reloc_evt.tag])
  else
    $error(
        "cfl_gc_pend: relocation event for tag %0d, which the allocator does not hold",
        i_reloc_evt.tag
    );

  a_done_after_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) evt_done && !i_reloc_evt.fail |-> placed_r[i_reloc_evt.tag])
  else $error("cfl_gc_pend: tag %0d programmed without a placement", i_reloc_evt.tag);

  a_taken_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) evt_taken |-> held_r[i_reloc_evt.tag])
  else $error("cfl_gc_pend: taken report for tag %0d, whose slot is already free", i_reloc_evt.tag);

  a_finish_after_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rd_finish |-> !in_alloc_r[rd_tag_r])
  else $error("cfl_gc_pend: tag %0d committed while still in the allocator", rd_tag_r);

  a_cas_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_gcas_rsp_valid |-> (cas_out_r != '0) || cas_take)
  else $error("cfl_gc_pend: CAS answer with none outstanding");

  a_doneq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(doneq_count) + int'(done_valid_r) <= $countones(
      ~in_alloc_r
  ))
  else $error("cfl_gc_pend: more program results queued than tags");

  a_reloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_reloc_valid && !i_reloc_ready |=> o_reloc_valid && $stable(
      o_reloc
  ))
  else $error("cfl_gc_pend: relocation changed before it was taken");

  a_gcas_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gcas_valid && !i_gcas_ready |=> o_gcas_valid && $stable(
      o_gcas
  ))
  else $error("cfl_gc_pend: CAS changed before it was taken");

  a_out_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) select_valid |-> (select == SRC_RELQ) ?
      reloc_credit : ((select == SRC_LOST) ? cas_credit : (done_fail ? reread_credit : cas_credit)))
  else $error("cfl_gc_pend: table read with no room for its result");

  // The head register is filled before the queue behind it
  a_done_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !done_valid_r |-> doneq_empty)
  else $error("cfl_gc_pend: program results queued behind an empty head register");

  a_done_bypass_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) done_bypass |-> doneq_count == '0)
  else $error("cfl_gc_pend: program result passed the queue while it held others");

  // A tag is read from the tables only while it is allocated, so never in
  // the cycle its origin entry is written
  a_origin_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) select_valid && tag_alloc |-> select_tag != o_alloc_tag)
  else $error("cfl_gc_pend: origin of tag %0d read in the cycle it is written", select_tag);
`endif

endmodule
