// Command hazard matrix
module cfl_cmd_hazard
  import cfl_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // New unit
    input logic [ENTRIES-1:0] i_insert_grant,
    input logic [  LBA_W-1:0] i_ins_lba,
    input logic               i_ins_writer,

    // Live units
    input  logic [ENTRIES-1:0][LBA_W-1:0] i_lba,
    input  logic [ENTRIES-1:0]            i_writer,
    input  logic [ENTRIES-1:0]            i_free,
    input  logic [ENTRIES-1:0]            i_waiting,
    input  logic [ENTRIES-1:0]            i_active,
    input  logic [ENTRIES-1:0]            i_completed,
    output logic [ENTRIES-1:0]            o_ordered
);

  logic [ENTRIES-1:0] dep_r   [ENTRIES];
  logic [ENTRIES-1:0] dep_nxt [ENTRIES];
  logic [ENTRIES-1:0] conflict;

  // Compare the new unit with every live unit
  // Completed units are left out because their effect is already visible.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      conflict[entry] = i_active[entry] && (i_lba[entry] == i_ins_lba)
          && (i_writer[entry] || i_ins_writer);
    end
  end

  // Update the dependency matrix
  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      dep_nxt[row] = dep_r[row] & ~i_completed;
      if (i_insert_grant[row]) begin
        dep_nxt[row] = conflict;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        dep_r[entry] <= '0;
      end
    end else begin
      dep_r <= dep_nxt;
    end
  end

  // Start a unit once every older conflicting unit has completed
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_ordered[entry] = dep_r[entry] == '0;
    end
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] dep_bad;
  logic [ENTRIES-1:0] order_bad;

  // Check every dependency against the entries it joins
  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      dep_bad[row]   = 1'b0;
      order_bad[row] = 1'b0;
      for (int column = 0; column < ENTRIES; column++) begin
        if (dep_r[row][column]) begin
          if ((row == column) || !i_waiting[row] || i_free[column]
              || dep_r[column][row] || (i_lba[row] != i_lba[column])
              || !(i_writer[row] || i_writer[column])) begin
            dep_bad[row] = 1'b1;
          end
        end
        if ((row != column) && i_active[row] && i_active[column] && !i_waiting[row]
            && !i_waiting[column] && (i_lba[row] == i_lba[column])
            && (i_writer[row] || i_writer[column])) begin
          order_bad[row] = 1'b1;
        end
      end
    end
  end

  property p_dep_consistent;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) dep_bad == '0;
  endproperty
  a_dep_consistent :
  assert property (p_dep_consistent);

  property p_conflicts_serialized;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) order_bad == '0;
  endproperty
  a_conflicts_serialized :
  assert property (p_conflicts_serialized);
`endif

endmodule
