// Memory tag property binding

bind ksc_mem_pipe ksc_mem_tags_props #(
    .Tags(Tags)
) u_tag_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .part_cfg_i   (part_cfg_i),
    .take_valid_i (take_valid),
    .take_tag_i   (take_tag),
    .take_part_i  (take_part),
    .req_valid_i  (mem_req_valid_o),
    .req_ready_i  (mem_req_ready_i),
    .req_tag_i    (mem_req_o.tag),
    .rsp_valid_i  (mem_rsp_valid_i),
    .rsp_ready_i  (mem_rsp_ready_o),
    .rsp_tag_i    (mem_rsp_i.tag),
    .buf_wr_valid_i(buf_wr_valid),
    .buf_wr_tag_i (buf_wr_tag),
    .release_valid_i(release_valid),
    .release_tag_i(release_tag),
    .tag_free_i   (tag_free),
    .held_i       (tags_held_o),
    .idle_seen_i  (u_table.idle_seen_q),
    .table_state_i(u_table.state_q),
    .table_info_i (u_table.info_q),
    .r_valid_i    (u_table.r_valid_q),
    .r_tag_i      (u_table.r_tag_q),
    .r_owned_i    (u_table.r_owned),
    .r_info_i     (u_table.r_info),
    .b_valid_i    (u_coalescer.bq_valid_q),
    .b_ctx_i      ({u_coalescer.bq_q[1].ctx, u_coalescer.bq_q[0].ctx}),
    .quota_i      (u_coalescer.quota_q),
    .pick_i       (u_ldbuf.pick_q),
    .pick_tag_i   (MemTagW'(u_ldbuf.pick_tag_q)),
    .pick_hot_i   (u_ldbuf.pick_hot_q)
);
