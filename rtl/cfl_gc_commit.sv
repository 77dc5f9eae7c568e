// Collector group commits
module cfl_gc_commit
  import cfl_pkg::*;
#(
    parameter int OUT_DEPTH = 4,
    localparam int K_W = $clog2(SUMMARY_WORDS),
    localparam int BANKS = 2,
    localparam int BANK_W = $clog2(BANKS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_sweep_done,
    output logic o_idle,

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

    // Units programmed or lost
    input logic              i_unit_valid,
    input logic [BANK_W-1:0] i_unit_bank,
    input logic [   K_W-1:0] i_unit_k,
    input logic              i_unit_lost,
    input logic [ LBA_W-1:0] i_unit_lba,
    input ppa_t              i_unit_old_ppa,
    input ppa_t              i_unit_new_ppa,

    // Commit CASes
    output logic     o_cas_valid,
    output cas_req_t o_cas,
    input  logic     i_cas_pop
);

  localparam int CAS_W = $bits(cas_req_t);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int GROUP_CNT_W = K_W + 1;

  // A relocation or loss that waits for its group's commit
  typedef struct packed {
    logic             valid;
    logic             lost;
    logic [LBA_W-1:0] lba;
    ppa_t             old_ppa;
    ppa_t             new_ppa;
  } commit_entry_t;

  localparam int ENTRY_W = $bits(commit_entry_t);

  // Sweep of the commit tables
  logic sweep_r;
  logic [K_W-1:0] sweep_index_r;

  // Groups and their commits
  logic [BANKS-1:0] active_r;
  logic [BANKS-1:0] scanned_r;
  logic [BANKS-1:0][GROUP_CNT_W-1:0] expected_r;
  logic [BANKS-1:0][GROUP_CNT_W-1:0] finished_r;
  logic [BANKS-1:0][GROUP_CNT_W-1:0] order_count_r;
  logic [BANKS-1:0] group_ready;
  logic commit_turn_r;
  logic commit_active_r;
  logic [BANK_W-1:0] commit_bank_r;
  logic [GROUP_CNT_W-1:0] commit_pos_r;
  logic commit_start;
  logic commit_issue;
  logic commit_end;
  logic c1_valid_r;
  logic c2_valid_r;
  logic [K_W-1:0] c2_k_r;
  logic [K_W-1:0] commit_k;
  commit_entry_t commit_entry;
  logic commit_push;
  logic [OUT_COUNT_W-1:0] commit_count;
  logic commit_empty;
  logic [CAS_W-1:0] commit_head;
  cas_req_t commit_push_data;
  logic [BANKS-1:0][K_W-1:0] order_rdata;
  logic [BANKS-1:0] table_we;
  logic [BANKS-1:0][K_W-1:0] table_waddr;
  commit_entry_t [BANKS-1:0] table_wdata;
  commit_entry_t [BANKS-1:0] table_rdata;
  commit_entry_t group_wdata;
  // FIFO outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic commit_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clear the commit tables after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_index_r <= '0;
    end else if (sweep_r) begin
      sweep_index_r <= sweep_index_r + 1'b1;
      if (sweep_index_r == K_W'(SUMMARY_WORDS - 1)) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_sweep_done = !sweep_r;

  // Follow each group from its start to its commit. A group is ready once
  // its scan has ended and every live unit it found is programmed or lost.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      group_ready[bank] = active_r[bank] && scanned_r[bank] &&
          (finished_r[bank] == expected_r[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= '0;
      scanned_r     <= '0;
      expected_r    <= '0;
      finished_r    <= '0;
      order_count_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_group_start[bank]) begin
          active_r[bank]      <= 1'b1;
          scanned_r[bank]     <= 1'b0;
          expected_r[bank]    <= '0;
          finished_r[bank]    <= '0;
          order_count_r[bank] <= '0;
        end else begin
          if (commit_end && (commit_bank_r == BANK_W'(bank))) begin
            active_r[bank] <= 1'b0;
          end
          if (i_group_scanned[bank]) begin
            scanned_r[bank] <= 1'b1;
          end
          if (i_live_valid && (i_live_bank == BANK_W'(bank))) begin
            expected_r[bank] <= expected_r[bank] + 1'b1;
          end
          if (i_unit_valid && (i_unit_bank == BANK_W'(bank))) begin
            finished_r[bank] <= finished_r[bank] + 1'b1;
          end
          if (i_order_valid && (i_order_bank == BANK_W'(bank))) begin
            order_count_r[bank] <= order_count_r[bank] + 1'b1;
          end
        end
      end
    end
  end

  assign o_group_idle = ~active_r;

  // Commit groups in group order, each in the reverse of its check order, so
  // that the segments checked last, and likely still cached, go first
  assign commit_start = !commit_active_r && group_ready[commit_turn_r];
  assign commit_issue = commit_active_r && (commit_pos_r != '0) &&
      ((int'(commit_count) + int'(c1_valid_r) + int'(c2_valid_r)) < OUT_DEPTH);
  assign commit_end = commit_active_r && (commit_pos_r == '0) && !c1_valid_r && !c2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_turn_r   <= 1'b0;
      commit_active_r <= 1'b0;
      commit_bank_r   <= '0;
      commit_pos_r    <= '0;
      c1_valid_r      <= 1'b0;
      c2_valid_r      <= 1'b0;
    end else begin
      if (i_victim_start) begin
        commit_turn_r <= 1'b0;
      end else if (commit_end) begin
        commit_turn_r <= !commit_turn_r;
      end
      if (commit_start) begin
        commit_active_r <= 1'b1;
        commit_bank_r   <= commit_turn_r;
        commit_pos_r    <= order_count_r[commit_turn_r];
      end else begin
        if (commit_end) begin
          commit_active_r <= 1'b0;
        end
        if (commit_issue) begin
          commit_pos_r <= commit_pos_r - 1'b1;
        end
      end
      c1_valid_r <= commit_issue;
      c2_valid_r <= c1_valid_r;
    end
  end

  assign commit_k = order_rdata[commit_bank_r];
  assign commit_entry = table_rdata[commit_bank_r];

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_k_r <= commit_k;
    end
  end

  assign commit_push = c2_valid_r && commit_entry.valid;

  always_comb begin
    commit_push_data = '0;
    commit_push_data.lba = commit_entry.lba;
    commit_push_data.expect_entry.kind = L2P_MAPPED;
    commit_push_data.expect_entry.value = commit_entry.old_ppa;
    commit_push_data.id = WBI_W'(commit_entry.lost);
    if (commit_entry.lost) begin
      commit_push_data.new_entry.kind = L2P_LOST;
    end else begin
      commit_push_data.new_entry.kind  = L2P_MAPPED;
      commit_push_data.new_entry.value = commit_entry.new_ppa;
    end
  end

  cfl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(CAS_W)
  ) u_commit_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (commit_push),
      .i_push_data(commit_push_data),
      .i_pop      (i_cas_pop),
      .o_head     (commit_head),
      .o_empty    (commit_empty),
      .o_full     (commit_full),
      .o_count    (commit_count)
  );

  assign o_cas_valid = !commit_empty;
  assign o_cas = cas_req_t'(commit_head);

  // Keep each group's check order and its units awaiting commit. A unit is
  // recorded when it is programmed or lost, and its entry is cleared as it
  // is committed, so a group never sees its predecessor's entries.
  assign group_wdata = '{
          valid: 1'b1,
          lost: i_unit_lost,
          lba: i_unit_lba,
          old_ppa: i_unit_old_ppa,
          new_ppa: i_unit_new_ppa
      };

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      table_we[bank] = 1'b0;
      table_waddr[bank] = i_unit_k;
      table_wdata[bank] = group_wdata;
      if (sweep_r) begin
        table_we[bank] = 1'b1;
        table_waddr[bank] = sweep_index_r;
        table_wdata[bank] = '0;
      end else if (i_unit_valid && (i_unit_bank == BANK_W'(bank))) begin
        table_we[bank] = 1'b1;
      end else if (c2_valid_r && (commit_bank_r == BANK_W'(bank))) begin
        table_we[bank] = 1'b1;
        table_waddr[bank] = c2_k_r;
        table_wdata[bank] = '0;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_group
    cfl_ram_1r1w #(
        .DEPTH(SUMMARY_WORDS),
        .WIDTH(K_W)
    ) u_order (
        .i_clk  (i_clk),
        .i_re   (commit_issue && (commit_bank_r == BANK_W'(bank))),
        .i_raddr(K_W'(commit_pos_r - 1'b1)),
        .o_rdata(order_rdata[bank]),
        .i_we   (i_order_valid && (i_order_bank == BANK_W'(bank))),
        .i_waddr(order_count_r[bank][K_W-1:0]),
        .i_wdata(i_order_k)
    );

    cfl_ram_1r1w #(
        .DEPTH(SUMMARY_WORDS),
        .WIDTH(ENTRY_W)
    ) u_table (
        .i_clk  (i_clk),
        .i_re   (c1_valid_r && (commit_bank_r == BANK_W'(bank))),
        .i_raddr(commit_k),
        .o_rdata(table_rdata[bank]),
        .i_we   (table_we[bank]),
        .i_waddr(table_waddr[bank]),
        .i_wdata(table_wdata[bank])
    );
  end

  assign o_idle = (active_r == '0) && !commit_active_r && commit_empty;

`ifndef SYNTHESIS
  // A group takes units and order entries only between its start and its
  // commit, and its table is written by one side at a time
  a_group_unit_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_unit_valid |-> active_r[i_unit_bank] && !(commit_active_r && (commit_bank_r == i_unit_bank)))
  else $error("cfl_gc_commit: unit of group bank %0d outside its collection", i_unit_bank);

  a_order_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_order_valid |-> active_r[i_order_bank] && !scanned_r[i_order_bank] &&
      (int'(order_count_r[i_order_bank]) < SUMMARY_WORDS))
  else $error("cfl_gc_commit: check order entry for bank %0d outside its traversal", i_order_bank);

  a_group_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_group_start & active_r) == '0)
  else $error("cfl_gc_commit: group started on a bank that still waits for its commit");

  a_finished_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (finished_r[0] <= expected_r[0]) && (finished_r[1] <= expected_r[1]))
  else $error("cfl_gc_commit: more units finished than found live");

  a_victim_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_victim_start |-> (active_r == '0) && !commit_active_r)
  else $error("cfl_gc_commit: victim started with a group still open");

`endif

endmodule
