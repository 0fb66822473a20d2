// Launch distributor

module ksc_launch_dist
  import ksc_pkg::*;
#(
    parameter int unsigned SubCores = MaxSubCores
) (
    input logic clk_i,
    input logic rst_ni,

    // Launch port of the core
    input  logic                   launch_valid_i,
    input  launch_t                launch_i,
    output logic    [NumParts-1:0] launch_ready_o,

    // Configuration and sub-core state
    input part_cfg_t [NumParts-1:0]                               part_cfg_i,
    input core_cfg_t [SubCores-1:0]                               core_cfg_i,
    input logic      [SubCores-1:0]                               rf_init_done_i,
    input logic      [SubCores-1:0][NumParts-1:0]                 region_zeroed_i,
    input logic      [SubCores-1:0][NumParts-1:0]                 sc_resident_i,
    input logic      [SubCores-1:0][NumParts-1:0][SlotCountW-1:0] free_slots_i,

    // Launches toward the sub-cores
    output logic    [SubCores-1:0]               sc_launch_valid_o,
    output launch_t [SubCores-1:0]               sc_launch_o,
    input  logic    [SubCores-1:0][NumParts-1:0] sc_launch_ready_i,

    // Rejected and killed launches
    output logic  dist_done_valid_o,
    output done_t dist_done_o,
    input  logic  dist_done_ready_i,

    output logic [NumParts-1:0] part_resident_o
);

  `include "ksc_assert.svh"

  typedef enum logic [1:0] {
    HeadPlace,
    HeadWait,
    HeadDone
  } head_state_e;

  // CTA in progress: its sub-core and the warps that have not yet left
  typedef struct packed {
    logic                 valid;
    subcore_t             subcore;
    logic [CtaWarpsW-1:0] remaining;
  } cta_entry_t;

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ToComeW = $clog2(NumCtas * NumSlots + 1);
  localparam int unsigned RoomW = ToComeW + 1;

  if (SubCores != 2) begin : g_subcores_check
    $error("ksc_launch_dist needs SubCores = 2");
  end

  // Partition modes
  logic [NumParts-1:0] running;
  logic [NumParts-1:0] draining;
  logic [NumParts-1:0] live;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      running[p]  = (part_cfg_i[p].state == PART_RUNNING);
      draining[p] = (part_cfg_i[p].state == PART_DRAINING);
      live[p]     = running[p] || draining[p];
    end
  end

  // Owned slots per sub-core and partition. The owners change only while a partition is disabled,
  // so the count is registered to keep the adder tree off the placement path.
  logic [SubCores-1:0][NumParts-1:0][SlotCountW-1:0] owned_q, owned_d;

  always_comb begin
    owned_d = '0;
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        for (int i = 0; i < NumSlots; i++) begin
          owned_d[s][p] += SlotCountW'(core_cfg_i[s].slot_owner[i] == part_t'(p));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_d;
    end
  end

  // Signals shared between partitions
  logic [NumParts-1:0] push;
  logic [NumParts-1:0] pop;
  logic [NumParts-1:0] head_valid;
  launch_t [NumParts-1:0] head;
  logic [NumParts-1:0][QueueCountW-1:0] queue_count;
  logic [NumParts-1:0] waiting;
  subcore_t [NumParts-1:0] target;
  logic [NumParts-1:0] head_done;
  done_status_e [NumParts-1:0] head_status;
  logic [NumParts-1:0] handoff;
  logic [NumParts-1:0] done_ack;
  logic [NumParts-1:0] launch_ready_q;
  logic [NumParts-1:0] launch_ready_d;

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    head_state_e state_q, state_d;
    subcore_t target_q, target_d;
    logic counted_q, counted_d;
    done_status_e status_q, status_d;
    cta_entry_t [NumCtas-1:0] cta_q, cta_d;
    logic [SubCores-1:0][ToComeW-1:0] to_come_q, to_come_d;
    logic gone_q, gone_d;
    subcore_t gone_target_q, gone_target_d;
    logic push_ready;

    assign push[p] = launch_valid_i && (launch_i.part == part_t'(p)) && launch_ready_q[p];

    // Launch queue
    ksc_fifo #(
        .Depth (QueueDepth),
        .data_t(launch_t)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(push[p]),
        .push_ready_o(push_ready),
        .push_data_i (launch_i),
        .pop_valid_o (head_valid[p]),
        .pop_ready_i (pop[p]),
        .pop_data_o  (head[p]),
        .count_o     (queue_count[p])
    );

    // Sub-cores that own enough slots for a new CTA, and those with room for it now
    cta_entry_t entry;
    logic [SubCores-1:0] can;
    logic [SubCores-1:0] fits;
    logic signed [SubCores-1:0][RoomW-1:0] room;
    subcore_t choice;

    assign entry = cta_q[head[p].cta];

    always_comb begin
      for (int s = 0; s < SubCores; s++) begin
        can[s]  = (owned_q[s][p] >= SlotCountW'(head[p].cta_warps));
        room[s] = RoomW'(free_slots_i[s][p]) - RoomW'(to_come_q[s]);
        fits[s] = can[s] && ($signed(room[s]) >= $signed(RoomW'(head[p].cta_warps)));
      end
      choice = subcore_t'(fits[1] && (!fits[0] || ($signed(room[1]) > $signed(room[0]))));
    end

    // Head sequencer
    logic leave;

    always_comb begin
      state_d = state_q;
      target_d = target_q;
      counted_d = counted_q;
      status_d = status_q;
      cta_d = cta_q;
      to_come_d = to_come_q;
      gone_d = 1'b0;
      gone_target_d = target_q;
      pop[p] = 1'b0;
      leave = 1'b0;

      // Take the warp that left in the cycle before out of the warps to come. The sub-core's free
      // slots count its launch queue one cycle late, so the warp stays counted here until then.
      if (gone_q) begin
        to_come_d[gone_target_q] = to_come_q[gone_target_q] - 1'b1;
      end

      unique case (state_q)
        HeadPlace: begin
          if (head_valid[p]) begin
            if (!live[p]) begin
              state_d  = HeadDone;
              status_d = DONE_KILLED;
            end else if (entry.valid) begin
              state_d   = HeadWait;
              target_d  = entry.subcore;
              counted_d = 1'b1;
            end else if (draining[p] || (can == '0)) begin
              state_d  = HeadDone;
              status_d = DONE_REJECTED;
            end else if (fits != '0) begin
              state_d   = HeadWait;
              target_d  = choice;
              counted_d = (head[p].cta_warps != '0);
              if (head[p].cta_warps != '0) begin
                cta_d[head[p].cta].valid = 1'b1;
                cta_d[head[p].cta].subcore = choice;
                cta_d[head[p].cta].remaining = head[p].cta_warps;
                to_come_d[choice] = to_come_d[choice] + ToComeW'(head[p].cta_warps);
              end
            end

            // Without room in a sub-core that can hold the CTA, the first warp stays here and is
            // placed again in the next cycle
          end
        end

        // The hand-off goes first: in the first cycle of a kill the sub-core's ready bit can still
        // be high, and the sub-core then completes the launch KILLED. A sub-core that holds nothing
        // of a draining partition keeps its port closed, so the launch is rejected here instead.
        HeadWait: begin
          if (handoff[p]) begin
            state_d = HeadPlace;
            pop[p]  = 1'b1;
            leave   = 1'b1;
          end else if (!live[p]) begin
            state_d  = HeadDone;
            status_d = DONE_KILLED;
          end else if (draining[p] && !sc_resident_i[target_q][p]) begin
            state_d  = HeadDone;
            status_d = DONE_REJECTED;
            leave    = 1'b1;
          end
        end

        // A REJECTED completion already decided is kept through a kill or halt
        HeadDone: begin
          if (done_ack[p]) begin
            state_d = HeadPlace;
            pop[p]  = 1'b1;
          end
        end

        default: state_d = HeadPlace;
      endcase

      // Count a warp out of its CTA
      if (leave && counted_q) begin
        cta_d[head[p].cta].remaining = entry.remaining - 1'b1;
        if (entry.remaining == CtaWarpsW'(1)) begin
          cta_d[head[p].cta].valid = 1'b0;
        end
        gone_d = 1'b1;
      end

      // Forget every CTA outside the running states
      if (!live[p]) begin
        cta_d = '0;
        to_come_d = '0;
        gone_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= HeadPlace;
        target_q <= '0;
        counted_q <= 1'b0;
        status_q <= DONE_KILLED;
        cta_q <= '0;
        to_come_q <= '0;
        gone_q <= 1'b0;
        gone_target_q <= '0;
      end else begin
        state_q <= state_d;
        target_q <= target_d;
        counted_q <= counted_d;
        status_q <= status_d;
        cta_q <= cta_d;
        to_come_q <= to_come_d;
        gone_q <= gone_d;
        gone_target_q <= gone_target_d;
      end
    end

    // The sub-core's ready bit alone decides a hand-off, to keep the partition state off the path
    assign waiting[p] = (state_q == HeadWait);
    assign target[p] = target_q;
    assign head_done[p] = (state_q == HeadDone);
    assign head_status[p] = status_q;

    // Ready for the next cycle. A pop of this cycle is left out, to keep the sub-core ready bits
    // and the completion handshake off the path, so a freed place is offered one cycle later.
    logic held;
    logic prepared;
    logic [QueueCountW-1:0] queue_next;

    always_comb begin
      held = (queue_count[p] != '0);
      prepared = 1'b1;
      for (int s = 0; s < SubCores; s++) begin
        held |= sc_resident_i[s][p];
        prepared &= region_zeroed_i[s][p] && rf_init_done_i[s];
      end
    end

    assign queue_next = queue_count[p] + QueueCountW'(push[p]);
    assign launch_ready_d[p] = (running[p] || (draining[p] && held)) && prepared &&
                               (queue_next != QueueCountW'(QueueDepth));

    // Checks
    `KSC_ASSERT(QueueNoPushWhenFull, push[p] |-> push_ready)
    `KSC_ASSERT(QueueNoPopWhenEmpty, pop[p] |-> head_valid[p])
    `KSC_ASSERT(HeadHeldUntilDone, state_q != HeadPlace |-> head_valid[p])
    `KSC_ASSERT(CtaAccountingWhileIdle, !live[p] |=> (cta_q == '0) && (to_come_q == '0) && !gone_q)

`ifdef KSC_ASSERTIONS_ON
    // Warps of each CTA as its first warp gave them, and the warps to come counted from the table
    logic opened;
    logic [NumCtas-1:0][CtaWarpsW-1:0] cta_size_q;
    logic [SubCores-1:0][ToComeW-1:0] to_come_sum;
    logic [SlotCountW:0] owned_now;
    logic [CtaWarpsW-1:0] handoff_warps;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cta_size_q <= '0;
      end else if (opened) begin
        cta_size_q[head[p].cta] <= head[p].cta_warps;
      end
    end

    // Sub-core of the first hand-off of each open CTA, and the room at the placement of the head
    logic placed_first;
    logic [NumCtas-1:0] shadow_open_q;
    subcore_t [NumCtas-1:0] shadow_subcore_q;
    logic first_q;
    logic signed [RoomW-1:0] placed_room_q;
    logic signed [RoomW-1:0] placed_room;

    assign placed_first = (state_q == HeadPlace) && (state_d == HeadWait) && !entry.valid;
    assign opened = placed_first && (head[p].cta_warps != '0);
    assign placed_room = RoomW'(free_slots_i[target_d][p]) - RoomW'(to_come_sum[target_d]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_open_q <= '0;
        shadow_subcore_q <= '0;
        first_q <= 1'b0;
        placed_room_q <= '0;
      end else begin
        for (int c = 0; c < NumCtas; c++) begin
          if (!cta_d[c].valid) begin
            shadow_open_q[c] <= 1'b0;
          end else if (handoff[p] && counted_q && (head[p].cta == CtaW'(c))) begin
            shadow_open_q[c] <= 1'b1;
            shadow_subcore_q[c] <= target_q;
          end
        end
        if (state_q == HeadPlace) begin
          first_q <= placed_first;
          placed_room_q <= placed_room;
        end
      end
    end

    always_comb begin
      to_come_sum = '0;
      to_come_sum[gone_target_q] = ToComeW'(gone_q);
      for (int c = 0; c < NumCtas; c++) begin
        if (cta_q[c].valid) begin
          to_come_sum[cta_q[c].subcore] += ToComeW'(cta_q[c].remaining);
        end
      end
      owned_now = '0;
      for (int i = 0; i < NumSlots; i++) begin
        owned_now += (SlotCountW + 1)'(core_cfg_i[target_q].slot_owner[i] == part_t'(p));
      end
      handoff_warps = counted_q ? cta_size_q[head[p].cta] : head[p].cta_warps;
    end

    `KSC_ASSERT(ToComeMatchesTable, to_come_q == to_come_sum)
    `KSC_ASSERT(HandoffOwnsEnough, handoff[p] |-> owned_now >= (SlotCountW + 1)'(handoff_warps))
    `KSC_ASSERT(HandoffToResident, handoff[p] |-> sc_resident_i[target_q][p])
    `KSC_ASSERT(HandoffFollowsCta,
                handoff[p] && counted_q |-> entry.valid && (entry.subcore == target_q))
    `KSC_ASSERT(CtaOneSubCore,
                handoff[p] && counted_q && shadow_open_q[head[p].cta] |->
                shadow_subcore_q[head[p].cta] == target_q)
    `KSC_ASSERT(FirstWarpHasRoom,
                handoff[p] && first_q |->
                placed_room_q >= $signed(RoomW'(head[p].cta_warps)))
    `KSC_ASSERT(FirstWarpNotInDrain, placed_first |-> running[p])
`endif
  end

  // Hand-off: one launch per sub-core and cycle, partitions in rotation
  logic [SubCores-1:0][NumParts-1:0] handoff_req;
  logic [SubCores-1:0][NumParts-1:0] handoff_gnt;
  part_t [SubCores-1:0] handoff_part;

  for (genvar s = 0; s < SubCores; s++) begin : g_handoff
    for (genvar p = 0; p < NumParts; p++) begin : g_req
      assign handoff_req[s][p] = waiting[p] && (target[p] == subcore_t'(s)) &&
                                 sc_launch_ready_i[s][p];
    end

    ksc_rr_arb #(
        .N(NumParts)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (handoff_req[s]),
        .advance_i  (1'b1),
        .gnt_o      (handoff_gnt[s]),
        .gnt_idx_o  (handoff_part[s]),
        .gnt_valid_o(sc_launch_valid_o[s])
    );

    assign sc_launch_o[s] = head[handoff_part[s]];

    `KSC_ASSERT(HandoffReady, sc_launch_valid_o[s] |-> sc_launch_ready_i[s][sc_launch_o[s].part])
  end

  always_comb begin
    handoff = '0;
    for (int s = 0; s < SubCores; s++) begin
      handoff |= handoff_gnt[s];
    end
  end

  // Completion port, loaded from the queue heads in rotation
  logic done_valid_q, done_valid_d;
  done_t done_q, done_d;
  logic done_load;
  logic [NumParts-1:0] done_req;
  logic [NumParts-1:0] done_gnt;
  part_t done_part;
  logic done_any;

  assign done_load = !done_valid_q || dist_done_ready_i;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      done_req[p] = head_done[p] && !(done_valid_q && (done_q.part == part_t'(p)));
      done_ack[p] = done_valid_q && dist_done_ready_i && (done_q.part == part_t'(p));
    end
  end

  ksc_rr_arb #(
      .N(NumParts)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done_req),
      .advance_i  (done_load),
      .gnt_o      (done_gnt),
      .gnt_idx_o  (done_part),
      .gnt_valid_o(done_any)
  );

  always_comb begin
    done_valid_d = done_valid_q;
    done_d = done_q;
    if (done_load) begin
      done_valid_d = done_any;
      done_d.launch_id = head[done_part].launch_id;
      done_d.part = done_part;
      done_d.subcore = '0;
      done_d.slot = '0;
      done_d.status = head_status[done_part];
      done_d.cause = TRAP_NONE;
      done_d.pc = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= done_valid_d;
      done_q <= done_d;
    end
  end

  assign dist_done_valid_o = done_valid_q;
  assign dist_done_o = done_q;

  // Launch ready bits, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_ready_q <= '0;
    end else begin
      launch_ready_q <= launch_ready_d;
    end
  end

  assign launch_ready_o = launch_ready_q;

  // A ready bit counts as resident, so a launch taken in its cycle keeps the partition from being
  // disabled at the same edge
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_resident_o[p] = (queue_count[p] != '0) || launch_ready_q[p];
    end
  end

  // The scrub interval and the one-hot completion grant are not used here
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^done_gnt;
    for (int s = 0; s < SubCores; s++) begin
      unused_inputs ^= ^core_cfg_i[s].scrub_interval;
    end
  end

  // Checks
  done_t dist_done_blank;
  logic launch_taken;
  part_state_e launch_state;

  always_comb begin
    dist_done_blank = dist_done_o;
    dist_done_blank.subcore = '0;
    dist_done_blank.slot = '0;
    dist_done_blank.cause = TRAP_NONE;
    dist_done_blank.pc = '0;
  end

  assign launch_taken = launch_valid_i && launch_ready_o[launch_i.part];
  assign launch_state = part_cfg_i[launch_i.part].state;

  `KSC_ASSERT_HANDSHAKE(DistDoneHandshake, dist_done_valid_o, dist_done_ready_i, dist_done_o)
  `KSC_ASSERT(DistDoneStatus,
              dist_done_valid_o |-> dist_done_o.status inside {DONE_KILLED, DONE_REJECTED})
  `KSC_ASSERT(DistDoneFromHead, dist_done_valid_o |-> head_done[dist_done_o.part])
  `KSC_ASSERT(DistDoneLaunchId,
              dist_done_valid_o |-> head[dist_done_o.part].launch_id == dist_done_o.launch_id)
  `KSC_ASSERT(DistDoneSlotZero, dist_done_valid_o |-> dist_done_o == dist_done_blank)
  `KSC_ASSERT_KNOWN(LaunchValidKnown, launch_valid_i)
  `KSC_ASSERT(
      LaunchNeverDisabled,
      launch_taken |-> !(launch_state inside {PART_DISABLED, PART_HALTED}) && (&rf_init_done_i))
  `KSC_ASSERT(OneLeavePerPartition, (handoff & done_ack) == '0)

endmodule
