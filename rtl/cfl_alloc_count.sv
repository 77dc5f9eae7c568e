// Valid and map page counts, and count queries
module cfl_alloc_count
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    parameter int MAP_PAGE_UNITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // RAM sweep after reset
    input logic                           i_sweep,
    input logic [$clog2(SUPERBLOCKS)-1:0] i_sweep_index,

    // Changes
    input  logic               i_vdelta_valid,
    output logic               o_vdelta_ready,
    input  vdelta_t            i_vdelta,
    input  logic               i_clear_valid,
    input  logic    [SB_W-1:0] i_clear_sb,

    // Count after each change
    output logic                o_vcount_valid,
    output logic [    SB_W-1:0] o_vcount_sb,
    output logic [VCOUNT_W-1:0] o_vcount,

    // Count queries
    input  logic                i_vquery_valid,
    output logic                o_vquery_ready,
    input  logic [    SB_W-1:0] i_vquery_sb,
    output logic                o_vanswer_valid,
    output logic [    SB_W-1:0] o_vanswer_sb,
    output logic [VCOUNT_W-1:0] o_vanswer_count,

    // Superblocks released to the pool
    input logic            i_release_take,
    input logic [SB_W-1:0] i_release_sb,
    input logic            i_release_retire
);

  localparam int SB_AW = $clog2(SUPERBLOCKS);
  localparam int CLEAR_DEPTH = 2;
  localparam int CLEAR_PTR_W = $clog2(CLEAR_DEPTH) + 1;
  localparam longint UNITS = longint'(PAGES) * DIES * PLANES * UNITS_PER_PAGE;
  localparam longint DATA_UNITS = UNITS - (UNITS + longint'(SUMMARY_WORDS) - 1) / longint'(SUMMARY_WORDS);
  localparam logic [VCOUNT_W-1:0] VCOUNT_LIMIT = VCOUNT_W'(DATA_UNITS);
  localparam int MPAGE_W = $clog2(DATA_UNITS / longint'(MAP_PAGE_UNITS) + 1);

  // Both counts of one superblock, in one RAM word
  typedef struct packed {
    logic [MPAGE_W-1:0]  map_pages;
    logic [VCOUNT_W-1:0] valid;
  } count_word_t;

  // One read-modify-write a cycle
  typedef enum logic [1:0] {
    CHANGE_DEC   = 2'd0,
    CHANGE_INC   = 2'd1,
    CHANGE_ZERO  = 2'd2,
    CHANGE_QUERY = 2'd3
  } change_e;

  // Taking changes
  logic dec_pending_r;
  logic inc_pending_r;
  logic other_pending_r;
  change_e other_op_r;
  logic [SB_W-1:0] dec_sb_r;
  logic [SB_W-1:0] inc_sb_r;
  logic [SB_W-1:0] other_sb_r;
  logic [AMOUNT_W-1:0] amount_r;
  logic map_r;
  logic [SB_W-1:0] clear_sb_r[CLEAR_DEPTH];
  logic [CLEAR_PTR_W-1:0] clear_wr_r;
  logic [CLEAR_PTR_W-1:0] clear_rd_r;
  logic clear_waiting;
  logic take_slot;
  logic clear_take;
  logic query_take;
  logic vdelta_take;

  // Pipeline
  logic change_valid;
  change_e change_op;
  logic [SB_W-1:0] change_sb;
  logic fetch_valid_r;
  change_e fetch_op_r;
  logic [SB_W-1:0] fetch_sb_r;
  logic [AMOUNT_W-1:0] fetch_amount_r;
  logic fetch_map_r;
  logic update_valid_r;
  change_e update_op_r;
  logic [SB_W-1:0] update_sb_r;
  logic [AMOUNT_W-1:0] update_amount_r;
  logic update_map_r;
  count_word_t update_read_r;
  count_word_t count_rdata;
  count_word_t count_base;
  count_word_t count_value;
  logic last_valid_r;
  logic update_from_last_r;
  logic update_from_older_r;
  logic [SB_W-1:0] last_sb_r;
  count_word_t last_value_r;
  logic older_valid_r;
  logic [SB_W-1:0] older_sb_r;
  count_word_t older_value_r;

  // Reports
  logic last_query_r;
  logic report_valid_r;
  logic report_query_r;
  logic [SB_W-1:0] report_sb_r;
  logic [VCOUNT_W-1:0] report_count_r;

  // Take one change, clear or query a cycle. A cleared count has no ready,
  // so it waits in a short queue and goes first. A query waits for a clear
  // that arrives in its cycle, so that the clear counts as taken before it.
  // At most one change is pending when another is taken, and it is applied
  // in that cycle.
  assign clear_waiting  = clear_rd_r != clear_wr_r;
  assign take_slot      = !i_sweep && !(dec_pending_r && inc_pending_r);
  assign clear_take     = take_slot && clear_waiting;
  assign o_vquery_ready = take_slot && !clear_waiting && !i_clear_valid;
  assign query_take     = i_vquery_valid && o_vquery_ready;
  assign o_vdelta_ready = take_slot && !clear_waiting && !i_vquery_valid;
  assign vdelta_take    = i_vdelta_valid && o_vdelta_ready;

  // Apply the decrement, then the increment, then a clear or query
  assign change_valid   = dec_pending_r || inc_pending_r || other_pending_r;
  always_comb begin
    change_op = other_op_r;
    change_sb = other_sb_r;
    if (dec_pending_r) begin
      change_op = CHANGE_DEC;
      change_sb = dec_sb_r;
    end else if (inc_pending_r) begin
      change_op = CHANGE_INC;
      change_sb = inc_sb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear_valid) begin
      clear_sb_r[clear_wr_r[CLEAR_PTR_W-2:0]] <= i_clear_sb;
    end
    if (clear_take) begin
      other_op_r <= CHANGE_ZERO;
      other_sb_r <= clear_sb_r[clear_rd_r[CLEAR_PTR_W-2:0]];
    end else if (query_take) begin
      other_op_r <= CHANGE_QUERY;
      other_sb_r <= i_vquery_sb;
    end
    if (vdelta_take) begin
      dec_sb_r <= i_vdelta.dec_sb;
      inc_sb_r <= i_vdelta.inc_sb;
      amount_r <= i_vdelta.amount;
      map_r    <= i_vdelta.map_page;
    end
    if (change_valid) begin
      fetch_op_r     <= change_op;
      fetch_sb_r     <= change_sb;
      fetch_amount_r <= amount_r;
      fetch_map_r    <= map_r;
    end
    if (fetch_valid_r) begin
      update_op_r         <= fetch_op_r;
      update_sb_r         <= fetch_sb_r;
      update_amount_r     <= fetch_amount_r;
      update_map_r        <= fetch_map_r;
      update_read_r       <= count_rdata;
      // Decide the forwarding a cycle early, which keeps the compare off the add
      update_from_last_r  <= update_valid_r && (update_sb_r == fetch_sb_r);
      update_from_older_r <= last_valid_r && (last_sb_r == fetch_sb_r);
    end
  end

  // The read data is registered before the add, so the two writes that
  // follow a read are forwarded
  cfl_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(count_word_t))
  ) u_count_ram (
      .i_clk  (i_clk),
      .i_re   (change_valid),
      .i_raddr(change_sb[SB_AW-1:0]),
      .o_rdata(count_rdata),
      .i_we   (i_sweep || (update_valid_r && (update_op_r != CHANGE_QUERY))),
      .i_waddr(i_sweep ? i_sweep_index : update_sb_r[SB_AW-1:0]),
      .i_wdata(i_sweep ? '0 : count_value)
  );

  always_comb begin
    count_base = update_read_r;
    if (update_from_older_r) begin
      count_base = older_value_r;
    end
    if (update_from_last_r) begin
      count_base = last_value_r;
    end
  end

  // A map page change moves one page and ignores the amount
  always_comb begin
    count_value = count_base;
    case (update_op_r)
      CHANGE_DEC: begin
        if (update_map_r) begin
          count_value.map_pages = count_base.map_pages - 1'b1;
        end else begin
          count_value.valid = count_base.valid - VCOUNT_W'(update_amount_r);
        end
      end
      CHANGE_INC: begin
        if (update_map_r) begin
          count_value.map_pages = count_base.map_pages + 1'b1;
        end else begin
          count_value.valid = count_base.valid + VCOUNT_W'(update_amount_r);
        end
      end
      CHANGE_ZERO: count_value = '0;
      default: count_value = count_base;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (update_valid_r) begin
      last_sb_r    <= update_sb_r;
      last_value_r <= count_value;
      last_query_r <= update_op_r == CHANGE_QUERY;
    end
    if (last_valid_r) begin
      report_query_r <= last_query_r;
      report_sb_r <= last_sb_r;
      report_count_r <= last_value_r.valid +
          VCOUNT_W'(int'(last_value_r.map_pages) * MAP_PAGE_UNITS);
    end
    older_sb_r    <= last_sb_r;
    older_value_r <= last_value_r;
  end

  // Report V, the valid count plus the units of the map pages, for changes
  // and queries alike and in pipeline order
  assign o_vcount_valid  = report_valid_r && !report_query_r;
  assign o_vcount_sb     = report_sb_r;
  assign o_vcount        = report_count_r;
  assign o_vanswer_valid = report_valid_r && report_query_r;
  assign o_vanswer_sb    = report_sb_r;
  assign o_vanswer_count = report_count_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_pending_r   <= 1'b0;
      inc_pending_r   <= 1'b0;
      other_pending_r <= 1'b0;
      clear_wr_r      <= '0;
      clear_rd_r      <= '0;
      fetch_valid_r   <= 1'b0;
      update_valid_r  <= 1'b0;
      last_valid_r    <= 1'b0;
      older_valid_r   <= 1'b0;
      report_valid_r  <= 1'b0;
    end else begin
      clear_wr_r <= clear_wr_r + CLEAR_PTR_W'(i_clear_valid);
      clear_rd_r <= clear_rd_r + CLEAR_PTR_W'(clear_take);
      if (vdelta_take) begin
        dec_pending_r   <= i_vdelta.dec_valid;
        inc_pending_r   <= i_vdelta.inc_valid;
        other_pending_r <= 1'b0;
      end else if (clear_take || query_take) begin
        dec_pending_r   <= 1'b0;
        inc_pending_r   <= 1'b0;
        other_pending_r <= 1'b1;
      end else if (dec_pending_r) begin
        dec_pending_r <= 1'b0;
      end else if (inc_pending_r) begin
        inc_pending_r <= 1'b0;
      end else begin
        other_pending_r <= 1'b0;
      end
      fetch_valid_r  <= change_valid;
      update_valid_r <= fetch_valid_r;
      last_valid_r   <= update_valid_r;
      older_valid_r  <= last_valid_r;
      report_valid_r <= last_valid_r;
    end
  end

