// Divergence reconvergence properties

module ksc_divergence_props
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    parameter  int unsigned Slots      = NumSlots,
    parameter  int unsigned Depth      = StackDepth,
    parameter  int unsigned Groups     = 1,
    localparam int unsigned EntryIdxW  = $clog2(Depth),
    localparam int unsigned EntryW     = 64,
    localparam int unsigned Words      = Slots * Depth / Groups,
    localparam int unsigned SlotAddrW  = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned StackAddrW = SlotAddrW + EntryIdxW
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input warp_init_t                                  warp_init_i,
    input div_pick_t                                   pick_i,
    input div_cmd_t                                    cmd_i,
    input logic                                        stage_valid_i,
    input logic                                        stage_bar_done_i,
    input slot_t                                       stage_slot_i,
    input logic                                        stage_pop_i,
    input logic                                        stage_update_i,
    input logic        [ EntryIdxW-1:0]                stage_ptr_i,
    input logic        [ StackPtrW-1:0]                stage_depth_i,
    input logic                                        push_i,
    input logic        [    EntryW-1:0]                push_data_i,
    input logic        [StackAddrW-1:0]                push_addr_i,
    input logic                                        stack_wr_i,
    input logic        [    EntryW-1:0]                stack_wr_data_i,
    input logic        [StackAddrW-1:0]                stack_wr_addr_i,
    input mask_t       [  NumSlots-1:0]                active_i,
    input logic        [  NumSlots-1:0][StackPtrW-1:0] depth_i,
    input logic        [  NumSlots-1:0]                walking_i,
    input logic        [  NumSlots-1:0][EntryIdxW-1:0] walk_ptr_i,
    input logic        [    EntryW-1:0]                stack_i         [Groups][Words],
    input div_update_t                                 update_i
);

  // Stored entry fields: the kind (0 for a reconvergence entry) on top, the mask at the bottom
  localparam int unsigned KindBit = EntryW - 1;
  localparam int unsigned MaskW = $bits(mask_t);

  // Record the active mask at every push, indexed by the warp's depth at the push
  mask_t [Slots-1:0][Depth-1:0] shadow_mask_q;
  logic  [Slots-1:0][Depth-1:0] shadow_reconv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_mask_q   <= '0;
      shadow_reconv_q <= '0;
    end else if (push_i && (32'(pick_i.slot) < Slots)) begin
      shadow_mask_q[pick_i.slot][depth_i[pick_i.slot][EntryIdxW-1:0]] <= active_i[pick_i.slot];
      shadow_reconv_q[pick_i.slot][depth_i[pick_i.slot][EntryIdxW-1:0]] <= (cmd_i.opcode == OP_SSY);
    end
  end

  // Mark an entry that the stack RAM took from anywhere but the unit's own push, which only a
  // testbench that plants a corrupt entry does, and leave it out until the unit pushes it again.
  // The proof ties the marks to zero, because there the RAM has no other writer and an
  // unconstrained mark would hide entries from the induction.
  logic [Slots-1:0][Depth-1:0] planted_q;

`ifdef FORMAL
  assign planted_q = '0;
`else
  logic planted;

  assign planted = stack_wr_i && ({stack_wr_i, stack_wr_addr_i, stack_wr_data_i} !=
                                   {push_i, push_addr_i, push_data_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planted_q <= '0;
    end else begin
      if (push_i && (32'(pick_i.slot) < Slots)) begin
        planted_q[pick_i.slot][depth_i[pick_i.slot][EntryIdxW-1:0]] <= 1'b0;
      end
      if (planted && (32'(stack_wr_addr_i >> EntryIdxW) < Slots)) begin
        planted_q[stack_wr_addr_i>>EntryIdxW][stack_wr_addr_i[EntryIdxW-1:0]] <= 1'b1;
      end
    end
  end
`endif

  // Remember a push until the resolve stage raises the depth
  logic pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
    end else begin
      pushed_q <= push_i;
    end
  end

  // Mark a warp whose stack was full since its launch
  logic [Slots-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (warp_init_i.valid && (32'(warp_init_i.slot) == s)) begin
          filled_q[s] <= 1'b0;
        end else if (depth_i[s] == StackPtrW'(Depth)) begin
          filled_q[s] <= 1'b1;
        end
      end
    end
  end

  // A pop lands where the new depth is below the old one
  logic  landed;
  logic  landed_reconv;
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

  // Look up a stored entry by warp and index
  function automatic logic [EntryW-1:0] stored(input int unsigned slot, input int unsigned entry);
    int unsigned index;
    index = slot * Depth + entry;
    return stack_i[index/Words][index%Words];
  endfunction

  // Form the invariants that make the reconvergence property inductive
  logic stage_live;
  logic [Slots-1:0] entries_match;
  logic stage_follows;
  logic push_staged;
  logic pop_below_top;
  logic [Slots-1:0] depth_bounded;
  logic [Slots-1:0] walk_below_top;
  logic [Slots-1:0] walk_not_staged;

  always_comb begin
    logic [EntryW-1:0] entry;
    int unsigned live;

    stage_live = stage_valid_i && !stage_bar_done_i;
    stage_follows = 1'b1;
    pop_below_top = 1'b1;
    if (stage_live && (32'(stage_slot_i) < Slots)) begin
      stage_follows = 32'(stage_depth_i) == 32'(depth_i[stage_slot_i]) + 32'(pushed_q);
      if (stage_pop_i) begin
        pop_below_top = !stage_update_i && (32'(stage_ptr_i) < 32'(depth_i[stage_slot_i]));
      end
    end
    push_staged = !pushed_q || (stage_live && !stage_pop_i && stage_update_i &&
                                (depth_i[stage_slot_i] < StackPtrW'(Depth)));

    for (int s = 0; s < Slots; s++) begin
      depth_bounded[s] = depth_i[s] <= StackPtrW'(Depth);
      walk_below_top[s] = !walking_i[s] || (32'(walk_ptr_i[s]) + 1 < 32'(depth_i[s]));
      walk_not_staged[s] = !walking_i[s] || !stage_live || (32'(stage_slot_i) != s);

      // Compare every live entry with the shadow, including one pushed but not yet counted
      live = 32'(depth_i[s]);
      if (pushed_q && stage_live && (32'(stage_slot_i) == s)) begin
        live = live + 1;
      end
      entries_match[s] = 1'b1;
      for (int e = 0; e < Depth; e++) begin
        entry = stored(s, e);
        if ((e < live) && !planted_q[s][e]) begin
          if (entry[KindBit] != !shadow_reconv_q[s][e]) begin
            entries_match[s] = 1'b0;
          end
          if (shadow_reconv_q[s][e] && (entry[MaskW-1:0] != shadow_mask_q[s][e])) begin
            entries_match[s] = 1'b0;
          end
        end
      end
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
      assert (depth_bounded == '1);
      assert (stage_follows);
      assert (push_staged);
      assert (pop_below_top);
      assert (walk_below_top == '1);
      assert (walk_not_staged == '1);
      assert (entries_match == '1);
      cover (landed_reconv);
      cover (landed_reconv && (32'(update_i.depth) + 1 < 32'(depth_i[update_i.slot])));
      cover (landed_reconv && (update_i.depth == '0) && filled_q[update_i.slot]);
    end
  end
`else
  ReconvergenceMask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) landed_reconv |->
                   update_i.active == expected);

  DepthBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depth_bounded == '1);

  StageDepthFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_follows);

  PushStaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_staged);

  PopBelowTop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_below_top);

  WalkBelowTop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_below_top == '1);

  WalkNotStaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_not_staged == '1);

  StackMatchesShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_match == '1);
`endif

endmodule
