// Subregion slot CAM
module cfl_hmap_cam
  import cfl_pkg::*;
  import cfl_hmap_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [   HM_SLOTS-1:0]                  i_active,
    input  logic [   HM_SLOTS-1:0][SUBREGION_W-1:0] i_subregion,
    input  logic [SUBREGION_W-1:0]                  i_key,
    output logic                                    o_hit,
    output logic [     SLOT_W-1:0]                  o_slot
);

  logic [HM_SLOTS-1:0] match;

  // Compare every active slot
  always_comb begin
    for (int slot = 0; slot < HM_SLOTS; slot++) begin
      match[slot] = i_active[slot] && (i_subregion[slot] == i_key);
    end
  end

  // Encode the one match by OR of indices
  always_comb begin
    o_slot = '0;
    for (int slot = 0; slot < HM_SLOTS; slot++) begin
      if (match[slot]) begin
        o_slot = o_slot | SLOT_W'(slot);
      end
    end
  end

  assign o_hit = |match;

`ifndef SYNTHESIS
  // An active subregion holds one slot at most
  a_match_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !$isunknown(
      i_key
  ) |-> $onehot0(
      match
  ))
  else $error("cfl_hmap_cam: subregion %0d held by more than one slot", i_key);
`endif

endmodule
