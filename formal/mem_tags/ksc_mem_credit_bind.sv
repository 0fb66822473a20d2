// Memory credit property binding

bind ksc_mem_pipe ksc_mem_credit_props u_credit_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .credit_i    (u_queue.credit_q),
    .used_i      (u_queue.used_q),
    .head_i      (u_queue.head_q),
    .tail_i      (u_queue.tail_q),
    .handing_i   (u_queue.handing_q),
    .issue_mem_i (issue_i.valid && (issue_i.inst.pipe == PIPE_MEM)),
    .issue_part_i(issue_i.part),
    .part_flush_i(part_flush_i),
    .places_i    (u_ldbuf.places_q),
    .place_free_i(u_ldbuf.place_free_q),
    .send_i      (u_ldbuf.pick_q && !u_ldbuf.pick_dead_q),
    .send_bank_i (u_ldbuf.pick_bank),
    .rec_used_i  (u_ldbuf.rec_used_q),
    .rec_head_i  (u_ldbuf.rec_head_q),
    .rec_tail_i  (u_ldbuf.rec_tail_q)
);
