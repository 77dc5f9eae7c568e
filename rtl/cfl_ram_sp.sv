// Single-port RAM wrapper
module cfl_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Macro shapes
  localparam int KIND_2048X39 = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_64X256 = 2;
  localparam int KIND_128X64 = 3;
  localparam int KIND_256X32 = 4;

`ifdef CFL_ASAP7_MACROS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (DEPTH < 2) begin : g_bad_depth
    $error("cfl_ram_sp needs DEPTH of at least 2");
  end

  if (!USE_MACROS) begin : g_array

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        // A read past a depth short of a power of two returns zero
        rdata_r <= (32'(i_addr) < DEPTH) ? mem_r[i_addr] : '0;
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // Pick the macro by shape: wide words go to the 256-bit macros, deep
    // narrow arrays to the 2048-word macro, the rest to 64 or 32 bits.
    localparam int KIND = (WIDTH > 64) ? ((DEPTH <= 64) ? KIND_64X256 : KIND_256X256) :
                          (DEPTH >= 2048) ? KIND_2048X39 :
                          (WIDTH > 32) ? KIND_128X64 : KIND_256X32;
    localparam int MACRO_DEPTH = (KIND == KIND_2048X39) ? 2048 :
                                 (KIND == KIND_64X256) ? 64 :
                                 (KIND == KIND_128X64) ? 128 : 256;
    localparam int MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 :
                                 (KIND == KIND_128X64) ? 64 :
                                 (KIND == KIND_256X32) ? 32 : 256;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLS * MACRO_WIDTH;

    logic [ROW_W+MACRO_ADDR_W-1:0] addr_padded;
    logic [MACRO_ADDR_W-1:0] word_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_r;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    // Columns past WIDTH and rows past ROWS are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2**ROW_W-1:0][PADDED_WIDTH-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Widen address and data to the tiled shape
    always_comb begin
      addr_padded = '0;
      addr_padded[ADDR_W-1:0] = i_addr;
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = i_wdata;
    end

    // Split the address into macro row and word
    assign word_addr = addr_padded[MACRO_ADDR_W-1:0];
    assign row = addr_padded[MACRO_ADDR_W+:ROW_W];

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(word_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(word_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(word_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(word_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(word_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Tie off the rows that a depth short of a power of two leaves out
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    // Steer the row of the last read to the output. The macros hold their
    // output between reads, so the data holds too.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Address range
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("cfl_ram_sp: address %0d past depth %0d", i_addr, DEPTH);

  // Known controls
  a_controls_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("cfl_ram_sp: unknown write or address");
`endif

endmodule
