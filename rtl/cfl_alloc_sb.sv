// Superblock pool, erase-ahead and counts
module cfl_alloc_sb
  import cfl_pkg::*;
#(
    parameter int STREAMS_USED = 4,
    parameter int RESERVE_W = 4,
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    parameter int USER_LBAS = 2 ** 27,
    parameter int SEGMENTS = 32768,
    parameter int MAP_PAGE_UNITS = 4,
    localparam int POOL_COUNT_W = $clog2(SUPERBLOCKS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [RESERVE_W-1:0] i_gc_reserve,
    input logic i_flash_live,

    // Status
    output logic                    o_sweep_done,
    output logic                    o_read_only,
    output logic [POOL_COUNT_W-1:0] o_free_count,
    output logic [POOL_COUNT_W-1:0] o_retired_count,

    // Superblocks for the streams
    input  logic [STREAMS_USED-1:0] i_open_req,
    output logic [STREAMS_USED-1:0] o_open_grant,
    output logic [        SB_W-1:0] o_open_sb,

    // Superblocks returned to the pool or retired
    input  logic        i_release_valid,
    output logic        o_release_ready,
    input  sb_release_t i_release,
    output logic        o_release_counted,

    // Closed superblocks with their erase counts
    input  logic                i_closed_valid,
    output logic                o_closed_ready,
    input  logic [    SB_W-1:0] i_closed_sb,
    output logic                o_sb_closed_valid,
    output logic [    SB_W-1:0] o_sb_closed_sb,
    output logic [ECOUNT_W-1:0] o_sb_closed_ecount,

    // Sweep for the count RAM
    output logic [$clog2(SUPERBLOCKS)-1:0] o_sweep_index,

    // Erases
    output logic        o_erase_valid,
    input  logic        i_erase_ready,
    output erase_req_t  o_erase,
    input  logic        i_erase_done_valid,
    input  erase_done_t i_erase_done,

    // Events
    output logic o_evt_erase,
    output logic o_evt_erase_fail,
    output logic o_evt_retired
);

  localparam int SB_AW = $clog2(SUPERBLOCKS);
  localparam int COUNT_W = SB_AW + 1;
  localparam int DIE_COUNT_W = DIE_W + 1;
  localparam int STAGES = 2;
  localparam int HOST_STREAM = 0;
  localparam int MAP_STREAM = STREAMS_USED - 1;

  // Read-only threshold, from the data units of one superblock
  localparam longint UNITS = longint'(PAGES) * DIES * PLANES * UNITS_PER_PAGE;
  localparam longint DATA_UNITS = UNITS - (UNITS + longint'(SUMMARY_WORDS) - 1) / longint'(SUMMARY_WORDS);
  localparam longint NEEDED_UNITS = longint'(USER_LBAS) + longint'(SEGMENTS) * MAP_PAGE_UNITS;
  localparam longint NEEDED_SB = (NEEDED_UNITS + DATA_UNITS - 1) / DATA_UNITS;
  localparam int READ_ONLY_BASE = int'(NEEDED_SB) + STREAMS_USED + 1;

  // Sweep
  logic sweep_r;
  logic [SB_AW-1:0] sweep_index_r;

  // Pool FIFO
  logic [SB_AW-1:0] pool_rd_r;
  logic [SB_AW-1:0] pool_wr_r;
  logic [COUNT_W-1:0] pool_count_r;
  logic pool_push;
  logic [SB_W-1:0] pool_push_sb;
  logic pool_fill;
  logic fill_pending_r;
  logic [SB_W-1:0] pool_rdata;
  logic [POOL_COUNT_W-1:0] free_count;

  // Released superblocks
  logic release_hold_r;
  logic release_retire_r;
  logic [SB_W-1:0] release_sb_r;
  logic release_apply;
  logic erase_retire;

  // Erase-ahead stages with the pool head in stage 0
  logic [STAGES-1:0] stage_valid_r;
  logic [SB_W-1:0] stage_sb_r[STAGES];
  logic [DIE_COUNT_W-1:0] stage_issued_r[STAGES];
  logic [DIE_COUNT_W-1:0] stage_done_r[STAGES];
  logic [STAGES-1:0] stage_fail_r;
  logic [STAGES-1:0] keep;
  logic [STAGES-1:0] hit;
  logic [STAGES-1:0] success;
  logic [STAGES-1:0] retire;
  logic [STAGES-1:0] stage_valid_nxt;
  logic [SB_W-1:0] stage_sb_nxt[STAGES];
  logic [DIE_COUNT_W-1:0] stage_issued_nxt[STAGES];
  logic [DIE_COUNT_W-1:0] stage_done_nxt[STAGES];
  logic [STAGES-1:0] stage_fail_nxt;
  logic [DIE_COUNT_W-1:0] issued_upd[STAGES];
  logic [DIE_COUNT_W-1:0] done_upd[STAGES];
  logic [STAGES-1:0] fail_upd;
  logic head_erased;
  logic host_may_open;
  logic pop;

  // Erase requests
  logic erase_valid_r;
  erase_req_t erase_r;
  logic issue_any;
  logic issue_slot;
  logic erase_load;

  // Erase counts
  logic ecount_read;
  logic [SB_W-1:0] ecount_read_sb;
  logic ecount_fetch_r;
  logic ecount_update_r;
  logic [SB_W-1:0] ecount_sb_r;
  logic [SB_W-1:0] ecount_write_sb_r;
  logic [ECOUNT_W-1:0] ecount_rdata;
  logic [ECOUNT_W-1:0] ecount_r;
  logic closed_hold_r;
  logic [SB_W-1:0] closed_sb_r;
  logic closed_read;
  logic closed_fetch_r;
  logic [SB_W-1:0] closed_fetch_sb_r;
  logic closed_valid_r;
  logic [SB_W-1:0] closed_out_sb_r;
  logic [ECOUNT_W-1:0] closed_ecount_r;

  // Status and events
  logic [POOL_COUNT_W-1:0] retired_r;
  logic read_only_r;
  logic [POOL_COUNT_W-1:0] free_count_r;
  logic evt_erase_r;
  logic evt_erase_fail_r;
  logic evt_retired_r;

  assign o_sweep_done = !sweep_r;
  assign o_sweep_index = sweep_index_r;

  // Fill the pool in the sweep, then take back released superblocks. A
  // release waits a cycle when an erase failure retires a superblock, so
  // that one superblock is retired at a time.
  assign o_release_ready = !sweep_r && !release_hold_r;
  assign erase_retire = |retire;
  assign release_apply = release_hold_r && !erase_retire;
  assign pool_push = sweep_r || (release_apply && !release_retire_r);
  always_comb begin
    pool_push_sb = release_sb_r;
    if (sweep_r) begin
      pool_push_sb = '0;
      pool_push_sb[SB_AW-1:0] = sweep_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_valid && o_release_ready) begin
      release_sb_r     <= i_release.sb;
      release_retire_r <= i_release.retire;
    end
  end
  assign pool_fill = !sweep_r && (pool_count_r != '0) &&
      ((int'(stage_valid_r[0]) + int'(stage_valid_r[1]) + int'(fill_pending_r)) < STAGES);

  cfl_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(SB_W)
  ) u_pool_ram (
      .i_clk  (i_clk),
      .i_re   (pool_fill),
      .i_raddr(pool_rd_r),
      .o_rdata(pool_rdata),
      .i_we   (pool_push),
      .i_waddr(pool_wr_r),
      .i_wdata(pool_push_sb)
  );

  assign free_count = POOL_COUNT_W'(int'(pool_count_r) + int'(stage_valid_r[0]) + int'(stage_valid_r[1]) +
      int'(fill_pending_r));

  // Grant the head to the map stream first, so that a writeback never waits
  // behind relocations, then to the GC and cold streams, then to the host
  // above the reserve
  assign head_erased = stage_valid_r[0] && (stage_done_r[0] == DIE_COUNT_W'(DIES)) &&
      !stage_fail_r[0];
  assign host_may_open = int'(free_count) > int'(i_gc_reserve);
  assign o_open_sb = stage_sb_r[0];

  always_comb begin
    o_open_grant = '0;
    if (head_erased && i_open_req[MAP_STREAM]) begin
      o_open_grant[MAP_STREAM] = 1'b1;
    end else begin
      for (int s = MAP_STREAM - 1; s > HOST_STREAM; s--) begin
        if (head_erased && i_open_req[s]) begin
          o_open_grant = '0;
          o_open_grant[s] = 1'b1;
        end
      end
      if (head_erased && host_may_open && i_open_req[HOST_STREAM] && (o_open_grant == '0)) begin
        o_open_grant[HOST_STREAM] = 1'b1;
      end
    end
  end

  assign pop = |o_open_grant;

  // Erase the stages one die at a time
  assign issue_any = (stage_valid_r[0] && (stage_issued_r[0] != DIE_COUNT_W'(DIES))) ||
      (stage_valid_r[1] && (stage_issued_r[1] != DIE_COUNT_W'(DIES)));
  assign issue_slot = !(stage_valid_r[0] && (stage_issued_r[0] != DIE_COUNT_W'(DIES)));
  assign erase_load = !sweep_r && i_flash_live && issue_any && (!erase_valid_r || i_erase_ready);
  assign o_erase_valid = erase_valid_r;
  assign o_erase = erase_r;

  always_ff @(posedge i_clk) begin
    if (erase_load) begin
      erase_r.sb  <= stage_sb_r[issue_slot];
      erase_r.die <= DIE_W'(stage_issued_r[issue_slot]);
    end
  end

  // Apply erase results and issue counts
  always_comb begin
    for (int i = 0; i < STAGES; i++) begin
      hit[i] = i_erase_done_valid && stage_valid_r[i] && (stage_sb_r[i] == i_erase_done.sb) &&
          (stage_done_r[i] != stage_issued_r[i]);
      issued_upd[i] = stage_issued_r[i] + DIE_COUNT_W'(erase_load && (issue_slot == 1'(i)));
      done_upd[i] = stage_done_r[i] + DIE_COUNT_W'(hit[i]);
      fail_upd[i] = stage_fail_r[i] || (hit[i] && i_erase_done.fail);
      success[i] = hit[i] && (done_upd[i] == DIE_COUNT_W'(DIES)) && !fail_upd[i];
      retire[i] = hit[i] && (done_upd[i] == DIE_COUNT_W'(DIES)) && fail_upd[i];
    end
    keep[0] = stage_valid_r[0] && !pop && !retire[0];
    keep[1] = stage_valid_r[1] && !retire[1];
  end

  // Close gaps so that stage 0 stays the oldest, then add the fill
  always_comb begin
    stage_valid_nxt = '0;
    stage_fail_nxt  = '0;
    for (int i = 0; i < STAGES; i++) begin
      stage_sb_nxt[i] = stage_sb_r[i];
      stage_issued_nxt[i] = issued_upd[i];
      stage_done_nxt[i] = done_upd[i];
    end
    if (keep[0]) begin
      stage_valid_nxt[0] = 1'b1;
      stage_fail_nxt[0]  = fail_upd[0];
      if (keep[1]) begin
        stage_valid_nxt[1] = 1'b1;
        stage_fail_nxt[1]  = fail_upd[1];
      end
    end else if (keep[1]) begin
      stage_valid_nxt[0]  = 1'b1;
      stage_sb_nxt[0]     = stage_sb_r[1];
      stage_issued_nxt[0] = issued_upd[1];
      stage_done_nxt[0]   = done_upd[1];
      stage_fail_nxt[0]   = fail_upd[1];
    end
    if (fill_pending_r) begin
      if (!stage_valid_nxt[0]) begin
        stage_valid_nxt[0]  = 1'b1;
        stage_sb_nxt[0]     = pool_rdata;
        stage_issued_nxt[0] = '0;
        stage_done_nxt[0]   = '0;
        stage_fail_nxt[0]   = 1'b0;
      end else begin
        stage_valid_nxt[1]  = 1'b1;
        stage_sb_nxt[1]     = pool_rdata;
        stage_issued_nxt[1] = '0;
        stage_done_nxt[1]   = '0;
        stage_fail_nxt[1]   = 1'b0;
      end
    end
  end

  // Raise the erase count of a superblock erased without failure, and read
  // it for a closed superblock when the port is free. Two erases can end in
  // consecutive cycles, so the superblock travels with its count.
  assign ecount_read = |success;
  assign ecount_read_sb = success[0] ? stage_sb_r[0] : stage_sb_r[1];
  assign closed_read = closed_hold_r && !ecount_read;
  assign o_closed_ready = !closed_hold_r;

  cfl_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(ECOUNT_W)
  ) u_ecount_ram (
      .i_clk  (i_clk),
      .i_re   (ecount_read || closed_read),
      .i_raddr(ecount_read ? ecount_read_sb[SB_AW-1:0] : closed_sb_r[SB_AW-1:0]),
      .o_rdata(ecount_rdata),
      .i_we   (sweep_r || ecount_update_r),
      .i_waddr(sweep_r ? sweep_index_r : ecount_write_sb_r[SB_AW-1:0]),
      .i_wdata(sweep_r ? '0 : ecount_r + 1'b1)
  );

  always_ff @(posedge i_clk) begin
    if (ecount_read) begin
      ecount_sb_r <= ecount_read_sb;
    end
    if (ecount_fetch_r) begin
      ecount_r          <= ecount_rdata;
      ecount_write_sb_r <= ecount_sb_r;
    end
    if (i_closed_valid && o_closed_ready) begin
      closed_sb_r <= i_closed_sb;
    end
    if (closed_read) begin
      closed_fetch_sb_r <= closed_sb_r;
    end
    if (closed_fetch_r) begin
      closed_out_sb_r <= closed_fetch_sb_r;
      closed_ecount_r <= ecount_rdata;
    end
  end

  assign o_sb_closed_valid  = closed_valid_r;
  assign o_sb_closed_sb     = closed_out_sb_r;
  assign o_sb_closed_ecount = closed_ecount_r;

  // Status outputs
  assign o_free_count       = free_count_r;
  assign o_retired_count    = retired_r;
  assign o_read_only        = read_only_r;
  assign o_evt_erase        = evt_erase_r;
  assign o_evt_erase_fail   = evt_erase_fail_r;
  assign o_evt_retired      = evt_retired_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r          <= 1'b1;
      sweep_index_r    <= '0;
      pool_rd_r        <= '0;
      pool_wr_r        <= '0;
      pool_count_r     <= '0;
      fill_pending_r   <= 1'b0;
      stage_valid_r    <= '0;
      stage_fail_r     <= '0;
      erase_valid_r    <= 1'b0;
      ecount_fetch_r   <= 1'b0;
      ecount_update_r  <= 1'b0;
      closed_hold_r    <= 1'b0;
      closed_fetch_r   <= 1'b0;
      closed_valid_r   <= 1'b0;
      release_hold_r   <= 1'b0;
      retired_r        <= '0;
      read_only_r      <= 1'b0;
      free_count_r     <= '0;
      evt_erase_r      <= 1'b0;
      evt_erase_fail_r <= 1'b0;
      evt_retired_r    <= 1'b0;
      for (int i = 0; i < STAGES; i++) begin
        stage_sb_r[i]     <= '0;
        stage_issued_r[i] <= '0;
        stage_done_r[i]   <= '0;
      end
    end else begin
      // Sweep
      if (sweep_r) begin
        sweep_index_r <= sweep_index_r + 1'b1;
        if (int'(sweep_index_r) == SUPERBLOCKS - 1) begin
          sweep_r <= 1'b0;
        end
      end

      // Pool
      if (pool_push) begin
        pool_wr_r <= (int'(pool_wr_r) == SUPERBLOCKS - 1) ? '0 : pool_wr_r + 1'b1;
      end
      if (pool_fill) begin
        pool_rd_r <= (int'(pool_rd_r) == SUPERBLOCKS - 1) ? '0 : pool_rd_r + 1'b1;
      end
      pool_count_r   <= pool_count_r + COUNT_W'(pool_push) - COUNT_W'(pool_fill);
      fill_pending_r <= pool_fill;

      // Stages
      stage_valid_r  <= stage_valid_nxt;
      stage_fail_r   <= stage_fail_nxt;
      for (int i = 0; i < STAGES; i++) begin
        stage_sb_r[i]     <= stage_sb_nxt[i];
        stage_issued_r[i] <= stage_issued_nxt[i];
        stage_done_r[i]   <= stage_done_nxt[i];
      end
      if (erase_load) begin
        erase_valid_r <= 1'b1;
      end else if (i_erase_ready) begin
        erase_valid_r <= 1'b0;
      end
      ecount_fetch_r  <= ecount_read;
      ecount_update_r <= ecount_fetch_r;

      // Closed superblocks and releases
      if (i_closed_valid && o_closed_ready) begin
        closed_hold_r <= 1'b1;
      end else if (closed_read) begin
        closed_hold_r <= 1'b0;
      end
      closed_fetch_r <= closed_read;
      closed_valid_r <= closed_fetch_r;
      if (i_release_valid && o_release_ready) begin
        release_hold_r <= 1'b1;
      end else if (release_apply) begin
        release_hold_r <= 1'b0;
      end

      // Status and events
      retired_r <= retired_r + POOL_COUNT_W'(erase_retire || (release_apply && release_retire_r));
      read_only_r <= (SUPERBLOCKS - int'(retired_r)) < (READ_ONLY_BASE + int'(i_gc_reserve));
      free_count_r <= free_count;
      evt_erase_r <= |success;
      evt_erase_fail_r <= i_erase_done_valid && i_erase_done.fail;
      evt_retired_r <= erase_retire || (release_apply && release_retire_r);
    end
  end

  // Report a release once the free count shows it. The pool applies a
  // release that it holds before it is ready for the next one, and its free
  // count follows a cycle after that.
  logic release_pending_r;
  logic release_counted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_pending_r <= 1'b0;
      release_counted_r <= 1'b0;
    end else begin
      release_counted_r <= release_pending_r && o_release_ready;
      if (i_release_valid && o_release_ready) begin
        release_pending_r <= 1'b1;
      end else if (o_release_ready) begin
        release_pending_r <= 1'b0;
      end
    end
  end

  assign o_release_counted = release_counted_r;

`ifndef SYNTHESIS
  logic [STAGES-1:0][MAX_DIES-1:0] die_done_r;

  // Track erase results per die, following the stages as they move
  always_ff @(posedge i_clk) begin
    logic [STAGES-1:0][MAX_DIES-1:0] updated;
    if (!i_rst_n) begin
      die_done_r <= '0;
    end else begin
      updated = die_done_r;
      for (int i = 0; i < STAGES; i++) begin
        if (hit[i]) begin
          updated[i][i_erase_done.die] = 1'b1;
        end
      end
      die_done_r <= '0;
      if (keep[0]) begin
        die_done_r[0] <= updated[0];
        if (keep[1]) begin
          die_done_r[1] <= updated[1];
        end
      end else if (keep[1]) begin
        die_done_r[0] <= updated[1];
      end
    end
  end

  a_erase_die_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_erase_done_valid |-> int'(i_erase_done.die) < DIES &&
      !(hit[0] && die_done_r[0][i_erase_done.die]) && !(hit[1] && die_done_r[1][i_erase_done.die]))
  else
    $error(
        "cfl_alloc_sb: second erase done for die %0d of superblock %0d",
        i_erase_done.die,
        i_erase_done.sb
    );

  // Read-only rule, with every open stream counted
  logic read_only_rule_r;

  always_ff @(posedge i_clk) begin
    longint usable_units;
    longint needed_units;
    usable_units = (longint'(SUPERBLOCKS) - longint'(retired_r)) * DATA_UNITS;
    needed_units = longint'(USER_LBAS) + longint'(SEGMENTS) * longint'(MAP_PAGE_UNITS) +
        (longint'(i_gc_reserve) + longint'(STREAMS_USED) + 1) * DATA_UNITS;
    if (!i_rst_n) begin
      read_only_rule_r <= 1'b0;
    end else begin
      read_only_rule_r <= usable_units < needed_units;
    end
  end

  a_read_only_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) read_only_r == read_only_rule_r)
  else $error("cfl_alloc_sb: read-only mode disagrees with the usable capacity");

  // Parameters
  a_read_only_reachable :
  assert property (@(posedge i_clk) READ_ONLY_BASE <= SUPERBLOCKS)
  else $error("cfl_alloc_sb: geometry is read-only from reset");

  // Pool
  a_pool_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(pool_count_r) <= SUPERBLOCKS)
  else $error("cfl_alloc_sb: pool overflow");

  a_pool_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) pool_fill |-> pool_count_r != '0)
  else $error("cfl_alloc_sb: pool read while empty");

  a_grant_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      o_open_grant
  ))
  else $error("cfl_alloc_sb: two streams granted one superblock");

  a_grant_erased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) pop |-> head_erased)
  else $error("cfl_alloc_sb: unerased superblock granted");

  a_host_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_open_grant[HOST_STREAM] |-> int'(free_count) > int'(i_gc_reserve))
  else $error("cfl_alloc_sb: host stream took a reserve superblock");

  // Erases
  a_erase_done_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_erase_done_valid |-> |hit)
  else $error("cfl_alloc_sb: erase done for superblock %0d not being erased", i_erase_done.sb);

  a_erase_after_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_erase_valid |-> i_flash_live)
  else $error("cfl_alloc_sb: erase before the flash side was seen idle");

  a_erase_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_erase_valid && !i_erase_ready |=> o_erase_valid && $stable(
      o_erase
  ))
  else $error("cfl_alloc_sb: erase request changed before it was taken");

  a_ecount_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) ecount_update_r |-> !(&ecount_r))
  else $error("cfl_alloc_sb: erase count of superblock %0d wraps", ecount_write_sb_r);

  a_release_superblock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_valid |-> int'(i_release.sb) < SUPERBLOCKS)
  else $error("cfl_alloc_sb: release of superblock %0d past the pool", i_release.sb);

`endif

endmodule
