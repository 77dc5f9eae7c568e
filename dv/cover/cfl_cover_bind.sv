// Cover point binds

// Host ports
bind cfl_top cfl_cover_host u_cover_host (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd_ready(o_cmd_ready),
    .i_cmd_tag  (i_cmd.tag),
    .i_rsp_valid(o_rsp_valid),
    .i_rsp_ready(i_rsp_ready),
    .i_rsp_tag  (o_rsp.tag)
);

// Counter events and status
bind cfl_csr cfl_cover_csr u_cover_csr (
    .i_clk                   (i_clk),
    .i_rst_n                 (i_rst_n),
    .i_evt_fallback_tag      (i_evt_fallback_tag),
    .i_evt_fallback_subregion(i_evt_fallback_subregion),
    .i_evt_fallback_dirty    (i_evt_fallback_dirty),
    .i_evt_fallback_oob      (i_evt_fallback_oob),
    .i_evt_fallback_type     (i_evt_fallback_type),
    .i_evt_fallback_disabled (i_evt_fallback_disabled),
    .i_evt_gc_cas_fail       (i_evt_gc_cas_fail),
    .i_evt_erase_fail        (i_evt_erase_fail),
    .i_evt_retired           (i_evt_retired),
    .i_read_only             (i_read_only),
    .i_map_loss              (i_map_loss)
);

// Program failures by stream, from the allocator's own stream numbers
bind cfl_alloc_place cfl_cover_alloc #(
    .HOST_STREAM(HOST_STREAM),
    .GC_STREAM  (GC_STREAM),
    .COLD_STREAM(COLD_STREAM),
    .MAP_STREAM (MAP_STREAM)
) u_cover_alloc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fail_valid (i_fail_valid),
    .i_fail_stream(i_fail_stream)
);

// Writeback table
bind cfl_map_wbt cfl_cover_map u_cover_map (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_free_valid(o_free_valid)
);

// Wear leveling
bind cfl_gc_select cfl_cover_gc u_cover_gc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wear_victim(o_victim_valid && (o_victim_kind == KIND_WEAR))
);

// Pacing
bind cfl_gc_pace cfl_cover_pace u_cover_pace (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_gc_work (i_gc_active),
    .i_pool_low(i_free_count <= POOL_W'(i_gc_low)),
    .i_hold    (o_hold)
);

// Key rotation
bind cfl_hmap cfl_cover_hmap u_cover_hmap (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_hvr_valid    (i_hvr_valid),
    .i_hvr_ready    (o_hvr_ready),
    .i_hvr_rsp_valid(o_hvr_rsp_valid),
    .i_exp_tvalid   (o_exp_tvalid),
    .i_exp_tready   (i_exp_tready),
    .i_exp_tlast    (o_exp_tlast),
    .i_rotate_valid (i_rotate_valid),
    .i_rotate_ready (o_rotate_ready)
);
