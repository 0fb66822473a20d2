// Test-plan cover points of the register interface

module ksc_cover_apb (
  input logic clk_i,
  input logic rst_ni,
  input logic write_i,
  input logic read_i,
  input logic privileged_i,
  input logic mapped_i,
  input logic read_only_i,
  input logic enable_not_disabled_i,
  input logic drain_not_running_i,
  input logic kill_not_live_i,
  input logic command_not_one_hot_i,
  input logic budget_over_total_i,
  input logic cu_min_not_disabled_i,
  input logic cu_min_over_total_i,
  input logic tag_quota_not_disabled_i,
  input logic tag_quota_over_total_i,
  input logic region_not_disabled_i,
  input logic region_base_above_limit_i,
  input logic region_limit_too_high_i,
  input logic region_overlap_i,
  input logic owner_change_not_disabled_i,
  input logic inject_bit_out_of_range_i
);

  // Writes that reach the refusal rules
  logic checked;

  assign checked = write_i && privileged_i && mapped_i && !read_only_i;

  // Cover every error response
  error_write_unprivileged: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && !privileged_i);
  error_write_unmapped: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && privileged_i && !mapped_i);
  error_write_read_only: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && privileged_i && mapped_i && read_only_i);
  error_read_unmapped: cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && !mapped_i);

  // Cover every refusal rule
  refuse_enable_not_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && enable_not_disabled_i);
  refuse_drain_not_running: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && drain_not_running_i);
  refuse_kill_not_live: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && kill_not_live_i);
  refuse_command_not_one_hot: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && command_not_one_hot_i);
  refuse_budget_over_total: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && budget_over_total_i);
  refuse_cu_min_not_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && cu_min_not_disabled_i);
  refuse_cu_min_over_total: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && cu_min_over_total_i);
  refuse_tag_quota_not_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && tag_quota_not_disabled_i);
  refuse_tag_quota_over_total: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && tag_quota_over_total_i);
  refuse_region_not_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && region_not_disabled_i);
  refuse_region_base_above_limit: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && region_base_above_limit_i);
  refuse_region_limit_too_high: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && region_limit_too_high_i);
  refuse_region_overlap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && region_overlap_i);
  refuse_owner_change_not_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && owner_change_not_disabled_i);
  refuse_inject_bit_out_of_range: cover property (@(posedge clk_i) disable iff (!rst_ni)
    checked && inject_bit_out_of_range_i);

endmodule
