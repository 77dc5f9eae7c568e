// Map page fill and bank clear
module cfl_map_fill
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096,
    localparam int WORDS = SEG_ENTRIES / LANES,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_enable,
    input  logic                                    i_flash_live,
    input  logic                                    i_min_tvalid,
    output logic                                    o_min_tready,
    input  logic      [     BEAT_W-1:0]             i_min_tdata,
    input  logic                                    i_min_tlast,
    input  logic      [META_SLOT_W-1:0]             i_min_tid,
    output logic                                    o_gsum_valid,
    input  logic                                    i_gsum_ready,
    output logic      [     BEAT_W-1:0]             o_gsum_data,
    output logic                                    o_gsum_last,
    output logic      [META_SLOT_W-1:0]             o_gsum_mslot,
    input  logic                                    i_arm_valid,
    input  logic      [     MSHR_W-1:0]             i_arm_mshr,
    input  logic                                    i_clear_valid,
    input  logic      [     MSHR_W-1:0]             i_clear_mshr,
    input  logic                                    i_mrd_done_valid,
    input  mrd_done_t                               i_mrd_done,
    input  logic      [      MSHRS-1:0][SLOT_W-1:0] i_mshr_slot,
    output logic      [      MSHRS-1:0]             o_complete,
    output logic                                    o_fw_valid,
    output logic      [     SLOT_W-1:0]             o_fw_slot,
    output logic      [     WORD_W-1:0]             o_fw_word,
    output logic      [     BANK_W-1:0]             o_fw_data,
    output logic      [      MSHRS-1:0]             o_clr_active,
    output logic      [      MSHRS-1:0]             o_clr_lost,
    output logic      [      MSHRS-1:0][WORD_W-1:0] o_clr_word,
    output logic                                    o_map_loss,
    input  logic                                    i_clear_map_loss,
    output logic                                    o_drop
);

  localparam int BEATS = 2 * WORDS;
  localparam int COUNT_W = WORD_W + 2;
  localparam int GSUM_DEPTH = 2;

  localparam int MODES = 3;
  localparam int MODE_W = $clog2(MODES);
  localparam int GSUM_COUNT_W = $clog2(GSUM_DEPTH + 1);

  typedef enum logic [MODE_W-1:0] {
    MODE_IDLE,
    MODE_FILL,
    MODE_CLEAR
  } mode_e;

  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic                   last;
    logic [META_SLOT_W-1:0] mslot;
  } gsum_beat_t;

  mode_e      [       MSHRS-1:0]              mode_r;
  logic       [       MSHRS-1:0][COUNT_W-1:0] count_r;
  logic       [       MSHRS-1:0]              lost_r;
  logic       [       MSHRS-1:0][ BEAT_W-1:0] low_r;

  logic                                       fw_valid_r;
  logic       [      SLOT_W-1:0]              fw_slot_r;
  logic       [      WORD_W-1:0]              fw_word_r;
  logic       [      BANK_W-1:0]              fw_data_r;

  logic                                       done_valid_r;
  logic       [      MSHR_W-1:0]              done_mshr_r;
  logic                                       done_fail_r;
  logic                                       done_ok;
  logic                                       done_lose;
  logic                                       map_loss_r;

  logic                                       summary_beat;
  logic                                       forward;
  logic                                       transfer;
  logic                                       gsum_push;
  logic                                       gsum_pop;
  logic                                       gsum_room;

  // Summary beat buffer
  gsum_beat_t [  GSUM_DEPTH-1:0]              gsum_r;
  logic                                       gsum_head_r;
  logic                                       gsum_tail_r;
  logic       [GSUM_COUNT_W-1:0]              gsum_count_r;
  logic                                       beat_take;
  logic       [      MSHR_W-1:0]              beat_mshr;
  logic       [     COUNT_W-1:0]              beat_count;

  // Summary beats of the GC slots go on to the collector once the flash
  // side is live, and wait for room there. Every other beat is taken at
  // once, and only a beat for a fill in progress is kept.
  assign summary_beat = (i_min_tid == META_SLOT_W'(MSLOT_GC_SUMMARY_BASE)) ||
      (i_min_tid == META_SLOT_W'(MSLOT_GC_SUMMARY_BASE + 1));
  assign forward = summary_beat && i_flash_live;
  assign o_min_tready = i_enable && (!forward || gsum_room);
  assign transfer = i_min_tvalid && o_min_tready;
  assign gsum_push = transfer && forward;

  assign beat_mshr = i_min_tid[MSHR_W-1:0];
  assign beat_count = count_r[beat_mshr];
  assign beat_take = transfer && i_flash_live &&
      (i_min_tid < META_SLOT_W'(MSLOT_MSHR_BASE + MSHRS)) &&
      (mode_r[beat_mshr] == MODE_FILL) && (beat_count < COUNT_W'(BEATS));

  // Count every beat taken but neither kept nor forwarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop <= 1'b0;
    end else begin
      o_drop <= transfer && !beat_take && !forward;
    end
  end

  // Forward summary beats through two entries, so that they flow at one a
  // cycle behind a registered ready
  assign gsum_pop  = o_gsum_valid && i_gsum_ready;
  assign gsum_room = gsum_count_r < GSUM_COUNT_W'(GSUM_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gsum_head_r  <= 1'b0;
      gsum_tail_r  <= 1'b0;
      gsum_count_r <= '0;
    end else begin
      if (gsum_push) begin
        gsum_tail_r <= !gsum_tail_r;
      end
      if (gsum_pop) begin
        gsum_head_r <= !gsum_head_r;
      end
      gsum_count_r <= gsum_count_r + GSUM_COUNT_W'(gsum_push) - GSUM_COUNT_W'(gsum_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (gsum_push) begin
      gsum_r[gsum_tail_r].data  <= i_min_tdata;
      gsum_r[gsum_tail_r].last  <= i_min_tlast;
      gsum_r[gsum_tail_r].mslot <= i_min_tid;
    end
  end

  assign o_gsum_valid = gsum_count_r != '0;
  assign o_gsum_data = gsum_r[gsum_head_r].data;
  assign o_gsum_last = gsum_r[gsum_head_r].last;
  assign o_gsum_mslot = gsum_r[gsum_head_r].mslot;

  // Judge the completion a cycle late, after the last beat has landed
  assign done_ok = done_valid_r && (mode_r[done_mshr_r] == MODE_FILL) && !done_fail_r &&
      (count_r[done_mshr_r] == COUNT_W'(BEATS));
  assign done_lose = done_valid_r && (mode_r[done_mshr_r] == MODE_FILL) && !done_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_mshr_r  <= '0;
      done_fail_r  <= 1'b0;
    end else begin
      done_valid_r <= i_mrd_done_valid &&
          (i_mrd_done.mslot < META_SLOT_W'(MSLOT_MSHR_BASE + MSHRS));
      done_mshr_r <= i_mrd_done.mslot[MSHR_W-1:0];
      done_fail_r <= i_mrd_done.fail;
    end
  end

  // Complete a fill, or the last word of a clear
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      o_complete[mshr] = (done_ok && (done_mshr_r == MSHR_W'(mshr))) ||
          ((mode_r[mshr] == MODE_CLEAR) && (count_r[mshr] == COUNT_W'(WORDS - 1)));
      o_clr_active[mshr] = mode_r[mshr] == MODE_CLEAR;
      o_clr_lost[mshr] = lost_r[mshr];
      o_clr_word[mshr] = count_r[mshr][WORD_W-1:0];
    end
  end

  // Per-MSHR fill state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r  <= {MSHRS{MODE_IDLE}};
      count_r <= '0;
      lost_r  <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_arm_valid && (i_arm_mshr == MSHR_W'(mshr))) begin
          mode_r[mshr]  <= MODE_FILL;
          count_r[mshr] <= '0;
          lost_r[mshr]  <= 1'b0;
        end else if (i_clear_valid && (i_clear_mshr == MSHR_W'(mshr))) begin
          mode_r[mshr]  <= MODE_CLEAR;
          count_r[mshr] <= '0;
          lost_r[mshr]  <= 1'b0;
        end else if (done_lose && (done_mshr_r == MSHR_W'(mshr))) begin
          mode_r[mshr]  <= MODE_CLEAR;
          count_r[mshr] <= '0;
          lost_r[mshr]  <= 1'b1;
        end else if (o_complete[mshr]) begin
          mode_r[mshr] <= MODE_IDLE;
        end else if (mode_r[mshr] == MODE_CLEAR) begin
          count_r[mshr] <= count_r[mshr] + COUNT_W'(1);
        end else if (beat_take && (beat_mshr == MSHR_W'(mshr))) begin
          count_r[mshr] <= count_r[mshr] + COUNT_W'(1);
        end
      end
    end
  end

  // Pair beats into bank words, low half first
  always_ff @(posedge i_clk) begin
    if (beat_take && !beat_count[0]) begin
      low_r[beat_mshr] <= i_min_tdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_valid_r <= 1'b0;
    end else begin
      fw_valid_r <= beat_take && beat_count[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && beat_count[0]) begin
      fw_slot_r <= i_mshr_slot[beat_mshr];
      fw_word_r <= beat_count[WORD_W:1];
      fw_data_r <= {i_min_tdata, low_r[beat_mshr]};
    end
  end

  assign o_fw_valid = fw_valid_r;
  assign o_fw_slot  = fw_slot_r;
  assign o_fw_word  = fw_word_r;
  assign o_fw_data  = fw_data_r;

  // Sticky map loss
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_loss_r <= 1'b0;
    end else if (done_lose) begin
      map_loss_r <= 1'b1;
    end else if (i_clear_map_loss) begin
      map_loss_r <= 1'b0;
    end
  end

  assign o_map_loss = map_loss_r;

`ifndef SYNTHESIS
  // Summary beats hold until the collector takes them
  a_gsum_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gsum_valid && !i_gsum_ready |=> o_gsum_valid && $stable(
      {o_gsum_data, o_gsum_last, o_gsum_mslot}
  ))
  else $error("cfl_map_fill: summary beat changed before it was taken");

  // A full page ends with tlast. A page short of beats is legal and fails its fill.
  a_tlast_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) beat_take && (beat_count == COUNT_W'(BEATS - 1)) |-> i_min_tlast)
  else
    $error("cfl_map_fill: tlast %0d on beat %0d of MSHR %0d", i_min_tlast, beat_count, beat_mshr);

  // Starts only reach an idle MSHR
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_arm_valid |-> mode_r[i_arm_mshr] == MODE_IDLE)
  else $error("cfl_map_fill: map read armed for busy MSHR %0d", i_arm_mshr);

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_clear_valid |-> mode_r[i_clear_mshr] == MODE_IDLE)
  else $error("cfl_map_fill: clear started for busy MSHR %0d", i_clear_mshr);

  // Completions name a fill in progress
  a_done_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) done_valid_r |-> mode_r[done_mshr_r] == MODE_FILL)
  else $error("cfl_map_fill: map read completion for MSHR %0d with no fill", done_mshr_r);

`endif

endmodule
