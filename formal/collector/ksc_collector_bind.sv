// Collector property binding

bind ksc_collector ksc_collector_props #(
    .Units   (AllUnits),
    .Ordinary(Units)
) u_ownership_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (alloc),
    .alloc_unit_i     (alloc_unit),
    .alloc_part_i     (issue_i.part),
    .alloc_reclaimed_i(issue_i.reclaimed),
    .busy_i      (busy_q),
    .released_i  (released),
    .owner_i     (owner_q)
);

bind ksc_collector ksc_collector_order_props #(
    .Units(AllUnits)
) u_order_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .alloc_i     (alloc),
    .alloc_unit_i(alloc_unit),
    .rank_i      (rank_i),
    .busy_i      (busy_q),
    .info_i      (info_q),
    .owner_i     (owner_q),
    .need_i      (need_q),
    .wait_i      (wait_q),
    .granted_i   (granted),
    .released_i  (released),
    .older_i     (older),
    .beats_i     (beats),
    .own_key_i   (key_q),
    .lent_i      (u_order.lent_q)
);
