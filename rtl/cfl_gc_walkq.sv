// Tree walk queue
module cfl_gc_walkq #(
    parameter int SUPERBLOCKS = 1024,
    localparam int SB_AW = $clog2(SUPERBLOCKS),
    localparam int PUSHES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk requests, up to two a cycle for different superblocks
    input logic [PUSHES-1:0]            i_push_valid,
    input logic [PUSHES-1:0][SB_AW-1:0] i_push_sb,

    // Next walk
    output logic             o_head_valid,
    output logic [SB_AW-1:0] o_head_sb,
    input  logic             i_pop,
    output logic             o_empty
);

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = SUPERBLOCKS / BANKS;
  localparam int BANK_AW = SB_AW - 1;
  localparam int COUNT_W = SB_AW + 1;
  localparam int BUFFER = 2;
  localparam int BUFFER_W = $clog2(BUFFER + 1);

  if (SUPERBLOCKS < 4 || (2 ** SB_AW) != SUPERBLOCKS) begin : g_bad_superblocks
    $error("cfl_gc_walkq needs a power of two of at least 4 superblocks");
  end

  // Queued flags, one per superblock
  logic [SUPERBLOCKS-1:0] pending_r;
  logic [SUPERBLOCKS-1:0] pending_set;
  logic [SUPERBLOCKS-1:0] pending_clear;
  logic [PUSHES-1:0] accept;
  logic [SB_AW-1:0] first_sb;
  logic [SB_AW-1:0] second_sb;
  logic two_pushes;
  logic any_push;

  // Banked storage, entry at position p in bank p[0]
  logic [SB_AW-1:0] write_position_r;
  logic [BANK_AW-1:0] second_address;
  logic [SB_AW-1:0] read_position_r;
  logic [COUNT_W-1:0] stored_r;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_AW-1:0] bank_waddr;
  logic [BANKS-1:0][SB_AW-1:0] bank_wdata;
  logic [BANKS-1:0][SB_AW-1:0] bank_rdata;
  logic fetch;
  logic fetch_r;
  logic fetch_bank_r;

  // Prefetched head entries
  logic [BUFFER-1:0] buffer_valid_r;
  logic [BUFFER-1:0][SB_AW-1:0] buffer_sb_r;
  logic [BUFFER_W-1:0] buffer_used;
  logic [SB_AW-1:0] fetched_sb;
  logic pop;

  assign pop = i_pop && buffer_valid_r[0];

  // Drop a request whose superblock is queued already. A request for the
  // superblock that leaves in the same cycle is dropped too, because that
  // walk reads the counts a cycle later and sees the change.
  always_comb begin
    for (int i = 0; i < PUSHES; i++) begin
      accept[i] = i_push_valid[i] && !pending_r[i_push_sb[i]] &&
          !(pop && (buffer_sb_r[0] == i_push_sb[i]));
    end
  end

  assign any_push = |accept;
  assign two_pushes = &accept;
  assign first_sb = accept[0] ? i_push_sb[0] : i_push_sb[1];
  assign second_sb = i_push_sb[1];
  assign second_address = write_position_r[SB_AW-1:1] + BANK_AW'(write_position_r[0]);

  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    for (int i = 0; i < PUSHES; i++) begin
      if (accept[i]) begin
        pending_set[i_push_sb[i]] = 1'b1;
      end
    end
    if (pop) begin
      pending_clear[buffer_sb_r[0]] = 1'b1;
    end
  end

  // Write the first request at the write position and the second after it
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (write_position_r[0] == 1'(b)) begin
        bank_we[b]    = any_push;
        bank_waddr[b] = write_position_r[SB_AW-1:1];
        bank_wdata[b] = first_sb;
      end else begin
        bank_we[b]    = two_pushes;
        bank_waddr[b] = second_address;
        bank_wdata[b] = second_sb;
      end
    end
  end

  // Fetch ahead while the buffer, with the entry in flight, has room
  assign buffer_used = BUFFER_W'(buffer_valid_r[0]) + BUFFER_W'(buffer_valid_r[1]) +
      BUFFER_W'(fetch_r) - BUFFER_W'(pop);
  assign fetch = (stored_r != '0) && (buffer_used < BUFFER_W'(BUFFER));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cfl_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SB_AW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (fetch && (read_position_r[0] == 1'(b))),
        .i_raddr(read_position_r[SB_AW-1:1]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b])
    );
  end

  assign fetched_sb = bank_rdata[fetch_bank_r];

  // Shift the buffer on a pop and append the fetched entry
  always_ff @(posedge i_clk) begin
    case ({
      pop, fetch_r
    })
      2'b01: begin
        if (!buffer_valid_r[0]) begin
          buffer_sb_r[0] <= fetched_sb;
        end else begin
          buffer_sb_r[1] <= fetched_sb;
        end
      end
      2'b10: begin
        buffer_sb_r[0] <= buffer_sb_r[1];
      end
      2'b11: begin
        if (buffer_valid_r[1]) begin
          buffer_sb_r[0] <= buffer_sb_r[1];
          buffer_sb_r[1] <= fetched_sb;
        end else begin
          buffer_sb_r[0] <= fetched_sb;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r        <= '0;
      write_position_r <= '0;
      read_position_r  <= '0;
      stored_r         <= '0;
      fetch_r          <= 1'b0;
      fetch_bank_r     <= 1'b0;
      buffer_valid_r   <= '0;
    end else begin
      pending_r <= (pending_r & ~pending_clear) | pending_set;

      // Storage
      write_position_r <= write_position_r + SB_AW'(accept[0]) + SB_AW'(accept[1]);
      if (fetch) begin
        read_position_r <= read_position_r + 1'b1;
      end
      stored_r <= stored_r + COUNT_W'(accept[0]) + COUNT_W'(accept[1]) - COUNT_W'(fetch);
      fetch_r <= fetch;
      fetch_bank_r <= read_position_r[0];

      // Buffer
      case ({
        pop, fetch_r
      })
        2'b01: begin
          if (!buffer_valid_r[0]) begin
            buffer_valid_r[0] <= 1'b1;
          end else begin
            buffer_valid_r[1] <= 1'b1;
          end
        end
        2'b10: begin
          buffer_valid_r <= {1'b0, buffer_valid_r[1]};
        end
        2'b11: begin
          buffer_valid_r <= {buffer_valid_r[1], 1'b1};
        end
        default: begin
        end
      endcase
    end
  end

  assign o_head_valid = buffer_valid_r[0];
  assign o_head_sb = buffer_sb_r[0];
  assign o_empty = (pending_r == '0);

`ifndef SYNTHESIS
  int queued_r;

  // Count the superblocks queued, in storage, in flight or in the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= 0;
    end else begin
      queued_r <= queued_r + int'(accept[0]) + int'(accept[1]) - int'(pop);
    end
  end

  // A superblock is queued at most once, so the queue never holds more than
  // one entry per superblock
  a_queued_matches_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) queued_r == $countones(
      pending_r
  ))
  else $error("cfl_gc_walkq: %0d entries queued for %0d flags", queued_r, $countones(pending_r));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) 32'(stored_r) + 32'(fetch_r) + 32'(buffer_valid_r[0]) + 32'(buffer_valid_r[1]) == queued_r &&
      queued_r <= SUPERBLOCKS)
  else $error("cfl_gc_walkq: %0d entries stored past %0d superblocks", queued_r, SUPERBLOCKS);

  a_buffer_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) buffer_valid_r[1] |-> buffer_valid_r[0])
  else $error("cfl_gc_walkq: second buffer entry without a first");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) fetch_r |-> !(buffer_valid_r[1] && !pop))
  else $error("cfl_gc_walkq: fetched entry with the buffer full");

  a_pushes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) &i_push_valid |-> i_push_sb[0] != i_push_sb[1])
  else $error("cfl_gc_walkq: two requests for superblock %0d in one cycle", i_push_sb[0]);

  a_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_head_valid |-> pending_r[o_head_sb])
  else $error("cfl_gc_walkq: head superblock %0d has no queued flag", o_head_sb);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_pop |-> o_head_valid)
  else $error("cfl_gc_walkq: pop of an empty queue");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !$isunknown(
      {i_push_valid, i_pop}
  ) && (!o_head_valid || !$isunknown(
      o_head_sb
  )))
  else $error("cfl_gc_walkq: unknown request or head");
`endif

endmodule
