// Host read done queue
module cfl_fsch_hdone
  import cfl_pkg::*;
#(
    parameter int DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [UNITS_PER_PAGE-1:0]            i_mask,
    input logic [UNITS_PER_PAGE-1:0][UID_W-1:0] i_uid,
    input logic [UNITS_PER_PAGE-1:0]            i_fail,
    input oob_t [UNITS_PER_PAGE-1:0]            i_oob,

    output logic      o_done_valid,
    output hrd_done_t o_done
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ADD_W = $clog2(UNITS_PER_PAGE + 1);

  hrd_done_t [DEPTH-1:0] data_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  hrd_done_t [UNITS_PER_PAGE-1:0] packed_unit;
  logic [ADD_W-1:0] added;
  logic pop;

  // Pack the units of the beat to the front
  always_comb begin
    packed_unit = '0;
    added = '0;
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      if (i_mask[unit]) begin
        packed_unit[added].uid = i_uid[unit];
        packed_unit[added].fail = i_fail[unit];
        packed_unit[added].oob = i_oob[unit];
        added = added + 1'b1;
      end
    end
  end

  assign pop = (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r     <= '0;
      wr_ptr_r     <= '0;
      count_r      <= '0;
      o_done_valid <= 1'b0;
    end else begin
      rd_ptr_r     <= rd_ptr_r + PTR_W'(pop);
      wr_ptr_r     <= wr_ptr_r + PTR_W'(added);
      count_r      <= count_r + COUNT_W'(added) - COUNT_W'(pop);
      o_done_valid <= pop;
    end
  end

  // Store up to one plane page of units per cycle
  always_ff @(posedge i_clk) begin
    for (int unit = 0; unit < UNITS_PER_PAGE; unit++) begin
      if (ADD_W'(unit) < added) begin
        data_r[wr_ptr_r+PTR_W'(unit)] <= packed_unit[unit];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      o_done <= data_r[rd_ptr_r];
    end
  end

`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) int'(count_r) + int'(added) <= DEPTH + int'(pop));
`endif

endmodule
