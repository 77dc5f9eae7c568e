// Operation ID free list properties
module cfl_fsch_idfree_props #(
    parameter int COUNT = 6,
    parameter int WIDTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_alloc,
    input logic             i_free,
    input logic [WIDTH-1:0] i_free_id
);

  logic [WIDTH-1:0] id;
  logic             any;
  logic [COUNT-1:0] held_r;
  logic             started_r = 1'b0;

  cfl_fsch_idfree #(
      .COUNT(COUNT),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_alloc  (i_alloc),
      .o_id     (id),
      .o_any    (any),
      .i_free   (i_free),
      .i_free_id(i_free_id)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Track the IDs in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (i_alloc) begin
        held_r[id] <= 1'b1;
      end
      if (i_free) begin
        held_r[i_free_id] <= 1'b0;
      end
    end
  end

  // Allocate only when an ID is offered, free only IDs in flight
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_alloc || any);
      assume (!i_free || (int'(i_free_id) < COUNT && held_r[i_free_id]));
    end
  end

  // An ID goes to one operation at a time, and every freed ID can be had again
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (!i_alloc || (int'(id) < COUNT && !held_r[id]));
      assert (any == !(&held_r));
    end
  end

endmodule
