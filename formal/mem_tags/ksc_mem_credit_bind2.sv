// Memory credit property binding, two sub-cores

bind ksc_mem_pipe ksc_mem_credit_props #(
    .Tags    (Tags),
    .SubCores(2)
) u_credit_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .credit_i    (u_queue.credit_q),
    .used_i      (u_queue.used_q),
    .head_i      (u_queue.head_q),
    .tail_i      (u_queue.tail_q),
    .handing_i   (u_queue.handing_q),
    .issue_mem_i ({issue_i[1].valid && (issue_i[1].inst.pipe == ksc_pkg::PIPE_MEM),
                   issue_i[0].valid && (issue_i[0].inst.pipe == ksc_pkg::PIPE_MEM)}),
    .issue_part_i({issue_i[1].part, issue_i[0].part}),
    .part_flush_i(part_flush_i),
    .places_i    ({g_sub[1].u_ldbuf.places_q, g_sub[0].u_ldbuf.places_q}),
    .tag_state_i (u_table.state_q),
    .tag_bank_i  (tag_bank),
    .tag_sub_i   (u_table.tag_sub),
    .tag_place_i ({g_sub[1].u_ldbuf.tag_place_q, g_sub[0].u_ldbuf.tag_place_q}),
    .tag_reclaimed_i(tag_reclaimed),
    .tag_own_i   ({g_sub[1].u_ldbuf.tag_own_q, g_sub[0].u_ldbuf.tag_own_q}),
    .buffered_i  ({g_sub[1].u_ldbuf.buffered_q, g_sub[0].u_ldbuf.buffered_q}),
    .req_valid_i (mem_req_valid_o),
    .req_tag_i   (mem_req_o.tag),
    .r_valid_i   (u_table.r_valid_q),
    .r_owned_i   (u_table.r_owned),
    .r_tag_i     (u_table.r_tag_q),
    .r_sub_i     (u_table.r_sub),
    .pick_i      ({g_sub[1].u_ldbuf.pick_q, g_sub[0].u_ldbuf.pick_q}),
    .pick_tag_i  ({MemTagW'(g_sub[1].u_ldbuf.pick_tag_q), MemTagW'(g_sub[0].u_ldbuf.pick_tag_q)}),
    .pick_hot_i  ({g_sub[1].u_ldbuf.pick_hot_q, g_sub[0].u_ldbuf.pick_hot_q}),
    .send_i      ({g_sub[1].u_ldbuf.pick_q && !g_sub[1].u_ldbuf.pick_dead_q &&
                   !g_sub[1].u_ldbuf.pick_reclaimed_q,
                   g_sub[0].u_ldbuf.pick_q && !g_sub[0].u_ldbuf.pick_dead_q &&
                   !g_sub[0].u_ldbuf.pick_reclaimed_q}),
    .send_bank_i ({g_sub[1].u_ldbuf.pick_bank, g_sub[0].u_ldbuf.pick_bank}),
    .rec_used_i  ({g_sub[1].u_ldbuf.rec_used_q, g_sub[0].u_ldbuf.rec_used_q}),
    .rec_head_i  ({g_sub[1].u_ldbuf.rec_head_q, g_sub[0].u_ldbuf.rec_head_q}),
    .rec_tail_i  ({g_sub[1].u_ldbuf.rec_tail_q, g_sub[0].u_ldbuf.rec_tail_q}),
    .reclaim_place_i({g_sub[1].u_ldbuf.reclaim_place_q, g_sub[0].u_ldbuf.reclaim_place_q}),
    .reclaim_used_i({g_sub[1].u_ldbuf.reclaim_rec_used_q, g_sub[0].u_ldbuf.reclaim_rec_used_q}),
    .reclaim_send_i({g_sub[1].u_ldbuf.pick_q && !g_sub[1].u_ldbuf.pick_dead_q &&
                     g_sub[1].u_ldbuf.pick_reclaimed_q,
                     g_sub[0].u_ldbuf.pick_q && !g_sub[0].u_ldbuf.pick_dead_q &&
                     g_sub[0].u_ldbuf.pick_reclaimed_q})
);
