// Map cache banks
module cfl_map_banks
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096,
    localparam int WORDS = SEG_ENTRIES / LANES,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_b_read,
    input  logic [SLOT_W-1:0]             i_b_slot,
    input  logic [WORD_W-1:0]             i_b_word,
    input  logic                          i_d_write,
    input  logic [SLOT_W-1:0]             i_d_slot,
    input  logic [WORD_W-1:0]             i_d_word,
    input  logic [BANK_W-1:0]             i_d_data,
    input  logic [SLOT_W-1:0]             i_c_slot,
    output logic [BANK_W-1:0]             o_c_rdata,
    input  logic                          i_fw_valid,
    input  logic [SLOT_W-1:0]             i_fw_slot,
    input  logic [WORD_W-1:0]             i_fw_word,
    input  logic [BANK_W-1:0]             i_fw_data,
    input  logic [ MSHRS-1:0]             i_clr_active,
    input  logic [ MSHRS-1:0]             i_clr_lost,
    input  logic [ MSHRS-1:0][WORD_W-1:0] i_clr_word,
    input  logic [ MSHRS-1:0][SLOT_W-1:0] i_clr_slot,
    input  logic                          i_st_read,
    input  logic [SLOT_W-1:0]             i_st_slot,
    input  logic [WORD_W-1:0]             i_st_word,
    output logic [BANK_W-1:0]             o_st_rdata
);

  localparam int SLOTS = CACHE_SLOTS;
  localparam logic [BANK_W-1:0] LOST_WORD = {LANES{ENTRY_LOST}};

  logic [SLOTS-1:0]             bank_en;
  logic [SLOTS-1:0]             bank_we;
  logic [SLOTS-1:0][WORD_W-1:0] bank_addr;
  logic [SLOTS-1:0][BANK_W-1:0] bank_wdata;
  logic [SLOTS-1:0][BANK_W-1:0] bank_rdata;

  // Fills, clears and eviction reads use a bank the pipeline has left. A
  // forced copy reads a bank between the pipeline's accesses. Within the
  // pipeline, stage D's write goes ahead of stage B's read.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic              clear;
      logic              clear_lost;
      logic [WORD_W-1:0] clear_word;
      clear      = 1'b0;
      clear_lost = 1'b0;
      clear_word = '0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_clr_active[mshr] && (i_clr_slot[mshr] == SLOT_W'(slot))) begin
          clear      = 1'b1;
          clear_lost = clear_lost | i_clr_lost[mshr];
          clear_word = clear_word | i_clr_word[mshr];
        end
      end

      bank_en[slot]    = 1'b0;
      bank_we[slot]    = 1'b0;
      bank_addr[slot]  = '0;
      bank_wdata[slot] = '0;
      if (i_fw_valid && (i_fw_slot == SLOT_W'(slot))) begin
        bank_en[slot]    = 1'b1;
        bank_we[slot]    = 1'b1;
        bank_addr[slot]  = i_fw_word;
        bank_wdata[slot] = i_fw_data;
      end else if (clear) begin
        bank_en[slot]    = 1'b1;
        bank_we[slot]    = 1'b1;
        bank_addr[slot]  = clear_word;
        bank_wdata[slot] = clear_lost ? LOST_WORD : '0;
      end else if (i_st_read && (i_st_slot == SLOT_W'(slot))) begin
        bank_en[slot]   = 1'b1;
        bank_addr[slot] = i_st_word;
      end else if (i_d_write && (i_d_slot == SLOT_W'(slot))) begin
        bank_en[slot]    = 1'b1;
        bank_we[slot]    = 1'b1;
        bank_addr[slot]  = i_d_word;
        bank_wdata[slot] = i_d_data;
      end else if (i_b_read && (i_b_slot == SLOT_W'(slot))) begin
        bank_en[slot]   = 1'b1;
        bank_addr[slot] = i_b_word;
      end

      // Keep the banks idle in reset, where the requests come from registers
      // not yet reset
      if (!i_rst_n) begin
        bank_en[slot] = 1'b0;
        bank_we[slot] = 1'b0;
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_bank
    cfl_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(BANK_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[slot]),
        .i_we   (bank_we[slot]),
        .i_addr (bank_addr[slot]),
        .i_wdata(bank_wdata[slot]),
        .o_rdata(bank_rdata[slot])
    );
  end

  assign o_c_rdata  = bank_rdata[i_c_slot];
  assign o_st_rdata = bank_rdata[i_st_slot];

`ifndef SYNTHESIS
  // One user per bank and cycle, apart from stage D's write over stage B's read
  logic [SLOTS-1:0] engine_use;
  logic [SLOTS-1:0] engine_multi;
  logic [SLOTS-1:0] pipe_use;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      int users;
      users = 0;
      if (i_fw_valid && (i_fw_slot == SLOT_W'(slot))) users++;
      if (i_st_read && (i_st_slot == SLOT_W'(slot))) users++;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_clr_active[mshr] && (i_clr_slot[mshr] == SLOT_W'(slot))) users++;
      end
      engine_use[slot] = users != 0;
      engine_multi[slot] = users > 1;
      pipe_use[slot] = (i_d_write && (i_d_slot == SLOT_W'(slot))) ||
          (i_b_read && (i_b_slot == SLOT_W'(slot)));
    end
  end

  a_engine_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) engine_multi == '0)
  else $error("cfl_map_banks: several fill engine accesses to one bank");

  a_bank_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (engine_use & pipe_use) == '0)
  else $error("cfl_map_banks: pipeline and fill engine share a bank");

  a_b_read_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_b_read && i_d_write |-> i_b_slot != i_d_slot)
  else $error("cfl_map_banks: stage B read during stage D write of slot %0d", i_b_slot);
`endif

endmodule
