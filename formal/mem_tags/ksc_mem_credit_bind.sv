// Memory credit property binding

bind ksc_mem_pipe ksc_mem_credit_props u_credit_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .credit_i    (credit_q),
    .hold_i      (hold_q),
    .pend_count_i(pend_count_q),
    .warp_part_i (warp_part_q),
    .issue_mem_i (alloc),
    .issue_part_i(issue_i.part),
    .part_flush_i(part_flush_i)
);
