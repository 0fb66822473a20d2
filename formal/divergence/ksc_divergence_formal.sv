// Divergence reconvergence proof

module ksc_divergence_formal
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    localparam int unsigned Lanes = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                init_valid_i,
    input logic                init_slot_i,
    input part_t               init_part_i,
    input logic    [Lanes-1:0] init_mask_i,
    input rank_t               rank_i,
    input logic    [      1:0] bar_release_i,
    input logic                inject_valid_i,
    input logic                inject_slot_i,
    input logic                inject_on_stack_i,
    input logic    [      3:0] inject_entry_i,
    input logic [NumParts-1:0] part_flush_i
);

  warp_init_t warp_init;
  ctrl_in_t ctrl_in;
  mask_inject_t mask_inject;
  ctrl_done_t ctrl_done;
  retire_t retire;
  mask_t [NumSlots-1:0] active_mask;
  logic [NumSlots-1:0] warp_exited;
  bar_arrive_t bar_arrive;
  fault_evt_t exec_fault;
  fault_evt_t [NumParts-1:0] fault;

  // Widen the two-warp, four-lane stimulus to the unit's ports with constant upper bits. The
  // intake's pick and command are cut in the proof script and driven freely, so ctrl_in is unused.
  always_comb begin
    warp_init = '0;
    warp_init.valid = init_valid_i;
    warp_init.slot = slot_t'(init_slot_i);
    warp_init.part = init_part_i;
    warp_init.mask = mask_t'(init_mask_i);

    ctrl_in = '0;

    mask_inject = '0;
    mask_inject.valid = inject_valid_i;
    mask_inject.slot = slot_t'(inject_slot_i);
    mask_inject.on_stack = inject_on_stack_i;
    mask_inject.entry = inject_entry_i;
  end

  ksc_divergence #(
      .Slots(2),
      .Depth(4)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .warp_init_i  (warp_init),
      .slot_info_i  ('0),
      .rank_i       (rank_i),
      .ctrl_in_i    (ctrl_in),
      .ctrl_done_o  (ctrl_done),
      .retire_o     (retire),
      .active_mask_o(active_mask),
      .warp_exited_o(warp_exited),
      .bar_arrive_o (bar_arrive),
      .bar_release_i(NumSlots'(bar_release_i)),
      .mask_inject_i(mask_inject),
      .part_flush_i (part_flush_i),
      .exec_fault_o (exec_fault),
      .fault_o      (fault)
  );

  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Hold reset in the first cycle only
  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

endmodule
