// GC victim choice
module cfl_gc_select
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int PAGES = 1152,
    parameter int SUPERBLOCKS = 1024,
    localparam int POOL_COUNT_W = $clog2(SUPERBLOCKS + 1),
    localparam int RETIRE_END_W = $clog2(PAGES * DIES * PLANES * UNITS_PER_PAGE + 1),
    localparam int POOL_W = SB_W + 1,
    localparam int OFFSET_W = PPA_W - SB_W,
    localparam int VICTIM_KINDS = 3,
    localparam int KIND_W = $clog2(VICTIM_KINDS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    // Victim choice reads the GC thresholds and wear-leveling limits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_sweep_done,

    // Superblock state from the allocator
    input logic                                  i_vcount_valid,
    input logic [        SB_W-1:0]               i_vcount_sb,
    input logic [    VCOUNT_W-1:0]               i_vcount,
    input logic                                  i_sb_closed_valid,
    input logic [        SB_W-1:0]               i_sb_closed_sb,
    input logic [    ECOUNT_W-1:0]               i_sb_closed_ecount,
    input logic                                  i_sb_retire_valid,
    input logic [        SB_W-1:0]               i_sb_retire_sb,
    input logic [RETIRE_END_W-1:0]               i_sb_retire_end,
    input logic [RETIRE_FAILS-1:0]               i_sb_retire_fail_valid,
    input logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] i_sb_retire_fail_group,
    input logic [POOL_COUNT_W-1:0]               i_free_count,

    // Pacing, with the liveness checks that a wear-leveling move counts
    input  logic [CREDIT_ADD_W-1:0] i_credit_add,
    input  logic [CREDIT_SUB_W-1:0] i_credit_sub,
    input  logic                    i_check_taken,
    output logic                    o_gc_hold_host,
    output logic                    o_gc_active,

    // Victim to the engine
    output logic                                  o_victim_valid,
    input  logic                                  i_victim_ready,
    output logic [        SB_W-1:0]               o_victim_sb,
    output logic [      KIND_W-1:0]               o_victim_kind,
    output logic [    OFFSET_W-1:0]               o_victim_end,
    output logic [RETIRE_FAILS-1:0]               o_retire_fail_valid,
    output logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] o_retire_fail_group,
    input  logic                                  i_victim_done,
    input  logic                                  i_engine_busy,
    input  logic                                  i_release_taken,
    input  logic                                  i_release_counted,
    output logic                                  o_evt_victim
);

  localparam int SB_AW = $clog2(SUPERBLOCKS);
  localparam int PAIR_W = SB_AW - 1;
  localparam int BANKS = 2;
  localparam int PAIRS = SUPERBLOCKS / BANKS;
  localparam int GREEDY_W = $bits(i_cfg.wl_interval);
  localparam int WALK_PUSHES = 2;

  // Superblock size in units, and the data units that exclude summaries
  localparam int UNITS = PAGES * DIES * PLANES * UNITS_PER_PAGE;
  localparam int SUMMARY_UNITS = (UNITS + SUMMARY_WORDS - 1) / SUMMARY_WORDS;
  localparam int DATA_UNITS = UNITS - SUMMARY_UNITS;
  localparam logic [VCOUNT_W-1:0] DATA_UNITS_COUNT = VCOUNT_W'(DATA_UNITS);
  localparam logic [OFFSET_W-1:0] UNITS_END = OFFSET_W'(UNITS);

  // Widen the pool count and the retire end to the internal widths
  logic [  POOL_W-1:0] free_count;
  logic [OFFSET_W-1:0] retire_end;
  always_comb begin
    free_count = '0;
    free_count[POOL_COUNT_W-1:0] = i_free_count;
    retire_end = '0;
    retire_end[RETIRE_END_W-1:0] = i_sb_retire_end;
  end

  // Tree keys carry a leading one for superblocks that are not CLOSED
  localparam int COUNT_KEY_W = VCOUNT_W + 1;
  localparam int WEAR_KEY_W = ECOUNT_W + 1;

  // Victim kinds
  localparam logic [KIND_W-1:0] KIND_GREEDY = KIND_W'(0);
  localparam logic [KIND_W-1:0] KIND_WEAR = KIND_W'(1);
  localparam logic [KIND_W-1:0] KIND_RETIRE = KIND_W'(2);

  if (SUPERBLOCKS < 4 || (2 ** SB_AW) != SUPERBLOCKS || SB_AW > SB_W) begin : g_bad_superblocks
    $error("cfl_gc_select needs a power of two of at least 4 superblocks");
  end

  // Sweep
  logic sweep_r;
  logic [PAIR_W-1:0] sweep_index_r;

  // Inputs taken
  logic count_event;
  logic close_event;
  logic retire_event;
  logic [SB_AW-1:0] count_sb;
  logic [SB_AW-1:0] close_sb;
  logic [SB_AW-1:0] retire_sb;
  logic count_staged_r;
  logic close_staged_r;
  logic [SB_AW-1:0] count_staged_sb_r;
  logic [SB_AW-1:0] close_staged_sb_r;

  // CLOSED flags and the running maximum erase count
  logic [SUPERBLOCKS-1:0] closed_r;
  logic [ECOUNT_W-1:0] max_ecount_r;

  // Walk queue
  logic [WALK_PUSHES-1:0] walk_push;
  logic [WALK_PUSHES-1:0][SB_AW-1:0] walk_push_sb;
  logic walk_head_valid;
  logic [SB_AW-1:0] walk_head_sb;
  logic walk_pop;
  logic walks_empty;
  logic probe_grant;

  // Walk lane, entry cycle
  logic lane_valid_r;
  logic lane_probe_r;
  logic [SB_AW-1:0] lane_sb_r;

  // Walk lane, mirror read cycle
  logic walk_valid_r;
  logic walk_probe_r;
  logic [SB_AW-1:0] walk_sb_r;
  logic [SB_AW-1:0] walk_sibling_sb;
  logic count_forward_r;
  logic count_forward_bank_r;
  logic [VCOUNT_W-1:0] count_forward_data_r;
  logic wear_forward_r;
  logic wear_forward_bank_r;
  logic [ECOUNT_W-1:0] wear_forward_data_r;
  logic [BANKS-1:0][VCOUNT_W-1:0] count_rdata;
  logic [BANKS-1:0][ECOUNT_W-1:0] wear_rdata;
  logic [BANKS-1:0][VCOUNT_W-1:0] count_word;
  logic [BANKS-1:0][ECOUNT_W-1:0] wear_word;
  logic [VCOUNT_W-1:0] own_count;
  logic [VCOUNT_W-1:0] sibling_count;
  logic [ECOUNT_W-1:0] own_ecount;
  logic [ECOUNT_W-1:0] sibling_ecount;
  logic own_closed;
  logic sibling_closed;
  logic own_keyed;
  logic take;

  // Walk lane, tree entry cycle
  logic key_valid_r;
  logic [SB_AW-1:0] key_sb_r;
  logic [COUNT_KEY_W-1:0] count_key_r;
  logic [COUNT_KEY_W-1:0] count_sibling_key_r;
  logic [WEAR_KEY_W-1:0] wear_key_r;
  logic [WEAR_KEY_W-1:0] wear_sibling_key_r;

  // Tree roots
  logic [COUNT_KEY_W-1:0] count_root_key;
  logic [SB_AW-1:0] count_root_sb;
  logic [WEAR_KEY_W-1:0] wear_root_key;
  logic [SB_AW-1:0] wear_root_sb;

  // Retire queue
  logic retire_head_valid;
  logic [SB_AW-1:0] retire_head_sb;
  logic [OFFSET_W-1:0] retire_head_end;
  logic [RETIRE_FAILS-1:0] retire_head_fail_valid;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] retire_head_fail_group;
  logic retire_pop;
  logic retire_waiting;

  // Victim choice
  logic gc_active_r;
  logic gc_active_nxt;
  logic wear_due_r;
  logic [SB_AW-1:0] wear_sb_r;
  logic [ECOUNT_W-1:0] wear_spread;
  logic [GREEDY_W-1:0] greedy_count_r;
  logic choose_idle;
  logic probe_load;
  logic [SB_AW-1:0] probe_sb;
  logic [KIND_W-1:0] probe_kind;
  logic probe_valid_r;
  logic [SB_AW-1:0] probe_sb_r;
  logic [KIND_W-1:0] probe_kind_r;

  // Offer and handover
  logic offer_valid_r;
  logic [SB_AW-1:0] offer_sb_r;
  logic [KIND_W-1:0] offer_kind_r;
  logic [VCOUNT_W-1:0] offer_vcount_r;
  logic [OFFSET_W-1:0] offer_end_r;
  logic [RETIRE_FAILS-1:0] offer_fail_valid_r;
  logic [RETIRE_FAILS-1:0][DGROUP_W-1:0] offer_fail_group_r;
  logic handover;
  logic in_progress_r;
  logic release_wait_r;
  logic evt_victim_r;

  assign o_sweep_done = !sweep_r;

  // Take reports once the sweep has ended
  assign count_event = i_vcount_valid && !sweep_r;
  assign close_event = i_sb_closed_valid && !sweep_r;
  assign retire_event = i_sb_retire_valid && !sweep_r;
  assign count_sb = i_vcount_sb[SB_AW-1:0];
  assign close_sb = i_sb_closed_sb[SB_AW-1:0];
  assign retire_sb = i_sb_retire_sb[SB_AW-1:0];

  // Stage the reports for the walk queue. A walk reads the mirror in the
  // cycle after it leaves the queue, so a report joins the queue a cycle
  // after its mirror write and every walk still sees it.
  always_ff @(posedge i_clk) begin
    count_staged_sb_r <= count_sb;
    close_staged_sb_r <= close_sb;
  end

  // Ask for a walk on each count change of a CLOSED superblock and on each
  // closed report
  assign walk_push[0] = count_staged_r && closed_r[count_staged_sb_r] &&
      !(close_staged_r && (close_staged_sb_r == count_staged_sb_r));
  assign walk_push[1] = close_staged_r;
  assign walk_push_sb[0] = count_staged_sb_r;
  assign walk_push_sb[1] = close_staged_sb_r;

  // Give the lane to a victim probe first, then to a queued walk
  assign probe_grant = !sweep_r && probe_valid_r;
  assign walk_pop = !sweep_r && !probe_valid_r && walk_head_valid;

  cfl_gc_walkq #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_walkq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(walk_push),
      .i_push_sb   (walk_push_sb),
      .o_head_valid(walk_head_valid),
      .o_head_sb   (walk_head_sb),
      .i_pop       (walk_pop),
      .o_empty     (walks_empty)
  );

  always_ff @(posedge i_clk) begin
    lane_sb_r <= probe_valid_r ? probe_sb_r : walk_head_sb;
  end

  // Mirror counts and erase counts in even and odd banks, so that a walk
  // reads its own superblock and the sibling in one cycle
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cfl_ram_1r1w #(
        .DEPTH(PAIRS),
        .WIDTH(VCOUNT_W)
    ) u_count_ram (
        .i_clk  (i_clk),
        .i_re   (lane_valid_r),
        .i_raddr(lane_sb_r[SB_AW-1:1]),
        .o_rdata(count_rdata[b]),
        .i_we   (sweep_r || (count_event && (count_sb[0] == 1'(b)))),
        .i_waddr(sweep_r ? sweep_index_r : count_sb[SB_AW-1:1]),
        .i_wdata(sweep_r ? '0 : i_vcount)
    );

    cfl_ram_1r1w #(
        .DEPTH(PAIRS),
        .WIDTH(ECOUNT_W)
    ) u_wear_ram (
        .i_clk  (i_clk),
        .i_re   (lane_valid_r),
        .i_raddr(lane_sb_r[SB_AW-1:1]),
        .o_rdata(wear_rdata[b]),
        .i_we   (sweep_r || (close_event && (close_sb[0] == 1'(b)))),
        .i_waddr(sweep_r ? sweep_index_r : close_sb[SB_AW-1:1]),
        .i_wdata(sweep_r ? '0 : i_sb_closed_ecount)
    );
  end

  // Hold the writes of the read cycle, which the RAMs do not return
  always_ff @(posedge i_clk) begin
    walk_sb_r            <= lane_sb_r;
    count_forward_r      <= count_event && (count_sb[SB_AW-1:1] == lane_sb_r[SB_AW-1:1]);
    count_forward_bank_r <= count_sb[0];
    count_forward_data_r <= i_vcount;
    wear_forward_r       <= close_event && (close_sb[SB_AW-1:1] == lane_sb_r[SB_AW-1:1]);
    wear_forward_bank_r  <= close_sb[0];
    wear_forward_data_r  <= i_sb_closed_ecount;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      count_word[b] = (count_forward_r && (count_forward_bank_r == 1'(b))) ?
          count_forward_data_r : count_rdata[b];
      wear_word[b] = (wear_forward_r && (wear_forward_bank_r == 1'(b))) ?
          wear_forward_data_r : wear_rdata[b];
    end
  end

  // Split the pair into the walk's own superblock and its sibling
  assign walk_sibling_sb = {walk_sb_r[SB_AW-1:1], !walk_sb_r[0]};
  assign own_count = count_word[walk_sb_r[0]];
  assign sibling_count = count_word[!walk_sb_r[0]];
  assign own_ecount = wear_word[walk_sb_r[0]];
  assign sibling_ecount = wear_word[!walk_sb_r[0]];
  assign own_closed = closed_r[walk_sb_r];
  assign sibling_closed = closed_r[walk_sibling_sb];

  // A probe that finds its superblock still eligible takes it as the victim.
  // The superblock leaves both trees in the probe's own walk.
  assign take = walk_valid_r && walk_probe_r &&
      ((probe_kind_r == KIND_RETIRE) || (own_closed && gc_active_nxt));
  assign own_keyed = own_closed && !take;

  always_ff @(posedge i_clk) begin
    key_sb_r            <= walk_sb_r;
    count_key_r         <= own_keyed ? {1'b0, own_count} : '1;
    count_sibling_key_r <= sibling_closed ? {1'b0, sibling_count} : '1;
    wear_key_r          <= own_keyed ? {1'b0, own_ecount} : '1;
    wear_sibling_key_r  <= sibling_closed ? {1'b0, sibling_ecount} : '1;
  end

  // Valid count of CLOSED superblocks
  cfl_gc_tree #(
      .LEAVES(SUPERBLOCKS),
      .KEY_W (COUNT_KEY_W)
  ) u_count_tree (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep           (sweep_r),
      .i_sweep_index     (sweep_index_r),
      .i_walk_valid      (key_valid_r),
      .i_walk_leaf       (key_sb_r),
      .i_walk_key        (count_key_r),
      .i_walk_sibling_key(count_sibling_key_r),
      .o_root_key        (count_root_key),
      .o_root_leaf       (count_root_sb)
  );

  // Erase count of CLOSED superblocks
  cfl_gc_tree #(
      .LEAVES(SUPERBLOCKS),
      .KEY_W (WEAR_KEY_W)
  ) u_wear_tree (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep           (sweep_r),
      .i_sweep_index     (sweep_index_r),
      .i_walk_valid      (key_valid_r),
      .i_walk_leaf       (key_sb_r),
      .i_walk_key        (wear_key_r),
      .i_walk_sibling_key(wear_sibling_key_r),
      .o_root_key        (wear_root_key),
      .o_root_leaf       (wear_root_sb)
  );

  // Queue superblocks to retire with their failed die groups
  assign retire_pop = take && (probe_kind_r == KIND_RETIRE);

  cfl_gc_retireq #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_retireq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (retire_event),
      .i_push_sb        (retire_sb),
      .i_push_end       (retire_end),
      .i_push_fail_valid(i_sb_retire_fail_valid),
      .i_push_fail_group(i_sb_retire_fail_group),
      .o_head_valid     (retire_head_valid),
      .o_head_sb        (retire_head_sb),
      .o_head_end       (retire_head_end),
      .o_head_fail_valid(retire_head_fail_valid),
      .o_head_fail_group(retire_head_fail_group),
      .i_pop            (retire_pop),
      .o_waiting        (retire_waiting)
  );

  // Start GC at the start level, stop it at the stop level between victims
  always_comb begin
    gc_active_nxt = gc_active_r;
    if (free_count <= POOL_W'(i_cfg.gc_start)) begin
      gc_active_nxt = 1'b1;
    end else if ((free_count >= POOL_W'(i_cfg.gc_stop)) && !in_progress_r && !offer_valid_r) begin
      gc_active_nxt = 1'b0;
    end
  end

  // Judge the erase-count spread one cycle ahead of the choice
  assign wear_spread = max_ecount_r - wear_root_key[ECOUNT_W-1:0];

  always_ff @(posedge i_clk) begin
    wear_sb_r <= wear_root_sb;
  end

  // Choose a victim kind. A root can name a superblock that has just left
  // CLOSED, so the probe checks the flag again and an empty probe starts the
  // choice over. The next choice waits until the allocator counts the last
  // release, because the wear-leveling gate and the stop level read the pool.
  assign choose_idle = !sweep_r && !in_progress_r && !offer_valid_r && !probe_valid_r &&
      !lane_probe_r && !walk_probe_r && !release_wait_r;

  always_comb begin
    probe_load = 1'b0;
    probe_sb   = count_root_sb;
    probe_kind = KIND_GREEDY;
    if (choose_idle) begin
      if (retire_head_valid) begin
        probe_load = 1'b1;
        probe_sb   = retire_head_sb;
        probe_kind = KIND_RETIRE;
      end else if (!retire_waiting && gc_active_r) begin
        if (wear_due_r) begin
          probe_load = 1'b1;
          probe_sb   = wear_sb_r;
          probe_kind = KIND_WEAR;
        end else begin
          probe_load = !count_root_key[COUNT_KEY_W-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_load) begin
      probe_sb_r   <= probe_sb;
      probe_kind_r <= probe_kind;
    end
  end

  // Load the offer from the probe, which also reads the current valid count
  always_ff @(posedge i_clk) begin
    if (take) begin
      offer_sb_r     <= walk_sb_r;
      offer_kind_r   <= probe_kind_r;
      offer_vcount_r <= own_count;
      if (probe_kind_r == KIND_RETIRE) begin
        offer_end_r        <= retire_head_end;
        offer_fail_valid_r <= retire_head_fail_valid;
        offer_fail_group_r <= retire_head_fail_group;
      end else begin
        offer_end_r        <= UNITS_END;
        offer_fail_valid_r <= '0;
        offer_fail_group_r <= '0;
      end
    end
  end

  assign handover = offer_valid_r && i_victim_ready;

  assign o_victim_valid = offer_valid_r;
  always_comb begin
    o_victim_sb = '0;
    o_victim_sb[SB_AW-1:0] = offer_sb_r;
  end

  assign o_victim_kind = offer_kind_r;
  assign o_victim_end = offer_end_r;
  assign o_retire_fail_valid = offer_fail_valid_r;
  assign o_retire_fail_group = offer_fail_group_r;

  // Pace host placement against the victim in progress
  cfl_gc_pace #(
      .DATA_UNITS(DATA_UNITS)
  ) u_pace (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_choose       (handover),
      .i_choose_greedy(offer_kind_r == KIND_GREEDY),
      .i_choose_wear  (offer_kind_r == KIND_WEAR),
      .i_choose_vcount(offer_vcount_r),
      .i_done         (i_victim_done),
      .i_credit_add   (i_credit_add),
      .i_credit_sub   (i_credit_sub),
      .i_check        (i_check_taken),
      .i_gc_active    (gc_active_r),
      .i_free_count   (free_count),
      .i_gc_low       (i_cfg.gc_low),
      .o_hold         (o_gc_hold_host)
  );

  assign o_gc_active  = gc_active_r;
  assign o_evt_victim = evt_victim_r;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r        <= 1'b1;
      sweep_index_r  <= '0;
      count_staged_r <= 1'b0;
      close_staged_r <= 1'b0;
      closed_r       <= '0;
      max_ecount_r   <= '0;
      lane_valid_r   <= 1'b0;
      lane_probe_r   <= 1'b0;
      walk_valid_r   <= 1'b0;
      walk_probe_r   <= 1'b0;
      key_valid_r    <= 1'b0;
      gc_active_r    <= 1'b0;
      wear_due_r     <= 1'b0;
      greedy_count_r <= '0;
      probe_valid_r  <= 1'b0;
      offer_valid_r  <= 1'b0;
      in_progress_r  <= 1'b0;
      release_wait_r <= 1'b0;
      evt_victim_r   <= 1'b0;
    end else begin
      // Sweep
      if (sweep_r) begin
        sweep_index_r <= sweep_index_r + 1'b1;
        if (sweep_index_r == PAIR_W'(PAIRS - 1)) begin
          sweep_r <= 1'b0;
        end
      end

      // Staged reports
      count_staged_r <= count_event;
      close_staged_r <= close_event;

      // CLOSED flags
      if (take) begin
        closed_r[walk_sb_r] <= 1'b0;
      end
      if (close_event) begin
        closed_r[close_sb] <= 1'b1;
        if (i_sb_closed_ecount > max_ecount_r) begin
          max_ecount_r <= i_sb_closed_ecount;
        end
      end

      // Walk lane
      lane_valid_r <= probe_grant || walk_pop;
      lane_probe_r <= probe_grant;
      walk_valid_r <= lane_valid_r;
      walk_probe_r <= lane_valid_r && lane_probe_r;
      key_valid_r  <= walk_valid_r;

      // Choice
      if (!sweep_r) begin
        gc_active_r <= gc_active_nxt;
      end
      wear_due_r <= !wear_root_key[WEAR_KEY_W-1] && (wear_spread > i_cfg.wl_limit) &&
          (greedy_count_r >= i_cfg.wl_interval) && (free_count > POOL_W'(i_cfg.gc_low));
      if (probe_load) begin
        probe_valid_r <= 1'b1;
      end else if (probe_grant) begin
        probe_valid_r <= 1'b0;
      end

      // Offer and handover
      if (take) begin
        offer_valid_r <= 1'b1;
      end else if (handover) begin
        offer_valid_r <= 1'b0;
      end
      if (handover) begin
        in_progress_r <= 1'b1;
        if (offer_kind_r == KIND_GREEDY) begin
          greedy_count_r <= greedy_count_r + GREEDY_W'(greedy_count_r != '1);
        end else if (offer_kind_r == KIND_WEAR) begin
          greedy_count_r <= '0;
        end
      end else if (i_victim_done) begin
        in_progress_r <= 1'b0;
      end
      release_wait_r <= (release_wait_r || i_release_taken) && !i_release_counted;
      evt_victim_r   <= handover;
    end
  end

`ifndef SYNTHESIS
  logic [VCOUNT_W-1:0] mirror_count_r[SUPERBLOCKS];
  logic [ECOUNT_W-1:0] mirror_ecount_r[SUPERBLOCKS];
  logic [COUNT_KEY_W-1:0] mirror_count_key;
  logic [SB_AW-1:0] mirror_count_sb;
  logic [WEAR_KEY_W-1:0] mirror_wear_key;
  logic [SB_AW-1:0] mirror_wear_sb;
  int idle_cycles_r;
  logic settled;

  // Mirror the reports in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SUPERBLOCKS; i++) begin
        mirror_count_r[i]  <= '0;
        mirror_ecount_r[i] <= '0;
      end
    end else begin
      if (count_event) begin
        mirror_count_r[count_sb] <= i_vcount;
      end
      if (close_event) begin
        mirror_ecount_r[close_sb] <= i_sb_closed_ecount;
      end
    end
  end

  // Find the true minimum of each tree
  always_comb begin
    mirror_count_key = '1;
    mirror_count_sb  = '0;
    mirror_wear_key  = '1;
    mirror_wear_sb   = '0;
    for (int i = 0; i < SUPERBLOCKS; i++) begin
      if (closed_r[i] && ({1'b0, mirror_count_r[i]} < mirror_count_key)) begin
        mirror_count_key = {1'b0, mirror_count_r[i]};
        mirror_count_sb  = SB_AW'(i);
      end
      if (closed_r[i] && ({1'b0, mirror_ecount_r[i]} < mirror_wear_key)) begin
        mirror_wear_key = {1'b0, mirror_ecount_r[i]};
        mirror_wear_sb  = SB_AW'(i);
      end
    end
  end

  // Count the cycles since the last walk started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lane_valid_r) begin
      idle_cycles_r <= 0;
    end else if (idle_cycles_r <= SB_AW + 2) begin
      idle_cycles_r <= idle_cycles_r + 1;
    end
  end

  // Nothing waits for a walk, and the last walk has reached both roots
  assign settled = !sweep_r && walks_empty && !count_staged_r && !close_staged_r &&
      !probe_valid_r && !lane_valid_r && (idle_cycles_r > SB_AW + 2);

  a_roots_are_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) settled |-> (count_root_key == mirror_count_key) && (count_root_sb == mirror_count_sb) &&
      (wear_root_key == mirror_wear_key) && (wear_root_sb == mirror_wear_sb))
  else
    $error(
        "cfl_gc_select: roots %0d and %0d are not the minimum %0d and %0d",
        count_root_sb,
        wear_root_sb,
        mirror_count_sb,
        mirror_wear_sb
    );

  // A walk reads the mirror as the reports up to its entry cycle left it
  a_walk_reads_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) walk_valid_r |-> (own_count == mirror_count_r[walk_sb_r]) && (
      sibling_count == mirror_count_r[walk_sibling_sb]) && (own_ecount == mirror_ecount_r[walk_sb_r]
      ) && (sibling_ecount == mirror_ecount_r[walk_sibling_sb]))
  else $error("cfl_gc_select: walk of superblock %0d read a stale mirror", walk_sb_r);

  // Geometry
  a_units_fit :
  assert property (@(posedge i_clk) UNITS < 2 ** OFFSET_W)
  else $error("cfl_gc_select: %0d units per superblock do not fit the end offset", UNITS);

  a_pool_fits :
  assert property (@(posedge i_clk) SUPERBLOCKS < 2 ** POOL_W)
  else $error("cfl_gc_select: %0d superblocks do not fit the pool count", SUPERBLOCKS);

  // Reports
  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) sweep_r |-> !(i_vcount_valid || i_sb_closed_valid || i_sb_retire_valid))
  else $error("cfl_gc_select: superblock report during the sweep");

  a_reports_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (!i_vcount_valid || (32'(i_vcount_sb) < SUPERBLOCKS)) &&
      (!i_sb_closed_valid || (32'(i_sb_closed_sb) < SUPERBLOCKS)) &&
      (!i_sb_retire_valid || (32'(i_sb_retire_sb) < SUPERBLOCKS)))
  else $error("cfl_gc_select: report names a superblock past the pool");

  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) 32'(i_free_count) <= SUPERBLOCKS)
  else $error("cfl_gc_select: free count %0d past the pool", i_free_count);

  a_vcount_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_vcount_valid |-> i_vcount <= DATA_UNITS_COUNT)
  else $error("cfl_gc_select: valid count %0d of superblock %0d too large", i_vcount, i_vcount_sb);

  a_closed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) close_event |-> !closed_r[close_sb])
  else $error("cfl_gc_select: superblock %0d reported closed twice", i_sb_closed_sb);

  a_retire_not_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) retire_event |-> !closed_r[retire_sb] && !(close_event && (close_sb == retire_sb)))
  else $error("cfl_gc_select: superblock %0d to retire is a GC candidate", i_sb_retire_sb);

  a_done_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_done |-> in_progress_r)
  else $error("cfl_gc_select: victim done with no victim in progress");

  a_busy_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_engine_busy |-> in_progress_r)
  else $error("cfl_gc_select: victim engine busy with no victim in progress");

  // Releases
  a_release_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_taken |-> in_progress_r && !release_wait_r)
  else $error("cfl_gc_select: release taken with no victim in progress");

  a_counted_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_release_counted |-> release_wait_r || i_release_taken)
  else $error("cfl_gc_select: release counted that was never taken");

  a_choice_after_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) probe_load |-> !release_wait_r)
  else $error("cfl_gc_select: victim chosen before the last release was counted");

  // A queued walk waits at most for one probe
  a_walk_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) walk_head_valid && !walk_pop && !sweep_r |=> walk_pop)
  else $error("cfl_gc_select: queued walk of superblock %0d held back", walk_head_sb);

  a_pop_enters_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) walk_pop |=> lane_valid_r && !lane_probe_r && (lane_sb_r == $past(
      walk_head_sb
  )))
  else $error("cfl_gc_select: queued walk dropped");

  // Victim offer
  a_victim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid && !i_victim_ready |=> o_victim_valid && $stable(
      {
        o_victim_sb,
        o_victim_kind,
        offer_vcount_r,
        o_victim_end,
        o_retire_fail_valid,
        o_retire_fail_group
      }
  ))
  else $error("cfl_gc_select: victim offer changed before it was taken");

  a_no_offer_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid |-> !in_progress_r)
  else $error("cfl_gc_select: victim offered while one is in progress");

  a_offer_needs_gc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid && (o_victim_kind != KIND_RETIRE) |-> gc_active_r)
  else $error("cfl_gc_select: GC victim offered while GC is stopped");

  a_take_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) take && (probe_kind_r != KIND_RETIRE) |-> own_closed)
  else $error("cfl_gc_select: superblock %0d taken but not CLOSED", walk_sb_r);

  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid |-> o_victim_kind inside {KIND_GREEDY, KIND_WEAR, KIND_RETIRE})
  else $error("cfl_gc_select: victim of unknown kind");

  a_greedy_vcount :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid && (o_victim_kind != KIND_RETIRE) |-> offer_vcount_r <= DATA_UNITS_COUNT)
  else $error("cfl_gc_select: victim count %0d past the data units", offer_vcount_r);

  a_fails_only_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_victim_valid && (o_victim_kind != KIND_RETIRE) |-> o_retire_fail_valid == '0)
  else $error("cfl_gc_select: failed die groups on a victim that is not retired");

  // Wear leveling
  a_spread_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !wear_root_key[WEAR_KEY_W-1] |-> max_ecount_r >= wear_root_key[ECOUNT_W-1:0])
  else $error("cfl_gc_select: erase-count root above the running maximum");

  logic pool_above_low_r;

  always_ff @(posedge i_clk) begin
    pool_above_low_r <= free_count > POOL_W'(i_cfg.gc_low);
  end

  a_wear_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) probe_load &&
      (probe_kind == KIND_WEAR) |-> (greedy_count_r >= i_cfg.wl_interval) && pool_above_low_r)
  else $error("cfl_gc_select: wear-leveling victim chosen against its interval or pool level");
`endif

endmodule
