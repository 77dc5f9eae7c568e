// Write-buffer table
module cfl_alloc_wbuf
  import cfl_pkg::*;
#(
    parameter int DG_UNITS = 16,
    parameter int TRACKER_W = 2,
    localparam int OPEN_UNITS_W = $clog2(DG_UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Allocation and pointers
    input  logic               i_wba_valid,
    output logic               o_wba_ready,
    input  logic [  LBA_W-1:0] i_wba_lba,
    input  logic [HSLOT_W-1:0] i_wba_slot,
    output logic [    WBI_W:0] o_wb_head,
    output logic [    WBI_W:0] o_wb_tail,

    // Pad by entry
    input  logic             i_padw_valid,
    output logic             o_padw_ready,
    input  logic [WBI_W-1:0] i_padw_wbi,

    // Commit reports and commit CAS
    input  logic                 i_commit_valid,
    input  logic     [WBI_W-1:0] i_commit_wbi,
    output logic                 o_acas_valid,
    input  logic                 i_acas_ready,
    output cas_req_t             o_acas,
    input  logic                 i_answer_valid,
    input  logic     [WBI_W-1:0] i_answer_wbi,

    // Entries to the host stream
    output logic                    o_feed_valid,
    input  logic                    i_feed_ready,
    output logic [       WBI_W-1:0] o_feed_wbi,
    output logic [       LBA_W-1:0] o_feed_lba,
    output logic [     HSLOT_W-1:0] o_feed_slot,
    output logic                    o_feed_pad,
    output logic                    o_feed_redo,
    input  ppa_t                    i_feed_ppa,
    input  logic [   TRACKER_W-1:0] i_feed_tracker,
    input  logic [OPEN_UNITS_W-1:0] i_open_data_units,
    output logic                    o_pad_open_group,

    // Program done per host unit
    input  logic             i_programmed_valid,
    output logic             o_programmed_ready,
    input  logic [WBI_W-1:0] i_programmed_wbi,

    // Entries placed again after a program failure
    input logic             i_redo_valid,
    input logic [WBI_W-1:0] i_redo_wbi,
    input logic             i_redo_last,

    // CAS answers to the host stream trackers
    output logic                 o_answer_valid,
    output logic [TRACKER_W-1:0] o_answer_tracker
);

  localparam int PTR_W = WBI_W + 1;
  localparam int FEED_DEPTH = 4;
  localparam int FEED_PTR_W = $clog2(FEED_DEPTH) + 1;
  localparam int CAS_DEPTH = 4;
  localparam int CAS_PTR_W = $clog2(CAS_DEPTH) + 1;
  localparam int REDO_FEED_DEPTH = 2;
  localparam int REDO_FEED_PTR_W = $clog2(REDO_FEED_DEPTH) + 1;

  typedef struct packed {
    logic [LBA_W-1:0]   lba;
    logic [HSLOT_W-1:0] slot;
  } alloc_word_t;

  typedef struct packed {
    logic [LBA_W-1:0] lba;
    ppa_t             ppa;
  } placed_word_t;

  typedef struct packed {
    logic [WBI_W-1:0]   wbi;
    logic [LBA_W-1:0]   lba;
    logic [HSLOT_W-1:0] slot;
  } feed_entry_t;

  typedef struct packed {
    logic [WBI_W-1:0] wbi;
    logic             last;
  } redo_word_t;

  typedef struct packed {
    logic [WBI_W-1:0]   wbi;
    logic [LBA_W-1:0]   lba;
    logic [HSLOT_W-1:0] slot;
    logic               last;
  } redo_entry_t;

  // Pointers
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] place_r;
  logic [PTR_W-1:0] fetch_r;
  logic [PTR_W-1:0] used;
  logic [WBI_W-1:0] tail_index;
  logic [WBI_W-1:0] place_index;
  logic allocate;
  logic advance;

  // Per-entry flags
  logic [WB_ENTRIES-1:0] committed_r;
  logic [WB_ENTRIES-1:0] committed_nxt;
  logic [WB_ENTRIES-1:0] programmed_r;
  logic [WB_ENTRIES-1:0] programmed_nxt;
  logic [WB_ENTRIES-1:0] freed_r;
  logic [WB_ENTRIES-1:0] freed_nxt;
  logic [WB_ENTRIES-1:0] pad_request_r;
  logic [WB_ENTRIES-1:0] pad_request_nxt;
  logic [TRACKER_W-1:0] tracker_r[WB_ENTRIES];

  // Commit stage
  logic commit_q_valid_r;
  logic [WBI_W-1:0] commit_q_wbi_r;
  logic commit_push;
  logic mark_valid_r;
  logic [WBI_W-1:0] mark_wbi_r;
  logic programmed_take;
  logic programmed_push;

  // CAS-ready queue
  logic [PTR_W-1:0] ready_wr_r;
  logic [PTR_W-1:0] ready_rd_r;
  logic ready_push;
  logic [WBI_W-1:0] ready_push_wbi;
  logic ready_pop;
  logic [WBI_W-1:0] ready_rdata;

  // CAS issue pipeline
  logic lookup_valid_r;
  logic assemble_valid_r;
  logic [WBI_W-1:0] assemble_wbi_r;
  placed_word_t placed_rdata;
  cas_req_t cas_mem_r[CAS_DEPTH];
  logic [CAS_PTR_W-1:0] cas_wr_r;
  logic [CAS_PTR_W-1:0] cas_rd_r;
  logic [CAS_PTR_W-1:0] cas_count;
  logic cas_pop;

  // Feed prefetch
  feed_entry_t feed_mem_r[FEED_DEPTH];
  logic [FEED_PTR_W-1:0] feed_wr_r;
  logic [FEED_PTR_W-1:0] feed_rd_r;
  logic [FEED_PTR_W-1:0] feed_count;
  logic fetch_valid_r;
  logic [WBI_W-1:0] fetch_wbi_r;
  logic fetch;
  logic feed_take;
  logic fresh_take;
  alloc_word_t alloc_rdata;
  feed_entry_t feed_head;

  // Re-placement queue and its prefetch
  logic [PTR_W-1:0] redo_wr_r;
  logic [PTR_W-1:0] redo_rd_r;
  logic redo_pop;
  redo_word_t redo_rdata;
  logic redo_lookup_valid_r;
  logic redo_fetch_valid_r;
  redo_word_t redo_fetch_r;
  redo_entry_t redo_feed_r[REDO_FEED_DEPTH];
  logic [REDO_FEED_PTR_W-1:0] redo_feed_wr_r;
  logic [REDO_FEED_PTR_W-1:0] redo_feed_rd_r;
  logic [REDO_FEED_PTR_W-1:0] redo_feed_count;
  redo_entry_t redo_head;
  logic redo_take;

  // Pad by entry
  logic padw_valid_r;
  logic [WBI_W-1:0] padw_wbi_r;
  logic [WBI_W-1:0] padw_distance;
  logic [PTR_W-1:0] placed_count;
  logic [PTR_W-1:0] padw_back;
  logic padw_in_use;
  logic padw_placed;
  logic padw_mark;

  // Answers
  logic answer_valid_r;
  logic [TRACKER_W-1:0] answer_tracker_r;

  // Allocate at the head and retire at the tail
  assign used = head_r - tail_r;
  assign tail_index = tail_r[WBI_W-1:0];
  assign place_index = place_r[WBI_W-1:0];
  assign o_wba_ready = i_active && !used[WBI_W];
  assign allocate = i_wba_valid && o_wba_ready;
  assign advance = (tail_r != place_r) && freed_r[tail_index];
  assign o_wb_head = head_r;
  assign o_wb_tail = tail_r;

  cfl_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH($bits(alloc_word_t))
  ) u_alloc_ram (
      .i_clk  (i_clk),
      .i_re   (fetch || redo_lookup_valid_r),
      .i_raddr(redo_lookup_valid_r ? redo_rdata.wbi : fetch_r[WBI_W-1:0]),
      .o_rdata(alloc_rdata),
      .i_we   (allocate),
      .i_waddr(head_r[WBI_W-1:0]),
      .i_wdata({i_wba_lba, i_wba_slot})
  );

  // Prefetch entries for the host stream. An entry placed again reads the
  // RAM ahead of new entries.
  assign feed_count = feed_wr_r - feed_rd_r;
  assign fetch = (fetch_r != head_r) && ((int'(feed_count) + int'(fetch_valid_r)) < FEED_DEPTH) &&
      !redo_lookup_valid_r;
  assign feed_head = feed_mem_r[feed_rd_r[FEED_PTR_W-2:0]];

  // Queue entries to place again and look up their LBA and slot
  cfl_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH($bits(redo_word_t))
  ) u_redo_ram (
      .i_clk  (i_clk),
      .i_re   (redo_pop),
      .i_raddr(redo_rd_r[WBI_W-1:0]),
      .o_rdata(redo_rdata),
      .i_we   (i_redo_valid),
      .i_waddr(redo_wr_r[WBI_W-1:0]),
      .i_wdata({i_redo_wbi, i_redo_last})
  );

  assign redo_feed_count = redo_feed_wr_r - redo_feed_rd_r;
  assign redo_pop = (redo_rd_r != redo_wr_r) && ((int'(redo_feed_count) +
      int'(redo_lookup_valid_r) + int'(redo_fetch_valid_r)) < REDO_FEED_DEPTH);
  assign redo_head = redo_feed_r[redo_feed_rd_r[REDO_FEED_PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (redo_lookup_valid_r) begin
      redo_fetch_r <= redo_rdata;
    end
    if (redo_fetch_valid_r) begin
      redo_feed_r[redo_feed_wr_r[REDO_FEED_PTR_W-2:0]] <= '{
          wbi: redo_fetch_r.wbi,
          lba: alloc_rdata.lba,
          slot: alloc_rdata.slot,
          last: redo_fetch_r.last
      };
    end
  end

  // Present entries placed again ahead of new ones
  assign o_feed_redo = redo_feed_count != '0;
  assign o_feed_valid = o_feed_redo || (feed_count != '0);
  assign o_feed_wbi = o_feed_redo ? redo_head.wbi : feed_head.wbi;
  assign o_feed_lba = o_feed_redo ? redo_head.lba : feed_head.lba;
  assign o_feed_slot = o_feed_redo ? redo_head.slot : feed_head.slot;
  assign feed_take = o_feed_valid && i_feed_ready;
  assign fresh_take = feed_take && !o_feed_redo;
  assign redo_take = feed_take && o_feed_redo;

  // A pad request for the entry presented in this cycle is passed on at once.
  // The last entry of a failed group placed again pads its die group, because
  // the pad requests that waited on it went to the failed superblock.
  assign o_feed_pad = o_feed_redo ? redo_head.last :
      (pad_request_r[place_index] || (padw_mark && (padw_wbi_r == place_index)));

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r) begin
      feed_mem_r[feed_wr_r[FEED_PTR_W-2:0]] <= '{
          wbi: fetch_wbi_r,
          lba: alloc_rdata.lba,
          slot: alloc_rdata.slot
      };
    end
    if (fetch) begin
      fetch_wbi_r <= fetch_r[WBI_W-1:0];
    end
  end

  // Classify a pad request against tail, place pointer and open die group
  assign padw_distance = padw_wbi_r - tail_index;
  assign placed_count = place_r - tail_r;
  assign padw_in_use = {1'b0, padw_distance} < used;
  assign padw_placed = {1'b0, padw_distance} < placed_count;
  assign padw_back = placed_count - {1'b0, padw_distance};
  assign padw_mark = padw_valid_r && padw_in_use && !padw_placed;
  assign o_pad_open_group = padw_valid_r && padw_in_use && padw_placed &&
      (padw_back <= PTR_W'(i_open_data_units));
  assign o_padw_ready = i_active;

  // Register commits and program-done marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_q_valid_r <= 1'b0;
      mark_valid_r     <= 1'b0;
    end else begin
      commit_q_valid_r <= i_commit_valid;
      if (i_programmed_valid && o_programmed_ready) begin
        mark_valid_r <= 1'b1;
      end else if (programmed_take) begin
        mark_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    commit_q_wbi_r <= i_commit_wbi;
    if (i_programmed_valid && o_programmed_ready) begin
      mark_wbi_r <= i_programmed_wbi;
    end
  end

  // Queue an entry once it is both committed and programmed
  assign commit_push = commit_q_valid_r && programmed_r[commit_q_wbi_r];
  assign programmed_take = mark_valid_r && !commit_push;
  assign o_programmed_ready = i_active && (!mark_valid_r || programmed_take);
  assign programmed_push = programmed_take && (committed_r[mark_wbi_r] ||
      (commit_q_valid_r && (commit_q_wbi_r == mark_wbi_r)));
  assign ready_push = commit_push || programmed_push;
  assign ready_push_wbi = commit_push ? commit_q_wbi_r : mark_wbi_r;

  // Update flags
  always_comb begin
    committed_nxt   = committed_r;
    programmed_nxt  = programmed_r;
    freed_nxt       = freed_r;
    pad_request_nxt = pad_request_r;
    if (commit_q_valid_r) begin
      committed_nxt[commit_q_wbi_r] = 1'b1;
    end
    if (programmed_take) begin
      programmed_nxt[mark_wbi_r] = 1'b1;
    end
    if (i_answer_valid) begin
      freed_nxt[i_answer_wbi] = 1'b1;
    end
    if (padw_mark) begin
      pad_request_nxt[padw_wbi_r] = 1'b1;
    end
    if (advance) begin
      committed_nxt[tail_index]   = 1'b0;
      programmed_nxt[tail_index]  = 1'b0;
      freed_nxt[tail_index]       = 1'b0;
      pad_request_nxt[tail_index] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (feed_take) begin
      tracker_r[o_feed_wbi] <= i_feed_tracker;
    end
  end

  cfl_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(WBI_W)
  ) u_ready_ram (
      .i_clk  (i_clk),
      .i_re   (ready_pop),
      .i_raddr(ready_rd_r[WBI_W-1:0]),
      .o_rdata(ready_rdata),
      .i_we   (ready_push),
      .i_waddr(ready_wr_r[WBI_W-1:0]),
      .i_wdata(ready_push_wbi)
  );

  cfl_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH($bits(placed_word_t))
  ) u_placed_ram (
      .i_clk  (i_clk),
      .i_re   (lookup_valid_r),
      .i_raddr(ready_rdata),
      .o_rdata(placed_rdata),
      .i_we   (feed_take),
      .i_waddr(o_feed_wbi),
      .i_wdata({o_feed_lba, i_feed_ppa})
  );

  // Build CAS requests in a short pipeline with a credit on the output queue
  assign cas_count = cas_wr_r - cas_rd_r;
  assign ready_pop = (ready_rd_r != ready_wr_r) &&
      ((int'(cas_count) + int'(lookup_valid_r) + int'(assemble_valid_r)) < CAS_DEPTH);
  assign cas_pop = o_acas_valid && i_acas_ready;
  assign o_acas_valid = cas_count != '0;
  assign o_acas = cas_mem_r[cas_rd_r[CAS_PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (lookup_valid_r) begin
      assemble_wbi_r <= ready_rdata;
    end
    if (assemble_valid_r) begin
      cas_mem_r[cas_wr_r[CAS_PTR_W-2:0]] <= '{
          lba: placed_rdata.lba,
          expect_entry: '{kind: L2P_BUFFERED, reserved: 2'd0, value: PPA_W'(assemble_wbi_r)},
          new_entry: '{kind: L2P_MAPPED, reserved: 2'd0, value: placed_rdata.ppa},
          id: assemble_wbi_r
      };
    end
  end

  // Hand answers to the trackers
  always_ff @(posedge i_clk) begin
    if (i_answer_valid) begin
      answer_tracker_r <= tracker_r[i_answer_wbi];
    end
  end

  assign o_answer_valid   = answer_valid_r;
  assign o_answer_tracker = answer_tracker_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r              <= '0;
      tail_r              <= '0;
      place_r             <= '0;
      fetch_r             <= '0;
      committed_r         <= '0;
      programmed_r        <= '0;
      freed_r             <= '0;
      pad_request_r       <= '0;
      ready_wr_r          <= '0;
      ready_rd_r          <= '0;
      lookup_valid_r      <= 1'b0;
      assemble_valid_r    <= 1'b0;
      cas_wr_r            <= '0;
      cas_rd_r            <= '0;
      feed_wr_r           <= '0;
      feed_rd_r           <= '0;
      fetch_valid_r       <= 1'b0;
      redo_wr_r           <= '0;
      redo_rd_r           <= '0;
      redo_lookup_valid_r <= 1'b0;
      redo_fetch_valid_r  <= 1'b0;
      redo_feed_wr_r      <= '0;
      redo_feed_rd_r      <= '0;
      padw_valid_r        <= 1'b0;
      padw_wbi_r          <= '0;
      answer_valid_r      <= 1'b0;
    end else begin
      head_r              <= head_r + PTR_W'(allocate);
      tail_r              <= tail_r + PTR_W'(advance);
      place_r             <= place_r + PTR_W'(fresh_take);
      fetch_r             <= fetch_r + PTR_W'(fetch);
      committed_r         <= committed_nxt;
      programmed_r        <= programmed_nxt;
      freed_r             <= freed_nxt;
      pad_request_r       <= pad_request_nxt;
      ready_wr_r          <= ready_wr_r + PTR_W'(ready_push);
      ready_rd_r          <= ready_rd_r + PTR_W'(ready_pop);
      lookup_valid_r      <= ready_pop;
      assemble_valid_r    <= lookup_valid_r;
      cas_wr_r            <= cas_wr_r + CAS_PTR_W'(assemble_valid_r);
      cas_rd_r            <= cas_rd_r + CAS_PTR_W'(cas_pop);
      feed_wr_r           <= feed_wr_r + FEED_PTR_W'(fetch_valid_r);
      feed_rd_r           <= feed_rd_r + FEED_PTR_W'(fresh_take);
      fetch_valid_r       <= fetch;
      redo_wr_r           <= redo_wr_r + PTR_W'(i_redo_valid);
      redo_rd_r           <= redo_rd_r + PTR_W'(redo_pop);
      redo_lookup_valid_r <= redo_pop;
      redo_fetch_valid_r  <= redo_lookup_valid_r;
      redo_feed_wr_r      <= redo_feed_wr_r + REDO_FEED_PTR_W'(redo_fetch_valid_r);
      redo_feed_rd_r      <= redo_feed_rd_r + REDO_FEED_PTR_W'(redo_take);
      padw_valid_r        <= i_padw_valid && o_padw_ready;
      padw_wbi_r          <= i_padw_wbi;
      answer_valid_r      <= i_answer_valid;
    end
  end

`ifndef SYNTHESIS
  logic [PTR_W-1:0] ready_count;
  logic [WBI_W-1:0] commit_distance;
  logic [WBI_W-1:0] programmed_distance;
  logic [WBI_W-1:0] redo_distance;
  assign ready_count = ready_wr_r - ready_rd_r;
  assign redo_distance = i_redo_wbi - tail_index;
  assign commit_distance = commit_q_wbi_r - tail_index;
  assign programmed_distance = mark_wbi_r - tail_index;

  // Pointer order
  a_head_ahead_of_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) used <= PTR_W'(WB_ENTRIES))
  else $error("cfl_alloc_wbuf: tail passed head");

  a_place_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (place_r - tail_r) <= used && (fetch_r - place_r) <= (head_r - place_r))
  else $error("cfl_alloc_wbuf: place or fetch pointer outside the table");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) allocate |-> used < PTR_W'(WB_ENTRIES))
  else $error("cfl_alloc_wbuf: allocation into a full table");

  a_clean_on_allocate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) allocate |-> !committed_r[head_r[WBI_W-1:0]] && !programmed_r[head_r[WBI_W-1:0]] &&
      !freed_r[head_r[WBI_W-1:0]] && !pad_request_r[head_r[WBI_W-1:0]])
  else $error("cfl_alloc_wbuf: allocated entry %0d has stale flags", head_r[WBI_W-1:0]);

  // Commits, programs and answers
  a_commit_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) commit_q_valid_r |-> (int'(commit_distance) < int'(used)) && !committed_r[commit_q_wbi_r])
  else
    $error("cfl_alloc_wbuf: commit of entry %0d not allocated or committed twice", commit_q_wbi_r);

  a_programmed_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) programmed_take |-> (int'(programmed_distance) < int'(placed_count)) &&
      !programmed_r[mark_wbi_r])
  else $error("cfl_alloc_wbuf: program done for entry %0d not placed or done twice", mark_wbi_r);

  a_answer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_answer_valid |-> committed_r[i_answer_wbi] && programmed_r[i_answer_wbi] &&
      !freed_r[i_answer_wbi])
  else $error("cfl_alloc_wbuf: CAS answer for entry %0d that owes none", i_answer_wbi);

  a_cas_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) cas_pop |-> committed_r[o_acas.id] && programmed_r[o_acas.id])
  else $error("cfl_alloc_wbuf: CAS for entry %0d before its commit", o_acas.id);

  a_single_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !(commit_push && programmed_push))
  else $error("cfl_alloc_wbuf: two pushes into the CAS-ready queue");

  // Queues
  a_ready_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) ready_count <= PTR_W'(WB_ENTRIES))
  else $error("cfl_alloc_wbuf: CAS-ready queue overflow");

  a_cas_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(cas_count) <= CAS_DEPTH)
  else $error("cfl_alloc_wbuf: CAS queue overflow");

  a_feed_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(feed_count) <= FEED_DEPTH)
  else $error("cfl_alloc_wbuf: feed queue overflow");

  a_feed_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_feed_valid && !o_feed_redo |-> o_feed_wbi == place_index)
  else $error("cfl_alloc_wbuf: feed out of allocation order");

  // Entries placed again
  a_redo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (redo_wr_r - redo_rd_r) <= PTR_W'(WB_ENTRIES) && int'(redo_feed_count) <= REDO_FEED_DEPTH)
  else $error("cfl_alloc_wbuf: re-placement queue overflow");

  a_redo_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_redo_valid |-> (int'(redo_distance) < int'(placed_count)) && !programmed_r[i_redo_wbi] &&
      !freed_r[i_redo_wbi])
  else $error("cfl_alloc_wbuf: entry %0d placed again but not placed or already done", i_redo_wbi);

  // Handshakes
  a_acas_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_acas_valid && !i_acas_ready |=> o_acas_valid && $stable(
      o_acas
  ))
  else $error("cfl_alloc_wbuf: CAS request changed before it was taken");

  // An entry placed again may take over from a new entry that waits
  a_feed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_feed_valid && !i_feed_ready |=> o_feed_valid && (o_feed_redo || $stable(
      o_feed_wbi
  )))
  else $error("cfl_alloc_wbuf: feed entry changed before it was taken");
`endif

endmodule
