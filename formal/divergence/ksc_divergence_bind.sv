// Divergence property binding

// The proof runs the unit with Slots 2 and Depth 4, so the stack sits in flops. At full size the
// stack is built from four 128-word macros.
bind ksc_divergence ksc_divergence_props #(
`ifdef FORMAL
    .Slots (2),
    .Depth (4),
    .Groups(1)
`else
    .Groups(4)
`endif
) u_reconv_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .warp_init_i     (warp_init_i),
    .pick_i          (pick),
    .cmd_i           (cmd),
    .stage_valid_i   (stage_q.valid),
    .stage_bar_done_i(stage_q.bar_done),
    .stage_slot_i    (stage_q.slot),
    .stage_pop_i     (stage_q.pop),
    .stage_update_i  (stage_q.update),
    .stage_ptr_i     (stage_q.ptr),
    .stage_depth_i   (stage_q.depth),
    .push_i          (ram_wr_en),
    .push_data_i     (ram_wr_data),
    .push_addr_i     (ram_wr_addr),
    .stack_wr_i      (u_stack.wr_en_i),
    .stack_wr_data_i (u_stack.wr_data_i),
    .stack_wr_addr_i (u_stack.wr_addr_i),
    .active_i        (active),
    .depth_i         (depth),
    .walking_i       (walking_q),
    .walk_ptr_i      (walk_ptr_q),
`ifdef FORMAL
    .stack_i         ('{u_stack.g_flop.mem_q}),
`else
    .stack_i         ('{
                         u_stack.g_macro.g_group[0].g_col[0].u_macro.mem_q,
                         u_stack.g_macro.g_group[1].g_col[0].u_macro.mem_q,
                         u_stack.g_macro.g_group[2].g_col[0].u_macro.mem_q,
                         u_stack.g_macro.g_group[3].g_col[0].u_macro.mem_q
                     }),
`endif
    .update_i        (update)
);
