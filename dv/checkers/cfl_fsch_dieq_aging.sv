// Die queue aging rule checker
module cfl_fsch_dieq_aging #(
    parameter int CLASSES = 5,
    parameter int CLASS_W = 3,
    parameter int AGING_W = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [AGING_W-1:0]              i_aging_limit,
    input logic [CLASSES-1:0]              i_waiting,
    input logic                            i_grant,
    input logic [CLASS_W-1:0]              i_grant_class,
    input logic [CLASSES-1:0][AGING_W-1:0] i_skip
);

  localparam logic [AGING_W-1:0] SKIP_MAX = '1;

  logic [CLASSES-1:0][AGING_W-1:0] skip_r;
  logic [CLASSES-1:0]              aged;
  logic                            aged_any;
  logic [CLASS_W-1:0]              choice;
  logic [CLASS_W-1:0]              choice_r;

  // Count the grants that pass over each waiting class, stopping at the largest value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= '0;
    end else begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        if (!i_waiting[class_index] || (i_grant && i_grant_class == CLASS_W'(class_index))) begin
          skip_r[class_index] <= '0;
        end else if (i_grant && skip_r[class_index] != SKIP_MAX) begin
          skip_r[class_index] <= skip_r[class_index] + 1'b1;
        end
      end
    end
  end

  // Choose the aged class with the largest count, ties and unaged work by class order
  always_comb begin
    aged_any = 1'b0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      aged[class_index] = i_waiting[class_index] && (skip_r[class_index] >= i_aging_limit);
      aged_any = aged_any || aged[class_index];
    end
    choice = '0;
    for (int class_index = CLASSES - 1; class_index >= 0; class_index--) begin
      if (aged_any ? aged[class_index]
              && ((skip_r[class_index] >= skip_r[choice]) || !aged[choice])
          : i_waiting[class_index]) begin
        choice = CLASS_W'(class_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    choice_r <= choice;
  end

  // Each property is a single clocked expression so that the formal tools
  // can read it as well as the simulators
  a_skip_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skip == skip_r);

  a_class_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grant && $past(
      i_rst_n
  )) || (i_grant_class == choice_r));

endmodule
