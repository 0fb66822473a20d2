// Test-plan cover points of a launch sequencer

module ksc_cover_launch
  import ksc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic decide_i,
  input logic no_registers_i,
  input logic too_many_registers_i,
  input logic empty_mask_i,
  input logic empty_cta_i,
  input logic region_too_small_i,
  input logic orphan_i
);

  // Cover each launch rejection rule
  reject_no_registers: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && no_registers_i);
  reject_too_many_registers: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && too_many_registers_i);
  reject_empty_mask: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && empty_mask_i);
  reject_empty_cta: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && empty_cta_i);
  reject_region_too_small: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && region_too_small_i);
  reject_orphan_while_draining: cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i && orphan_i);

endmodule
