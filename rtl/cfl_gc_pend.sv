// Collector pending relocations
module cfl_gc_pend
  import cfl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,
    output logic o_reloc_idle,
    input  logic i_cold,

    // Tags for live units
    input  logic                 i_alloc_valid,
    output logic                 o_alloc_ready,
    input  logic [    LBA_W-1:0] i_alloc_lba,
    input  ppa_t                 i_alloc_ppa,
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

  // Table reads by source, and where their result goes
  typedef enum logic [1:0] {
    SRC_RELQ = 2'd0,
    SRC_LOST = 2'd1,
    SRC_DONE = 2'd2
  } source_e;

  typedef enum logic [1:0] {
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
  logic [TAG_COUNT-1:0] lost_r;

  // Source queues
  logic relq_push;
  logic relq_empty;
  logic relq_full;
  logic [$clog2(SMALL_DEPTH+1)-1:0] relq_count;
  logic [RELQ_W-1:0] relq_head;
  logic lost_push;
  logic lost_empty;
  logic lost_full;
  logic [$clog2(SMALL_DEPTH+1)-1:0] lost_count;
  logic [GC_PEND_W-1:0] lost_head;
  logic doneq_push;
  logic doneq_empty;
  logic [DONEQ_W-1:0] doneq_head;
  logic doneq_fail;
  logic [GC_PEND_W:0] doneq_count;

  // Table read stage
  logic [2:0] eligible;
  logic [1:0] rr_r;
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

  // Hand out tags and record each unit's LBA and old PPA
  assign tag_alloc = i_alloc_valid && tag_any;
  assign o_alloc_ready = tag_any;
  assign tag_free = i_gcas_rsp_valid;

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
      .i_free_id(i_gcas_rsp.id)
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
  assign relq_full = (32'(relq_count) == SMALL_DEPTH);
  assign lost_full = (32'(lost_count) == SMALL_DEPTH);
  assign o_relq_ready = !relq_full;
  assign relq_push = i_relq_valid && !relq_full;
  assign o_lost_ready = !lost_full;
  assign lost_push = i_lost_valid && !lost_full;

  cfl_gc_fifo #(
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
      .o_count    (relq_count)
  );

  cfl_gc_fifo #(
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
      .o_count    (lost_count)
  );

  // Queue program results, which arrive without a ready and at most one per tag
  assign doneq_push = evt_done;

  cfl_gc_fifo #(
      .DEPTH(TAG_COUNT),
      .WIDTH(DONEQ_W)
  ) u_doneq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (doneq_push),
      .i_push_data({i_reloc_evt.tag, i_reloc_evt.fail}),
      .i_pop      (select_valid && (select == SRC_DONE)),
      .o_head     (doneq_head),
      .o_empty    (doneq_empty),
      .o_count    (doneq_count)
  );

  assign doneq_fail = doneq_head[0];

  // Pick one queue a cycle, round robin, whose output has room
  assign reloc_credit = (32'(reloc_count) + 32'(rd_valid_r && (rd_op_r == OP_RELOC))) < OUT_DEPTH;
  assign cas_credit = (32'(cas_count) +
      32'(rd_valid_r && ((rd_op_r == OP_CAS) || (rd_op_r == OP_LOST)))) < OUT_DEPTH;
  assign reread_credit = (32'(reread_count) + 32'(rd_valid_r && (rd_op_r == OP_REREAD))) <
      OUT_DEPTH;
  assign eligible[SRC_RELQ] = !relq_empty && reloc_credit;
  assign eligible[SRC_LOST] = !lost_empty && cas_credit;
  assign eligible[SRC_DONE] = !doneq_empty && (doneq_fail ? reread_credit : cas_credit);

  always_comb begin
    logic [2:0] rotated;
    logic [1:0] pick;
    case (rr_r)
      2'd1: rotated = {eligible[0], eligible[2], eligible[1]};
      2'd2: rotated = {eligible[1], eligible[0], eligible[2]};
      default: rotated = eligible;
    endcase
    pick = rotated[0] ? 2'd0 : (rotated[1] ? 2'd1 : 2'd2);
    select_valid = rotated != '0;
    case (rr_r)
      2'd1: select = source_e'((pick == 2'd2) ? 2'd0 : pick + 2'd1);
      2'd2: select = source_e'((pick == 2'd0) ? 2'd2 : pick - 2'd1);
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
      select_tag = doneq_head[DONEQ_W-1-:GC_PEND_W];
      select_op  = doneq_fail ? OP_REREAD : OP_CAS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r       <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= select_valid;
      if (select_valid) begin
        rr_r <= (select == SRC_DONE) ? 2'd0 : 2'(select) + 2'd1;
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
    cas_push_data.id = rd_tag_r;
    if (rd_op_r == OP_LOST) begin
      cas_push_data.new_entry.kind = L2P_LOST;
    end else begin
      cas_push_data.new_entry.kind  = L2P_MAPPED;
      cas_push_data.new_entry.value = new_rdata;
    end
  end

  cfl_gc_fifo #(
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
      .o_count    (reloc_count)
  );

  cfl_gc_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(CAS_W)
  ) u_cas_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rd_valid_r && ((rd_op_r == OP_CAS) || (rd_op_r == OP_LOST))),
      .i_push_data(cas_push_data),
      .i_pop      (o_gcas_valid && i_gcas_ready),
      .o_head     (cas_head),
      .o_empty    (cas_empty),
      .o_count    (cas_count)
  );

  cfl_gc_fifo #(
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
      .o_count    (reread_count)
  );

  assign o_reloc_valid = !reloc_empty;
  assign o_reloc = reloc_req_t'(reloc_head);
  assign o_gcas_valid = !cas_empty;
  assign o_gcas = cas_req_t'(cas_head);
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
      lost_r <= '0;
      slot_free_valid_r <= 1'b0;
    end else begin
      slot_free_valid_r <= release_slot;
      if (relq_push) begin
        held_r[i_relq_tag] <= 1'b1;
      end
      if (release_slot) begin
        held_r[i_reloc_evt.tag] <= 1'b0;
      end
      if (lost_push) begin
        lost_r[i_lost_tag] <= 1'b1;
      end
      if (i_gcas_rsp_valid) begin
        lost_r[i_gcas_rsp.id] <= 1'b0;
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

  // Count relocation CAS results and free the tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_relocation_r <= 1'b0;
      evt_cas_fail_r   <= 1'b0;
    end else begin
      evt_relocation_r <= i_gcas_rsp_valid && !lost_r[i_gcas_rsp.id] && i_gcas_rsp.ok;
      evt_cas_fail_r   <= i_gcas_rsp_valid && !lost_r[i_gcas_rsp.id] && !i_gcas_rsp.ok;
    end
  end

  assign o_evt_relocation = evt_relocation_r;
  assign o_evt_cas_fail = evt_cas_fail_r;

  assign o_idle = tag_all && relq_empty && lost_empty && doneq_empty && !rd_valid_r &&
      reloc_empty && cas_empty && reread_empty && !slot_free_valid_r;

  // Report that no read unit is on its way to the allocator
  assign o_reloc_idle = relq_empty && reloc_empty && !(rd_valid_r && (rd_op_r == OP_RELOC));

