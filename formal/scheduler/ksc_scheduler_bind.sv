// Scheduler property binding

bind ksc_scheduler ksc_scheduler_props u_budget_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .part_cfg_i  (part_cfg_i),
    .issue_i     (issue_q),
    .grant_vec_i (grant_vec),
    .older_i     (older),
    .win_i       (win_q),
    .win_num_i   (win_num_q),
    .mem_credit_i(mem_credit_i),
    .first_i     (first_q),
    .count_i     (count_q),
    .budget_s1_i (budget_s1_q),
    .budget_win_i(budget_win_q),
    .in_budget_i (in_budget_q),
    .demand_i    (demand_q),
    .live_i      (part_live),
    .grant_part_i(grant_part),
    .grant_reclaimed_i(grant_reclaimed),
    .cu_reclaim_busy_i(cu_reclaim_busy_i),
    .rot_ptr_i   (rot_ptr_q),
    .retire_i    (retire_i),
    .int_flight_i(int_flight_q),
    .fma_flight_i(fma_flight_q)
);
