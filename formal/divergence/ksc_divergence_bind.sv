// Divergence property binding

`ifdef FORMAL
bind ksc_divergence ksc_divergence_props #(
    .Slots(2)
) u_reconv_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .warp_init_i  (warp_init_i),
    .pick_i       (pick),
    .cmd_i        (cmd),
    .stage_valid_i(stage_q.valid),
    .stage_slot_i (stage_q.slot),
    .push_i       (ram_wr_en),
    .active_i     (active),
    .depth_i      (depth),
    .update_i     (update)
);
`else
bind ksc_divergence ksc_divergence_props u_reconv_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .warp_init_i  (warp_init_i),
    .pick_i       (pick),
    .cmd_i        (cmd),
    .stage_valid_i(stage_q.valid),
    .stage_slot_i (stage_q.slot),
    .push_i       (ram_wr_en),
    .active_i     (active),
    .depth_i      (depth),
    .update_i     (update)
);
`endif
