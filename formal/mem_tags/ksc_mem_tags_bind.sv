// Memory tag property binding

bind ksc_mem_pipe ksc_mem_tags_props u_tag_props (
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
    .tag_free_i   (tag_free),
    .held_i       (held),
    .idle_seen_i  (idle_seen_q),
    .table_state_i(u_table.state_q),
    .table_info_i (u_table.info_q),
    .r_valid_i    (u_table.r_valid_q),
    .r_tag_i      (u_table.r_tag_q),
    .r_owned_i    (u_table.r_owned),
    .r_info_i     (u_table.r_info),
    .b_valid_i    (u_coalescer.bq_valid_q),
    .b_line_i     (u_coalescer.bq_q),
    .quota_i      (u_coalescer.quota_q)
);
