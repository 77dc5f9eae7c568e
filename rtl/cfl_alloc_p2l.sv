// P2L buffer and summary read-out
module cfl_alloc_p2l
  import cfl_pkg::*;
#(
    parameter  int STREAM   = 0,
    localparam int OFFSET_W = $clog2(SUMMARY_WORDS),
    localparam int WORD_W   = BEAT_W * SUMMARY_BEATS / SUMMARY_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // One word per placed unit
    input logic                i_write,
    input logic [OFFSET_W-1:0] i_write_offset,
    input logic [  WORD_W-1:0] i_write_word,

    // Summary read-out
    input  logic                i_start,
    input  logic [OFFSET_W-1:0] i_start_position,
    input  logic [  WORD_W-1:0] i_start_word,
    output logic                o_reading,
    output logic                o_summary_valid,
    input  logic                i_summary_ready,
    output logic [  BEAT_W-1:0] o_summary_data,
    output logic                o_summary_last
);

  localparam int BANKS = BEAT_W / WORD_W;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = SUMMARY_WORDS / BANKS;
  localparam int BEAT_INDEX_W = $clog2(SUMMARY_BEATS);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH) + 1;
  localparam logic [WORD_W-1:0] WORD_PAST_END = {OOB_SUMMARY, (WORD_W - $bits(OOB_SUMMARY))'(0)};

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
  } summary_beat_t;

  logic write_r;
  logic [OFFSET_W-1:0] write_offset_r;
  logic [WORD_W-1:0] write_word_r;
  logic reading_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  logic [OFFSET_W-1:0] position_r;
  logic [WORD_W-1:0] word_r;
  logic fetch;
  logic fetch_valid_r;
  logic [BEAT_INDEX_W-1:0] fetch_beat_r;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;
  summary_beat_t beat;
  summary_beat_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_PTR_W-1:0] queue_count;
  logic pop;

  // Register writes so that the placement choice has a whole cycle. The read-out
  // starts a cycle after the summary is placed and still sees the last word.
  always_ff @(posedge i_clk) begin
    write_offset_r <= i_write_offset;
    write_word_r   <= i_write_word;
  end

  // Four banks so that one beat is read per cycle
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cfl_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_p2l_ram (
        .i_clk  (i_clk),
        .i_re   (fetch),
        .i_raddr(beat_r),
        .o_rdata(bank_rdata[b]),
        .i_we   (write_r && (write_offset_r[BANK_W-1:0] == BANK_W'(b))),
        .i_waddr(write_offset_r[OFFSET_W-1:BANK_W]),
        .i_wdata(write_word_r)
    );
  end

  // Read beats ahead of a short queue
  assign queue_count = queue_wr_r - queue_rd_r;
  assign fetch = reading_r && ((int'(queue_count) + int'(fetch_valid_r)) < QUEUE_DEPTH);
  assign pop = o_summary_valid && i_summary_ready;
  assign o_reading = reading_r;
  assign o_summary_valid = queue_count != '0;
  assign o_summary_data = queue_r[queue_rd_r[QUEUE_PTR_W-2:0]].data;
  assign o_summary_last = queue_r[queue_rd_r[QUEUE_PTR_W-2:0]].last;

  // Fill the summary's own word, word 1,023 and positions past the superblock
  always_comb begin
    logic [OFFSET_W-1:0] word_index;
    beat.last = fetch_beat_r == BEAT_INDEX_W'(SUMMARY_BEATS - 1);
    for (int j = 0; j < BANKS; j++) begin
      word_index = {fetch_beat_r, BANK_W'(j)};
      if (word_index == '1 || word_index == position_r) begin
        beat.data[WORD_W*j+:WORD_W] = word_r;
      end else if (word_index > position_r) begin
        beat.data[WORD_W*j+:WORD_W] = WORD_PAST_END;
      end else begin
        beat.data[WORD_W*j+:WORD_W] = bank_rdata[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r) begin
      queue_r[queue_wr_r[QUEUE_PTR_W-2:0]] <= beat;
    end
    if (fetch) begin
      fetch_beat_r <= beat_r;
    end
    if (i_start) begin
      position_r <= i_start_position;
      word_r     <= i_start_word;
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r       <= 1'b0;
      reading_r     <= 1'b0;
      beat_r        <= '0;
      fetch_valid_r <= 1'b0;
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
    end else begin
      write_r <= i_write;
      if (i_start) begin
        reading_r <= 1'b1;
        beat_r    <= '0;
      end else if (fetch) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == BEAT_INDEX_W'(SUMMARY_BEATS - 1)) begin
          reading_r <= 1'b0;
        end
      end
      fetch_valid_r <= fetch;
      queue_wr_r <= queue_wr_r + QUEUE_PTR_W'(fetch_valid_r);
      queue_rd_r <= queue_rd_r + QUEUE_PTR_W'(pop);
    end
  end

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(queue_count) <= QUEUE_DEPTH)
  else $error("cfl_alloc_p2l %0d: summary queue overflow", STREAM);

  a_no_write_while_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) reading_r |-> !i_write && !write_r)
  else $error("cfl_alloc_p2l %0d: P2L write during summary read", STREAM);

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start |-> !reading_r && queue_count == '0)
  else $error("cfl_alloc_p2l %0d: summary started while the last one is out", STREAM);

  a_summary_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_summary_valid && !i_summary_ready |=> o_summary_valid && $stable(
      o_summary_data
  ) && $stable(
      o_summary_last
  ))
  else $error("cfl_alloc_p2l %0d: summary beat changed before it was taken", STREAM);
`endif

endmodule
