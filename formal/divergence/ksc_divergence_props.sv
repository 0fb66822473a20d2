// Divergence reconvergence properties

module ksc_divergence_props
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input warp_init_t                                warp_init_i,
    input div_pick_t                                 pick_i,
    input div_cmd_t                                  cmd_i,
    input logic                                      stage_valid_i,
    input slot_t                                     stage_slot_i,
    input logic                                      push_i,
    input mask_t      [NumSlots-1:0]                 active_i,
    input logic       [NumSlots-1:0][StackPtrW-1:0] depth_i,
    input div_update_t                               update_i
);

  localparam int unsigned EntryIdxW = $clog2(StackDepth);

  // Record the active mask at every push, indexed by the warp's depth at the push
  mask_t [Slots-1:0][StackDepth-1:0] shadow_mask_q;
  logic [Slots-1:0][StackDepth-1:0] shadow_reconv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_mask_q   <= '0;
      shadow_reconv_q <= '0;
    end else if (push_i && (32'(pick_i.slot) < Slots)) begin
      shadow_mask_q[pick_i.slot][depth_i[pick_i.slot][EntryIdxW-1:0]] <= active_i[pick_i.slot];
      shadow_reconv_q[pick_i.slot][depth_i[pick_i.slot][EntryIdxW-1:0]] <= (cmd_i.opcode == OP_SSY);
    end
  end

  // A pop lands where the new depth is below the old one
  logic landed;
  logic landed_reconv;
  mask_t expected;

  always_comb begin
    landed = update_i.valid && (32'(update_i.slot) < Slots) &&
             (update_i.depth < depth_i[update_i.slot]);
    landed_reconv = 1'b0;
    expected = '0;
    if (landed) begin
      landed_reconv = shadow_reconv_q[update_i.slot][update_i.depth[EntryIdxW-1:0]];
      expected = shadow_mask_q[update_i.slot][update_i.depth[EntryIdxW-1:0]] & ~update_i.exited;
    end
  end

`ifdef FORMAL
  // Pick as the intake does: a warp of the proof, never one that is still in the resolve stage or
  // being launched, with control opcodes and no arriving trap
  always_comb begin
    if (rst_ni && pick_i.valid) begin
      assume (32'(pick_i.slot) < Slots);
      assume (!(stage_valid_i && (stage_slot_i == pick_i.slot)));
      assume (!(warp_init_i.valid && (warp_init_i.slot == pick_i.slot)));
      assume (cmd_i.opcode inside {OP_SSY, OP_BRA, OP_SYNC, OP_EXIT, OP_BAR});
      assume (cmd_i.trap == TRAP_NONE);
    end
    if (rst_ni && warp_init_i.valid) begin
      assume (!(stage_valid_i && (stage_slot_i == warp_init_i.slot)));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!landed_reconv || (update_i.active == expected));
      cover (landed_reconv);
      cover (landed_reconv && (32'(update_i.depth) + 1 < 32'(depth_i[update_i.slot])));
    end
  end
`else
  ReconvergenceMask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) landed_reconv |->
                   update_i.active == expected);
`endif

endmodule
