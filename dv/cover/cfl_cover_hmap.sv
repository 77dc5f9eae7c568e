// Cover points of the host-held map
module cfl_cover_hmap (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hvr_valid,
    input logic i_hvr_ready,
    input logic i_hvr_rsp_valid,
    input logic i_exp_tvalid,
    input logic i_exp_tready,
    input logic i_exp_tlast,
    input logic i_rotate_valid,
    input logic i_rotate_ready
);

  localparam int VERIFY_COUNT_W = 8;

  logic [VERIFY_COUNT_W-1:0] verifies_r;
  logic                      exporting_r;
  logic                      beat_take;
  logic                      rotate_take;

  assign beat_take   = i_exp_tvalid && i_exp_tready;
  assign rotate_take = i_rotate_valid && i_rotate_ready;

  // Count verifies taken and not yet answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verifies_r <= '0;
    end else begin
      verifies_r <= verifies_r + VERIFY_COUNT_W'(i_hvr_valid && i_hvr_ready) -
          VERIFY_COUNT_W'(i_hvr_rsp_valid);
    end
  end

  // Mark an export between its first and last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exporting_r <= 1'b0;
    end else if (beat_take) begin
      exporting_r <= !i_exp_tlast;
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )); cp_rotate_export_in_flight :
  cover property (rotate_take && exporting_r);
  cp_rotate_verify_in_flight :
  cover property (rotate_take && (verifies_r != '0));

endmodule