`ifndef SYNTHESIS
  // Shadow each tag through the allocator and the map
  logic [TAG_COUNT-1:0] in_alloc_r;
  logic [TAG_COUNT-1:0] placed_r;
  logic [TAG_COUNT-1:0] in_cas_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_alloc_r <= '0;
      placed_r   <= '0;
      in_cas_r   <= '0;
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
      if (o_gcas_valid && i_gcas_ready) begin
        in_cas_r[o_gcas.id] <= 1'b1;
      end
      if (i_gcas_rsp_valid) begin
        in_cas_r[i_gcas_rsp.id] <= 1'b0;
      end
    end
  end

  a_reloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reloc_valid && i_reloc_ready |-> !in_alloc_r[o_reloc.tag])
  else $error("cfl_gc_pend: tag %0d relocated while still in the allocator", o_reloc.tag);

  a_event_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reloc_evt_valid |-> in_alloc_r[i_reloc_evt.tag])
  else
    $error(
        "cfl_gc_pend: relocation event for tag %0d, which the allocator does not hold",
        i_reloc_evt.tag
    );

  a_done_after_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    evt_done && !i_reloc_evt.fail |-> placed_r[i_reloc_evt.tag])
  else $error("cfl_gc_pend: tag %0d programmed without a placement", i_reloc_evt.tag);

  a_taken_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_taken |-> held_r[i_reloc_evt.tag])
  else $error("cfl_gc_pend: taken report for tag %0d, whose slot is already free", i_reloc_evt.tag);

  a_cas_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gcas_valid && i_gcas_ready |-> !in_cas_r[o_gcas.id] && !in_alloc_r[o_gcas.id])
  else $error("cfl_gc_pend: second CAS for tag %0d", o_gcas.id);

  a_cas_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gcas_rsp_valid |-> in_cas_r[i_gcas_rsp.id])
  else $error("cfl_gc_pend: CAS answer for tag %0d with none outstanding", i_gcas_rsp.id);

  a_doneq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(doneq_count) <= $countones(
      ~in_alloc_r
  ))
  else $error("cfl_gc_pend: more program results queued than tags");

  a_reloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reloc_valid && !i_reloc_ready |=> o_reloc_valid && $stable(
      o_reloc
  ))
  else $error("cfl_gc_pend: relocation changed before it was taken");

  a_gcas_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gcas_valid && !i_gcas_ready |=> o_gcas_valid && $stable(
      o_gcas
  ))
  else $error("cfl_gc_pend: CAS changed before it was taken");

  a_out_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_valid |-> (select == SRC_RELQ) ? reloc_credit :
                     ((select == SRC_LOST) ? cas_credit :
                      (doneq_fail ? reread_credit : cas_credit)))
  else $error("cfl_gc_pend: table read with no room for its result");
`endif

endmodule
