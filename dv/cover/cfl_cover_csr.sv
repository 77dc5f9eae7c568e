// Cover points of the counter events and status
module cfl_cover_csr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_evt_fallback_tag,
    input logic i_evt_fallback_subregion,
    input logic i_evt_fallback_dirty,
    input logic i_evt_fallback_oob,
    input logic i_evt_fallback_type,
    input logic i_evt_fallback_disabled,
    input logic i_evt_gc_cas_fail,
    input logic i_evt_erase_fail,
    input logic i_evt_retired,
    input logic i_read_only,
    input logic i_map_loss
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || $sampled(
      !i_rst_n
  ));

  // Fallback reasons of a host-mapped read
  cp_fallback_tag :
  cover property (i_evt_fallback_tag);
  cp_fallback_subregion :
  cover property (i_evt_fallback_subregion);
  cp_fallback_dirty :
  cover property (i_evt_fallback_dirty);
  cp_fallback_oob :
  cover property (i_evt_fallback_oob);
  cp_fallback_type :
  cover property (i_evt_fallback_type);
  cp_fallback_disabled :
  cover property (i_evt_fallback_disabled);

  // GC and failures
  cp_gc_cas_fail :
  cover property (i_evt_gc_cas_fail);
  cp_erase_fail :
  cover property (i_evt_erase_fail);
  cp_retired :
  cover property (i_evt_retired);

  // Status changes seen after the sweep
  cp_read_only_entry :
  cover property (!i_read_only ##1 i_read_only);
  cp_map_loss :
  cover property (!i_map_loss ##1 i_map_loss);

endmodule
