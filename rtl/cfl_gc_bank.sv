// Summary group bank
module cfl_gc_bank
  import cfl_pkg::*;
#(
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEG_ENTRIES = 4096,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    localparam int K_W = $clog2(SUMMARY_WORDS),
    localparam int PP_W = K_W - UNIT_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_sweep_done,
    output logic o_idle,

    // Summary load
    input  logic              i_start,
    input  logic              i_beat_valid,
    input  logic [BEAT_W-1:0] i_beat_data,
    input  logic              i_beat_last,
    input  logic              i_done_valid,
    input  logic              i_done_fail,
    output logic              o_failed,
    input  logic              i_failed_taken,

    // Entries in segment order
    input  logic             i_trav_turn,
    output logic             o_entry_valid,
    input  logic             i_entry_ready,
    output logic [  K_W-1:0] o_entry_k,
    output logic             o_entry_map,
    output logic [LBA_W-1:0] o_entry_value,
    output logic             o_trav_done,

    // Check answers
    input logic           i_live_valid,
    input logic [K_W-1:0] i_live_k,
    input logic           i_answer,

    // Plane pages with live units
    input  logic                                 i_scan_turn,
    output logic                                 o_page_valid,
    input  logic                                 i_page_ready,
    output logic [          PP_W-1:0]            o_page_index,
    output logic [UNITS_PER_PAGE-1:0]            o_page_mask,
    output logic [UNITS_PER_PAGE-1:0][LBA_W-1:0] o_page_lba,
    output logic                                 o_scan_done
);

  localparam int BEATS = SUMMARY_BEATS;
  localparam int BEAT_IDX_W = $clog2(BEATS);
  localparam int BEAT_CNT_W = $clog2(BEATS + 1);
  localparam int WORDS = SUMMARY_WORDS;
  localparam int LAST_K = WORDS - 1;
  localparam int SEG_SHIFT = $clog2(SEG_ENTRIES);
  localparam int BUCKETS = (SEGMENTS < 1024) ? 2 ** $clog2(SEGMENTS) : 1024;
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int BCNT_W = $clog2(BUCKETS + 1);
  localparam int PENDING_W = K_W + 1;
  localparam int GRACE = 16;
  localparam int GRACE_W = $clog2(GRACE + 1);
  localparam int START_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int PAGE_DEPTH = 2;
  localparam int PAGE_FIELDS_W = PP_W + UNITS_PER_PAGE + UNITS_PER_PAGE * LBA_W;
  localparam logic [K_W-1:0] NIL = '1;
  localparam int BANK_STATES = 8;
  localparam int STATE_W = $clog2(BANK_STATES);
  localparam int WORD_W = BEAT_W / UNITS_PER_PAGE;
  localparam int KIND_BITS = $bits(oob_kind_e);

  typedef enum logic [STATE_W-1:0] {
    B_IDLE,
    B_LOAD,
    B_LINK,
    B_LINKED,
    B_TRAV,
    B_DRAIN,
    B_SCAN,
    B_FAILED
  } bank_state_e;

  bank_state_e state_r;
  bank_state_e state_nxt;
  logic failed_taken_r;
  logic trav_reported_r;

  // Reset sweep of the head table
  logic sweep_done_r;
  logic [BUCKET_W-1:0] sweep_addr_r;

  // Load
  logic [BEAT_CNT_W-1:0] beat_count_r;
  logic done_seen_r;
  logic done_fail_r;
  logic [GRACE_W-1:0] grace_r;
  logic load_complete;
  logic load_failed;

  // Link pipeline
  logic [K_W:0] link_k_r;
  logic link_issue;
  logic l1_valid_r;
  logic [K_W-1:0] l1_k_r;
  logic l2_valid_r;
  logic [K_W-1:0] l2_k_r;
  logic [BUCKET_W-1:0] l2_bucket_r;
  logic last_write_valid_r;
  logic [BUCKET_W-1:0] last_write_bucket_r;
  logic [K_W-1:0] last_write_k_r;
  oob_kind_e l1_kind;
  logic [LBA_W-1:0] l1_value;
  logic l1_linkable;
  logic [BUCKET_W-1:0] l1_bucket;
  logic [K_W-1:0] l2_old_head;
  logic link_done;
  logic [BCNT_W-1:0] bucket_count_r;

  // Traversal
  logic [BCNT_W-1:0] fetch_index_r;
  logic f1_valid_r;
  logic f2_valid_r;
  logic fetch_issue;
  logic start_empty;
  logic [$clog2(START_DEPTH+1)-1:0] start_count;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic start_full;
  logic out_full;
  logic page_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [K_W-1:0] start_head;
  logic start_pop;
  logic chase_pend_r;
  logic [K_W-1:0] chase_k_r;
  logic held_valid_r;
  logic [K_W-1:0] held_k_r;
  logic from_link;
  logic succ_valid;
  logic [K_W-1:0] succ_k;
  logic chase_issue;
  logic out_empty;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [K_W+LBA_W:0] out_head;
  logic out_pop;
  oob_kind_e chase_kind;
  logic [LBA_W-1:0] chase_value;
  logic trav_done;
  logic [PENDING_W-1:0] pending_r;

  // Scan
  logic [UNITS_PER_PAGE-1:0][(WORDS/UNITS_PER_PAGE)-1:0] live_r;
  logic [PP_W:0] scan_j_r;
  logic scan_issue;
  logic s1_valid_r;
  logic [PP_W-1:0] s1_j_r;
  logic [UNITS_PER_PAGE-1:0] s1_mask_r;
  logic [UNITS_PER_PAGE-1:0] scan_mask;
  logic page_empty;
  logic [$clog2(PAGE_DEPTH+1)-1:0] page_count;
  logic [PAGE_FIELDS_W-1:0] page_push_data;
  logic [PAGE_FIELDS_W-1:0] page_head;
  logic scan_done;

  // RAM ports
  logic beat_re;
  logic [BEAT_IDX_W-1:0] beat_raddr;
  logic [BEAT_W-1:0] beat_rdata;
  logic beat_we;
  logic head_re;
  logic [BUCKET_W-1:0] head_raddr;
  logic [K_W-1:0] head_rdata;
  logic head_we;
  logic [BUCKET_W-1:0] head_waddr;
  logic [K_W-1:0] head_wdata;
  logic next_re;
  logic [K_W-1:0] next_rdata;
  logic list_re;
  logic [BUCKET_W-1:0] list_rdata;

  // Extract the kind and value of one word of a beat
  function automatic oob_kind_e word_kind(input logic [BEAT_W-1:0] beat,
                                          input logic [UNIT_W-1:0] index);
    return oob_kind_e'(beat[WORD_W*index+WORD_W-KIND_BITS+:KIND_BITS]);
  endfunction

  function automatic logic [LBA_W-1:0] word_value(input logic [BEAT_W-1:0] beat,
                                                  input logic [UNIT_W-1:0] index);
    return beat[WORD_W*index+:LBA_W];
  endfunction

  // Sweep the head table to empty after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_addr_r <= '0;
    end else if (!sweep_done_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == BUCKET_W'(BUCKETS - 1)) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  assign o_sweep_done = sweep_done_r;

  // Count beats and wait a short grace for beats behind the completion
  assign load_complete = done_seen_r && !done_fail_r && (beat_count_r == BEAT_CNT_W'(BEATS));
  assign load_failed = done_seen_r && !load_complete && (done_fail_r || (grace_r == '0));
  assign beat_we = (state_r == B_LOAD) && i_beat_valid && (beat_count_r != BEAT_CNT_W'(BEATS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
      done_seen_r  <= 1'b0;
      done_fail_r  <= 1'b0;
      grace_r      <= '0;
    end else if (i_start) begin
      beat_count_r <= '0;
      done_seen_r  <= 1'b0;
      done_fail_r  <= 1'b0;
      grace_r      <= GRACE_W'(GRACE);
    end else if (state_r == B_LOAD) begin
      if (beat_we) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
      if (i_done_valid) begin
        done_seen_r <= 1'b1;
        done_fail_r <= i_done_fail;
      end
      if (done_seen_r && (grace_r != '0)) begin
        grace_r <= grace_r - 1'b1;
      end
    end
  end

  // Read the beat that holds each word in turn
  assign link_issue = (state_r == B_LINK) && (link_k_r < (K_W + 1)'(LAST_K));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_k_r   <= '0;
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
    end else begin
      if (i_start) begin
        link_k_r <= '0;
      end else if (link_issue) begin
        link_k_r <= link_k_r + 1'b1;
      end
      l1_valid_r <= link_issue;
      l2_valid_r <= l1_valid_r && l1_linkable;
    end
  end

  always_ff @(posedge i_clk) begin
    l1_k_r <= link_k_r[K_W-1:0];
    l2_k_r <= l1_k_r;
    l2_bucket_r <= l1_bucket;
  end

  // Keep data and map entries and bucket them by segment
  assign l1_kind  = word_kind(beat_rdata, l1_k_r[UNIT_W-1:0]);
  assign l1_value = word_value(beat_rdata, l1_k_r[UNIT_W-1:0]);

  always_comb begin
    l1_linkable = 1'b0;
    l1_bucket   = l1_value[BUCKET_W-1:0];
    if (l1_kind == OOB_DATA) begin
      l1_linkable = int'(l1_value) < USER_LBAS;
      l1_bucket   = l1_value[SEG_SHIFT+:BUCKET_W];
    end else if (l1_kind == OOB_MAP) begin
      // A map page is checked once, at its first unit
      l1_linkable = (int'(l1_value) < SEGMENTS) && ((int'(l1_k_r) & (MAP_PAGE_UNITS - 1)) == 0);
    end
  end

  // Push the entry on its bucket. The head written last cycle is
  // not yet visible to this cycle's read, so it is forwarded.
  assign l2_old_head = (last_write_valid_r && (last_write_bucket_r == l2_bucket_r)) ?
      last_write_k_r : head_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_valid_r <= 1'b0;
      bucket_count_r     <= '0;
    end else begin
      last_write_valid_r <= l2_valid_r;
      if (i_start) begin
        bucket_count_r <= '0;
      end else if (l2_valid_r && (l2_old_head == NIL)) begin
        bucket_count_r <= bucket_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_write_bucket_r <= l2_bucket_r;
    last_write_k_r <= l2_k_r;
  end

  assign link_done = (state_r == B_LINK) && !link_issue && !l1_valid_r && !l2_valid_r;

  // Fetch each bucket's first entry and clear its head
  assign fetch_issue = (state_r == B_TRAV) && (fetch_index_r != bucket_count_r) &&
      ((int'(start_count) + int'(f1_valid_r) + int'(f2_valid_r)) < START_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_index_r <= '0;
      f1_valid_r    <= 1'b0;
      f2_valid_r    <= 1'b0;
    end else begin
      if (i_start) begin
        fetch_index_r <= '0;
      end else if (fetch_issue) begin
        fetch_index_r <= fetch_index_r + 1'b1;
      end
      f1_valid_r <= fetch_issue;
      f2_valid_r <= f1_valid_r;
    end
  end

  cfl_fifo #(
      .DEPTH(START_DEPTH),
      .WIDTH(K_W)
  ) u_start (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (f2_valid_r),
      .i_push_data(head_rdata),
      .i_pop      (start_pop),
      .o_head     (start_head),
      .o_empty    (start_empty),
      .o_full     (start_full),
      .o_count    (start_count)
  );

  // Chase links at one entry per cycle. The next link goes straight from
  // the link RAM to its read address, and a successor that finds no room
  // downstream is held.
  assign from_link = chase_pend_r && (next_rdata != NIL);
  assign succ_valid = from_link || held_valid_r || !start_empty;
  assign succ_k = from_link ? next_rdata : (held_valid_r ? held_k_r : start_head);
  assign chase_issue = (state_r == B_TRAV) && succ_valid &&
      ((int'(out_count) + int'(chase_pend_r)) < OUT_DEPTH);
  assign start_pop = chase_issue && !from_link && !held_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chase_pend_r <= 1'b0;
      held_valid_r <= 1'b0;
    end else begin
      chase_pend_r <= chase_issue;
      if (from_link && !chase_issue) begin
        held_valid_r <= 1'b1;
      end else if (chase_issue && held_valid_r) begin
        held_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (chase_issue) begin
      chase_k_r <= succ_k;
    end
    if (from_link && !chase_issue) begin
      held_k_r <= next_rdata;
    end
  end

  assign chase_kind  = word_kind(beat_rdata, chase_k_r[UNIT_W-1:0]);
  assign chase_value = word_value(beat_rdata, chase_k_r[UNIT_W-1:0]);

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(K_W + 1 + LBA_W)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (chase_pend_r),
      .i_push_data({chase_k_r, chase_kind == OOB_MAP, chase_value}),
      .i_pop      (out_pop),
      .o_head     (out_head),
      .o_empty    (out_empty),
      .o_full     (out_full),
      .o_count    (out_count)
  );

  assign o_entry_valid = !out_empty;
  assign o_entry_k = out_head[K_W+LBA_W:LBA_W+1];
  assign o_entry_map = out_head[LBA_W];
  assign o_entry_value = out_head[LBA_W-1:0];
  assign out_pop = o_entry_valid && i_entry_ready;

  assign trav_done = (state_r == B_TRAV) && (fetch_index_r == bucket_count_r) && !f1_valid_r &&
      !f2_valid_r && start_empty && !held_valid_r && !chase_pend_r && out_empty;

  // Count data checks still unanswered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (i_start) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(out_pop && !o_entry_map) - PENDING_W'(i_answer);
    end
  end

  // Record live units
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else if (i_start) begin
      live_r <= '0;
    end else if (i_live_valid) begin
      live_r[i_live_k[UNIT_W-1:0]][i_live_k[K_W-1:UNIT_W]] <= 1'b1;
    end
  end

  // Scan plane pages in offset order
  assign scan_issue = (state_r == B_SCAN) && !scan_j_r[PP_W] &&
      ((int'(page_count) + int'(s1_valid_r)) < PAGE_DEPTH);

  always_comb begin
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      scan_mask[unit] = live_r[unit][scan_j_r[PP_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_j_r   <= '0;
      s1_valid_r <= 1'b0;
    end else begin
      if (i_start) begin
        scan_j_r <= '0;
      end else if (scan_issue) begin
        scan_j_r <= scan_j_r + 1'b1;
      end
      s1_valid_r <= scan_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_issue) begin
      s1_j_r <= scan_j_r[PP_W-1:0];
      s1_mask_r <= scan_mask;
    end
  end

  always_comb begin
    page_push_data = '0;
    page_push_data[PAGE_FIELDS_W-1-:PP_W] = s1_j_r;
    page_push_data[UNITS_PER_PAGE*LBA_W+:UNITS_PER_PAGE] = s1_mask_r;
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      page_push_data[unit*LBA_W+:LBA_W] = beat_rdata[WORD_W*unit+:LBA_W];
    end
  end

  cfl_fifo #(
      .DEPTH(PAGE_DEPTH),
      .WIDTH(PAGE_FIELDS_W)
  ) u_page (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (s1_valid_r && (s1_mask_r != '0)),
      .i_push_data(page_push_data),
      .i_pop      (o_page_valid && i_page_ready),
      .o_head     (page_head),
      .o_empty    (page_empty),
      .o_full     (page_full),
      .o_count    (page_count)
  );

  assign o_page_valid = !page_empty;
  assign o_page_index = page_head[PAGE_FIELDS_W-1-:PP_W];
  assign o_page_mask  = page_head[UNITS_PER_PAGE*LBA_W+:UNITS_PER_PAGE];

  always_comb begin
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      o_page_lba[unit] = page_head[unit*LBA_W+:LBA_W];
    end
  end

  assign scan_done = (state_r == B_SCAN) && scan_j_r[PP_W] && !s1_valid_r && page_empty;

  // Step the bank state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      B_IDLE: begin
        if (i_start) begin
          state_nxt = B_LOAD;
        end
      end
      B_LOAD: begin
        if (load_complete) begin
          state_nxt = B_LINK;
        end else if (load_failed) begin
          state_nxt = B_FAILED;
        end
      end
      B_LINK: begin
        if (link_done) begin
          state_nxt = B_LINKED;
        end
      end
      B_LINKED: begin
        if (i_trav_turn) begin
          state_nxt = B_TRAV;
        end
      end
      B_TRAV: begin
        if (trav_done) begin
          state_nxt = B_DRAIN;
        end
      end
      B_DRAIN: begin
        if (i_scan_turn && (pending_r == '0)) begin
          state_nxt = B_SCAN;
        end
      end
      B_SCAN: begin
        if (scan_done) begin
          state_nxt = B_IDLE;
        end
      end
      default: begin
        if (failed_taken_r && trav_reported_r && i_scan_turn) begin
          state_nxt = B_IDLE;
        end
      end
    endcase
  end

  // Pass the turns of a failed group on without entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= B_IDLE;
      failed_taken_r  <= 1'b0;
      trav_reported_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        failed_taken_r  <= 1'b0;
        trav_reported_r <= 1'b0;
      end else if (state_r == B_FAILED) begin
        if (i_failed_taken) begin
          failed_taken_r <= 1'b1;
        end
        if (i_trav_turn) begin
          trav_reported_r <= 1'b1;
        end
      end
    end
  end

  assign o_failed = (state_r == B_FAILED) && !failed_taken_r;
  assign o_trav_done = trav_done || ((state_r == B_FAILED) && i_trav_turn && !trav_reported_r);
  assign o_scan_done = scan_done || ((state_r == B_FAILED) && (state_nxt == B_IDLE));
  assign o_idle = (state_r == B_IDLE);

  // Share the beat RAM read port by state
  always_comb begin
    beat_re = 1'b0;
    beat_raddr = '0;
    if (link_issue) begin
      beat_re = 1'b1;
      beat_raddr = link_k_r[K_W-1:UNIT_W];
    end else if (chase_issue) begin
      beat_re = 1'b1;
      beat_raddr = succ_k[K_W-1:UNIT_W];
    end else if (scan_issue) begin
      beat_re = 1'b1;
      beat_raddr = scan_j_r[PP_W-1:0];
    end
  end

  cfl_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(BEAT_W)
  ) u_beats (
      .i_clk  (i_clk),
      .i_re   (beat_re),
      .i_raddr(beat_raddr),
      .o_rdata(beat_rdata),
      .i_we   (beat_we),
      .i_waddr(beat_count_r[BEAT_IDX_W-1:0]),
      .i_wdata(i_beat_data)
  );

  // Drive the head table from the linker, the traversal and the sweep
  always_comb begin
    head_re = 1'b0;
    head_raddr = '0;
    head_we = 1'b0;
    head_waddr = '0;
    head_wdata = NIL;
    if (l1_valid_r && l1_linkable) begin
      head_re = 1'b1;
      head_raddr = l1_bucket;
    end else if (f1_valid_r) begin
      head_re = 1'b1;
      head_raddr = list_rdata;
    end
    if (!sweep_done_r) begin
      head_we = 1'b1;
      head_waddr = sweep_addr_r;
    end else if (l2_valid_r) begin
      head_we = 1'b1;
      head_waddr = l2_bucket_r;
      head_wdata = l2_k_r;
    end else if (f1_valid_r) begin
      head_we = 1'b1;
      head_waddr = list_rdata;
    end
  end

  cfl_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH(K_W)
  ) u_heads (
      .i_clk  (i_clk),
      .i_re   (head_re),
      .i_raddr(head_raddr),
      .o_rdata(head_rdata),
      .i_we   (head_we),
      .i_waddr(head_waddr),
      .i_wdata(head_wdata)
  );

  // Link each entry to the next one of its bucket
  assign next_re = chase_issue;

  cfl_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(K_W)
  ) u_links (
      .i_clk  (i_clk),
      .i_re   (next_re),
      .i_raddr(succ_k),
      .o_rdata(next_rdata),
      .i_we   (l2_valid_r),
      .i_waddr(l2_k_r),
      .i_wdata(l2_old_head)
  );

  // List buckets in order of first use
  assign list_re = fetch_issue;

  cfl_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH(BUCKET_W)
  ) u_buckets (
      .i_clk  (i_clk),
      .i_re   (list_re),
      .i_raddr(fetch_index_r[BUCKET_W-1:0]),
      .o_rdata(list_rdata),
      .i_we   (l2_valid_r && (l2_old_head == NIL)),
      .i_waddr(bucket_count_r[BUCKET_W-1:0]),
      .i_wdata(l2_bucket_r)
  );

`ifndef SYNTHESIS
  if ((SEG_ENTRIES != 2 ** SEG_SHIFT) || (SEGMENTS < 2)) begin : g_bad_geometry
    $error("cfl_gc_bank needs a power-of-two SEG_ENTRIES and at least two segments");
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start |-> (state_r == B_IDLE))
  else $error("cfl_gc_bank: load started on a busy bank");

  a_beats_only_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_beat_valid && (state_r == B_LOAD) && !done_seen_r |-> (beat_count_r != BEAT_CNT_W'(BEATS)))
  else $error("cfl_gc_bank: more than %0d summary beats", BEATS);

  a_last_on_final_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) beat_we |-> (i_beat_last == (beat_count_r == BEAT_CNT_W'(BEATS - 1))))
  else $error("cfl_gc_bank: summary last flag on beat %0d", beat_count_r);

  a_buckets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(bucket_count_r) <= BUCKETS)
  else $error("cfl_gc_bank: more buckets than the head table holds");

  a_no_link_read_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !((l1_valid_r && l1_linkable) && f1_valid_r))
  else $error("cfl_gc_bank: linker and traversal share the head table");

  a_chase_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) chase_pend_r |-> (int'(out_count) != OUT_DEPTH))
  else $error("cfl_gc_bank: traversal output overflow");

  a_answer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_answer |-> (pending_r != '0) || (out_pop && !o_entry_map))
  else $error("cfl_gc_bank: answer with no check pending");

  a_live_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_live_valid |-> (state_r == B_TRAV) || (state_r == B_DRAIN))
  else $error("cfl_gc_bank: live unit reported outside traversal");

  a_entry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_entry_valid && !i_entry_ready |=> o_entry_valid && $stable(
      out_head
  ))
  else $error("cfl_gc_bank: entry changed before it was taken");

  a_page_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_page_valid && !i_page_ready |=> o_page_valid && $stable(
      page_head
  ))
  else $error("cfl_gc_bank: page changed before it was taken");

  a_linked_entries_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) chase_pend_r |-> (chase_kind == OOB_DATA) || (chase_kind == OOB_MAP))
  else $error("cfl_gc_bank: traversal reached entry %0d that was never linked", chase_k_r);
`endif

endmodule