`ifndef SYNTHESIS
  localparam int EXPECT_DEPTH = 8;
  localparam int EXPECT_PTR_W = $clog2(EXPECT_DEPTH) + 1;

  int shadow_valid_r[SUPERBLOCKS];
  int shadow_map_r[SUPERBLOCKS];
  int expect_count_r[EXPECT_DEPTH];
  logic [SB_W-1:0] expect_sb_r[EXPECT_DEPTH];
  logic [EXPECT_PTR_W-1:0] expect_wr_r;
  logic [EXPECT_PTR_W-1:0] expect_rd_r;
  logic [EXPECT_PTR_W-1:0] expect_count;
  logic [CLEAR_PTR_W-1:0] clear_count;

  assign clear_count = clear_wr_r - clear_rd_r;

  function automatic int shadow_v(input logic [SB_AW-1:0] sb);
    shadow_v = shadow_valid_r[sb] + MAP_PAGE_UNITS * shadow_map_r[sb];
  endfunction
  assign expect_count = expect_wr_r - expect_rd_r;

  // Follow every count as changes are taken, and note what each query must
  // answer when it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SUPERBLOCKS; i++) begin
        shadow_valid_r[i] <= 0;
        shadow_map_r[i]   <= 0;
      end
      expect_wr_r <= '0;
      expect_rd_r <= '0;
    end else begin
      for (int i = 0; i < SUPERBLOCKS; i++) begin
        int valid;
        int pages;
        int step;
        valid = shadow_valid_r[i];
        pages = shadow_map_r[i];
        step  = i_vdelta.map_page ? 0 : int'(i_vdelta.amount);
        if (vdelta_take && i_vdelta.dec_valid && (int'(i_vdelta.dec_sb) == i)) begin
          valid = valid - step;
          pages = pages - int'(i_vdelta.map_page);
        end
        if (vdelta_take && i_vdelta.inc_valid && (int'(i_vdelta.inc_sb) == i)) begin
          valid = valid + step;
          pages = pages + int'(i_vdelta.map_page);
        end
        if (i_clear_valid && (int'(i_clear_sb) == i)) begin
          valid = 0;
          pages = 0;
        end
        shadow_valid_r[i] <= valid;
        shadow_map_r[i]   <= pages;
      end
      if (query_take) begin
        expect_sb_r[expect_wr_r[EXPECT_PTR_W-2:0]] <= i_vquery_sb;
        expect_count_r[expect_wr_r[EXPECT_PTR_W-2:0]] <= shadow_v(i_vquery_sb[SB_AW-1:0]);
        expect_wr_r <= expect_wr_r + 1'b1;
      end
      if (o_vanswer_valid) begin
        expect_rd_r <= expect_rd_r + 1'b1;
      end
    end
  end

  // Queries
  // The early forwarding decision matches the superblocks in the pipeline
  a_forward_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) update_valid_r |-> (update_from_last_r == (last_valid_r && (last_sb_r == update_sb_r))) &&
      (update_from_older_r == (older_valid_r && (older_sb_r == update_sb_r))))
  else $error("cfl_alloc_count: forwarding decided for the wrong superblock");

  a_answer_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_vanswer_valid |-> expect_count != '0 &&
      o_vanswer_sb == expect_sb_r[expect_rd_r[EXPECT_PTR_W-2:0]] &&
      int'(o_vanswer_count) == expect_count_r[expect_rd_r[EXPECT_PTR_W-2:0]])
  else
    $error(
        "cfl_alloc_count: query of superblock %0d answered %0d, not the count after the changes taken before it",
        o_vanswer_sb,
        o_vanswer_count
    );

  a_expect_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(expect_count) <= EXPECT_DEPTH)
  else $error("cfl_alloc_count: too many queries in flight");

  a_query_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_vquery_valid && !o_vquery_ready |=> i_vquery_valid && $stable(
      i_vquery_sb
  ))
  else $error("cfl_alloc_count: query changed before it was taken");

  a_query_superblock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_vquery_valid |-> int'(i_vquery_sb) < SUPERBLOCKS)
  else $error("cfl_alloc_count: query of superblock %0d past the pool", i_vquery_sb);

  // Changes
  a_count_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) update_valid_r && update_op_r == CHANGE_DEC |->
      (update_map_r ?
       (count_base.map_pages != '0) : (count_base.valid >= VCOUNT_W'(update_amount_r))))
  else $error("cfl_alloc_count: a count of superblock %0d underflows", update_sb_r);

  a_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) update_valid_r && update_op_r == CHANGE_INC |-> int'(count_value.valid) +
      int'(count_value.map_pages) * MAP_PAGE_UNITS <= int'(VCOUNT_LIMIT) &&
      count_value.valid >= count_base.valid && count_value.map_pages >= count_base.map_pages)
  else $error("cfl_alloc_count: a count of superblock %0d overflows", update_sb_r);

  a_map_page_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) vdelta_take && i_vdelta.map_page |-> i_vdelta.amount == AMOUNT_W'(1))
  else $error("cfl_alloc_count: map page change of amount %0d", i_vdelta.amount);

  a_clear_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(clear_count) <= CLEAR_DEPTH)
  else $error("cfl_alloc_count: queue of cleared counts overflows");

  a_one_pending_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) vdelta_take || clear_take ||
      query_take |-> int'(dec_pending_r) + int'(inc_pending_r) + int'(other_pending_r) <= 1)
  else $error("cfl_alloc_count: change taken over two pending");

  a_vdelta_superblocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) vdelta_take |-> (!i_vdelta.dec_valid || int'(i_vdelta.dec_sb) < SUPERBLOCKS) &&
      (!i_vdelta.inc_valid || int'(i_vdelta.inc_sb) < SUPERBLOCKS))
  else $error("cfl_alloc_count: valid-count change names a superblock past the pool");

  // A superblock released for erase holds no valid unit. A retired one may
  // keep units, such as those that its walk could not read.
  a_release_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_take && !i_release_retire |-> shadow_v(
      i_release_sb[SB_AW-1:0]
  ) == 0)
  else
    $error(
        "cfl_alloc_count: superblock %0d released with %0d valid units and %0d map pages",
        i_release_sb,
        shadow_valid_r[i_release_sb[SB_AW-1:0]],
        shadow_map_r[i_release_sb[SB_AW-1:0]]
    );
`endif

endmodule
