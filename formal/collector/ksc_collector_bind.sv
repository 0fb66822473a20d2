// Collector property binding

bind ksc_collector ksc_collector_props u_ownership_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .alloc_i     (alloc),
    .alloc_unit_i(alloc_unit),
    .alloc_part_i(issue_i.part),
    .busy_i      (busy_q),
    .released_i  (released),
    .owner_i     (owner_q)
);
