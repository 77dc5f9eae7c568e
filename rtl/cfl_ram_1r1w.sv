// One-read one-write RAM wrapper
module cfl_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Macro shapes
  localparam int KIND_64X64 = 0;
  localparam int KIND_128X64 = 1;

`ifdef CFL_ASAP7_MACROS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (DEPTH < 2) begin : g_bad_depth
    $error("cfl_ram_1r1w needs DEPTH of at least 2");
  end

  if (!USE_MACROS) begin : g_array

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read before write, so a read of the address being written sees old data
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        // A read past a depth short of a power of two returns zero
        rdata_r <= (32'(i_raddr) < DEPTH) ? mem_r[i_raddr] : '0;
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // Only the register-file macros read and write in one cycle, so every
    // tiled 1R1W array is built from them. The 32x46 shape never holds more
    // than the flop limit and is not used.
    localparam int KIND = (DEPTH <= 64) ? KIND_64X64 : KIND_128X64;
    localparam int MACRO_DEPTH = (KIND == KIND_64X64) ? 64 : 128;
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLS * MACRO_WIDTH;

    logic [ROW_W+MACRO_ADDR_W-1:0] raddr_padded;
    logic [ROW_W+MACRO_ADDR_W-1:0] waddr_padded;
    logic [MACRO_ADDR_W-1:0] read_word;
    logic [MACRO_ADDR_W-1:0] write_word;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_r;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    // Columns past WIDTH and rows past ROWS are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2**ROW_W-1:0][PADDED_WIDTH-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Widen address and data to the tiled shape
    always_comb begin
      raddr_padded = '0;
      raddr_padded[ADDR_W-1:0] = i_raddr;
      waddr_padded = '0;
      waddr_padded[ADDR_W-1:0] = i_waddr;
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = i_wdata;
    end

    // Split both addresses into macro row and word
    assign read_word  = raddr_padded[MACRO_ADDR_W-1:0];
    assign write_word = waddr_padded[MACRO_ADDR_W-1:0];
    assign read_row   = raddr_padded[MACRO_ADDR_W+:ROW_W];
    assign write_row  = waddr_padded[MACRO_ADDR_W+:ROW_W];

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && (read_row == ROW_W'(r));
      assign row_we = i_we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (read_word),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (write_word),
              .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (read_word),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (write_word),
              .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Tie off the rows that a depth short of a power of two leaves out
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    // Steer the row of the last read to the output
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Address range
  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("cfl_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);

  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("cfl_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);

  // Known addresses
  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr))
  else $error("cfl_ram_1r1w: unknown read address");

  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr))
  else $error("cfl_ram_1r1w: unknown write address");
`endif

endmodule
