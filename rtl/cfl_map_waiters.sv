// MSHR waiter store and replay
module cfl_map_waiters
  import cfl_pkg::*;
  import cfl_map_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    input  logic    [  MSHR_W-1:0] i_push_mshr,
    input  logic                   i_push_new,
    input  mapreq_t                i_push_req,
    output logic                   o_can_push,
    output logic    [WAITER_W-1:0] o_push_index,
    input  logic                   i_start_valid,
    input  logic    [  MSHR_W-1:0] i_start_mshr,
    output logic                   o_busy,
    output logic                   o_replay_valid,
    output mapreq_t                o_replay_req,
    output logic                   o_replay_last,
    output logic    [  MSHR_W-1:0] o_replay_mshr,
    output logic    [WAITER_W-1:0] o_replay_index,
    input  logic                   i_replay_pop
);

  localparam int REQ_W = $bits(mapreq_t);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = FIFO_W + 1;

  typedef struct packed {
    mapreq_t             req;
    logic                last;
    logic [WAITER_W-1:0] index;
  } replay_entry_t;

  // Links shared by the free list and the waiter lists
  logic          [       WAITERS-1:0][      WAITER_W-1:0] link_r;
  logic          [      WAITER_W-1:0]                     free_head_r;
  logic          [      WAITER_W-1:0]                     free_tail_r;
  logic          [WAITER_COUNT_W-1:0]                     free_count_r;

  logic          [         MSHRS-1:0][      WAITER_W-1:0] head_r;
  logic          [         MSHRS-1:0][      WAITER_W-1:0] tail_r;
  logic          [         MSHRS-1:0][WAITER_COUNT_W-1:0] count_r;

  // Replay engine
  logic                                                   start_r;
  logic          [        MSHR_W-1:0]                     start_mshr_r;
  logic                                                   active_r;
  logic          [        MSHR_W-1:0]                     replay_mshr_r;
  logic          [      WAITER_W-1:0]                     cursor_r;
  logic          [WAITER_COUNT_W-1:0]                     remaining_r;
  logic                                                   read_r;
  logic                                                   read_last_r;
  logic          [      WAITER_W-1:0]                     read_index_r;
  logic                                                   issue;

  replay_entry_t [    FIFO_DEPTH-1:0]                     fifo_r;
  logic          [        FIFO_W-1:0]                     fifo_head_r;
  logic          [        FIFO_W-1:0]                     fifo_tail_r;
  logic          [  FIFO_COUNT_W-1:0]                     fifo_count_r;

  logic          [         REQ_W-1:0]                     ram_rdata;

  // Payload store, idle in reset where its requests come from registers not
  // yet reset
  cfl_ram_1r1w #(
      .DEPTH(WAITERS),
      .WIDTH(REQ_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_re   (issue && i_rst_n),
      .i_raddr(cursor_r),
      .o_rdata(ram_rdata),
      .i_we   (i_push_valid && i_rst_n),
      .i_waddr(free_head_r),
      .i_wdata(i_push_req)
  );

  assign o_can_push = free_count_r != '0;
  assign o_push_index = free_head_r;

  // Read one waiter per cycle while the FIFO has room for what is in flight
  assign issue = active_r && (remaining_r != '0) &&
      (fifo_count_r + FIFO_COUNT_W'(read_r) < FIFO_COUNT_W'(FIFO_DEPTH));

  assign o_busy = start_r || active_r || read_r || (fifo_count_r != '0);

  // Free list and waiter lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < WAITERS; entry++) begin
        link_r[entry] <= WAITER_W'(entry + 1);
      end
      free_head_r  <= '0;
      free_tail_r  <= WAITER_W'(WAITERS - 1);
      free_count_r <= WAITER_COUNT_W'(WAITERS);
      head_r       <= '0;
      tail_r       <= '0;
      count_r      <= '0;
    end else begin
      // Append the free head to the list
      if (i_push_valid) begin
        if (i_push_new) begin
          head_r[i_push_mshr]  <= free_head_r;
          count_r[i_push_mshr] <= WAITER_COUNT_W'(1);
        end else begin
          link_r[tail_r[i_push_mshr]] <= free_head_r;
          count_r[i_push_mshr] <= count_r[i_push_mshr] + WAITER_COUNT_W'(1);
        end
        tail_r[i_push_mshr] <= free_head_r;
      end

      // Move the free head to the new waiter, or return a replayed entry
      if (i_push_valid) begin
        free_head_r  <= link_r[free_head_r];
        free_count_r <= free_count_r - WAITER_COUNT_W'(1);
      end else if (issue) begin
        if (free_count_r == '0) begin
          free_head_r <= cursor_r;
        end else begin
          link_r[free_tail_r] <= cursor_r;
        end
        free_tail_r  <= cursor_r;
        free_count_r <= free_count_r + WAITER_COUNT_W'(1);
      end

      // Hand the list to the replay engine
      if (start_r) begin
        count_r[start_mshr_r] <= '0;
      end
    end
  end

  // Replay engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r       <= 1'b0;
      start_mshr_r  <= '0;
      active_r      <= 1'b0;
      replay_mshr_r <= '0;
      cursor_r      <= '0;
      remaining_r   <= '0;
      read_r        <= 1'b0;
      read_last_r   <= 1'b0;
      read_index_r  <= '0;
    end else begin
      start_r <= i_start_valid;
      if (i_start_valid) begin
        start_mshr_r <= i_start_mshr;
      end

      if (start_r) begin
        active_r      <= 1'b1;
        replay_mshr_r <= start_mshr_r;
        cursor_r      <= head_r[start_mshr_r];
        remaining_r   <= count_r[start_mshr_r];
      end else if (issue) begin
        cursor_r    <= link_r[cursor_r];
        remaining_r <= remaining_r - WAITER_COUNT_W'(1);
        if (remaining_r == WAITER_COUNT_W'(1)) begin
          active_r <= 1'b0;
        end
      end

      read_r <= issue;
      if (issue) begin
        read_last_r  <= remaining_r == WAITER_COUNT_W'(1);
        read_index_r <= cursor_r;
      end
    end
  end

  // Replay FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      if (read_r) begin
        fifo_tail_r <= fifo_tail_r + FIFO_W'(1);
      end
      if (i_replay_pop) begin
        fifo_head_r <= fifo_head_r + FIFO_W'(1);
      end
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(read_r) - FIFO_COUNT_W'(i_replay_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      fifo_r[fifo_tail_r].req   <= ram_rdata;
      fifo_r[fifo_tail_r].last  <= read_last_r;
      fifo_r[fifo_tail_r].index <= read_index_r;
    end
  end

  assign o_replay_valid = fifo_count_r != '0;
  assign o_replay_req   = fifo_r[fifo_head_r].req;
  assign o_replay_last  = fifo_r[fifo_head_r].last;
  assign o_replay_index = fifo_r[fifo_head_r].index;
  assign o_replay_mshr  = replay_mshr_r;

`ifndef SYNTHESIS
  // The store never overflows
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_push_valid |-> free_count_r != '0)
  else $error("cfl_map_waiters: push with the waiter store full");

  // Free entries and listed waiters add up to the store size
  logic [WAITER_COUNT_W+3:0] listed;
  always_comb begin
    listed = (WAITER_COUNT_W + 4)'(free_count_r) + (WAITER_COUNT_W + 4)'(remaining_r);
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      listed = listed + (WAITER_COUNT_W + 4)'(count_r[mshr]);
    end
  end

  a_store_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !start_r |-> listed == (WAITER_COUNT_W + 4)'(WAITERS))
  else $error("cfl_map_waiters: %0d entries accounted for", listed);

  // Replays start only when idle, and the FIFO never overflows or underflows
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start_valid |-> !o_busy)
  else $error("cfl_map_waiters: replay started while busy");

  a_start_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) start_r |-> count_r[start_mshr_r] != '0)
  else $error("cfl_map_waiters: replay of an empty list");

  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) read_r |-> fifo_count_r < FIFO_COUNT_W'(FIFO_DEPTH) || i_replay_pop)
  else $error("cfl_map_waiters: replay FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_replay_pop |-> o_replay_valid)
  else $error("cfl_map_waiters: replay FIFO underflow");

  // No list grows while it is replayed
  a_no_push_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_push_valid |-> !(start_r || active_r || read_r || fifo_count_r != '0))
  else $error("cfl_map_waiters: waiter pushed during a replay");
`endif

endmodule
