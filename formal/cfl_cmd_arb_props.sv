// Round-robin arbiter properties
module cfl_cmd_arb_props #(
    parameter int REQUESTERS = 5,
    localparam int COUNT_W = $clog2(REQUESTERS) + 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [REQUESTERS-1:0] i_request,
    input logic                  i_advance
);

  logic                               valid;
  logic [REQUESTERS-1:0]              grant;
  logic [REQUESTERS-1:0]              request_r;
  logic [REQUESTERS-1:0][COUNT_W-1:0] passed_r;
  logic                               started_r = 1'b0;

  cfl_cmd_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_advance(i_advance),
      .o_valid  (valid),
      .o_grant  (grant)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Count the grants taken by others while a requester waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r  <= '0;
      request_r <= '0;
    end else begin
      request_r <= i_request & ~(grant &{REQUESTERS{i_advance}});
      for (int index = 0; index < REQUESTERS; index++) begin
        if (!i_request[index] || (i_advance && grant[index])) begin
          passed_r[index] <= '0;
        end else if (i_advance && valid) begin
          passed_r[index] <= passed_r[index] + 1'b1;
        end
      end
    end
  end

  // A request holds until it is granted
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (started_r && i_rst_n) begin
      assume ((request_r & ~i_request) == '0);
    end
  end

  // One grant, to a requester, and every requester within one turn of the others
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (valid == (i_request != '0));
      assert (!valid || (grant != '0 && (grant & (grant - 1'b1)) == '0));
      assert ((grant & ~i_request) == '0);
      for (int index = 0; index < REQUESTERS; index++) begin
        assert (passed_r[index] < COUNT_W'(REQUESTERS));
      end
    end
  end

endmodule
