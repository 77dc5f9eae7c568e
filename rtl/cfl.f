rtl/cfl_pkg.sv
rtl/cfl_map_pkg.sv
rtl/cfl_hmap_pkg.sv
rtl/cfl_ram_sp.sv
rtl/cfl_ram_1r1w.sv
rtl/cfl_fifo.sv
rtl/cfl_cmd_arb.sv
rtl/cfl_cmd_encode.sv
rtl/cfl_cmd_issue.sv
rtl/cfl_cmd_hazard.sv
rtl/cfl_cmd_read.sv
rtl/cfl_cmd_retire.sv
rtl/cfl_cmd_verify.sv
rtl/cfl_cmd_units.sv
rtl/cfl_cmd_split.sv
rtl/cfl_cmd_pad.sv
rtl/cfl_cmd_respond.sv
rtl/cfl_cmd_cam.sv
rtl/cfl_cmd.sv
rtl/cfl_map_banks.sv
rtl/cfl_map_dir.sv
rtl/cfl_map_epoch.sv
rtl/cfl_map_fill.sv
rtl/cfl_map_intake.sv
rtl/cfl_map_mshr.sv
rtl/cfl_map_pipe.sv
rtl/cfl_map_resp.sv
rtl/cfl_map_slots.sv
rtl/cfl_map_waiters.sv
rtl/cfl_map_wbt.sv
rtl/cfl_map_store.sv
rtl/cfl_map_skid.sv
rtl/cfl_map.sv
rtl/cfl_alloc_mout.sv
rtl/cfl_alloc_p2l.sv
rtl/cfl_alloc_prog.sv
rtl/cfl_alloc_count.sv
rtl/cfl_alloc_sb.sv
rtl/cfl_alloc_stream.sv
rtl/cfl_alloc_wbuf.sv
rtl/cfl_alloc_mpage.sv
rtl/cfl_alloc_track.sv
rtl/cfl_alloc_done.sv
rtl/cfl_alloc_place.sv
rtl/cfl_alloc.sv
rtl/cfl_fsch_dieq.sv
rtl/cfl_fsch_hdone.sv
rtl/cfl_fsch_idfree.sv
rtl/cfl_fsch_mergeq.sv
rtl/cfl_fsch_optab.sv
rtl/cfl_fsch.sv
rtl/cfl_gc_freelist.sv
rtl/cfl_gc_bank.sv
rtl/cfl_gc_check.sv
rtl/cfl_gc_read.sv
rtl/cfl_gc_commit.sv
rtl/cfl_gc_pend.sv
rtl/cfl_gc_walk.sv
rtl/cfl_gc_release.sv
rtl/cfl_gc_engine.sv
rtl/cfl_gc_tree.sv
rtl/cfl_gc_walkq.sv
rtl/cfl_gc_retireq.sv
rtl/cfl_gc_pace.sv
rtl/cfl_gc_select.sv
rtl/cfl_gc.sv
rtl/cfl_hmap_sha.sv
rtl/cfl_hmap_mac.sv
rtl/cfl_hmap_cam.sv
rtl/cfl_hmap_dirty.sv
rtl/cfl_hmap_verify.sv
rtl/cfl_hmap_export.sv
rtl/cfl_hmap.sv
rtl/cfl_csr.sv
rtl/cfl_top.sv
