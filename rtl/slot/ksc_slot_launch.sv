// Launch queue and launch sequencer of one partition

module ksc_slot_launch
  import ksc_pkg::*;
#(
    parameter  int unsigned Part  = 0,
    localparam int unsigned NeedW = BlockIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Launch queue
    input  logic    push_valid_i,
    input  launch_t launch_i,
    output logic    ready_next_o,

    // Partition configuration
    input part_state_e                   part_state_i,
    input logic        [BlockCountW-1:0] reg_base_i,
    input logic        [BlockCountW-1:0] reg_limit_i,
    input logic                          init_done_i,

    // Resources
    input logic [NumBlocks-1:0] free_blocks_i,
    input logic [ NumSlots-1:0] slot_avail_i,
    input logic [  NumCtas-1:0] cta_active_i,

    // Slot claim and block allocation
    output logic                    claim_o,
    output slot_t                   claim_slot_o,
    output launch_t                 claim_launch_o,
    output logic    [    NeedW-1:0] claim_blocks_o,
    output logic                    alloc_valid_o,
    output slot_t                   alloc_slot_o,
    output logic    [BlockIdxW-1:0] alloc_idx_o,
    output logic    [   BlockW-1:0] alloc_block_o,

    // Register clear
    output clr_req_t [NumBanks-1:0] clr_offer_o,
    input  logic     [NumBanks-1:0] clr_load_i,
    input  logic     [NumBanks-1:0] clr_owned_i,
    output logic                    region_zeroed_o,

    // Warp start
    output warp_init_t init_req_o,
    input  logic       init_grant_i,

    // Completion of the queue head
    output logic                         head_done_o,
    output done_status_e                 head_status_o,
    output logic         [LaunchIdW-1:0] head_launch_id_o,
    input  logic                         head_ack_i,

    output logic                  busy_o,
    output logic [SlotCountW-1:0] queued_o
);

  `include "ksc_assert.svh"

  typedef enum logic [2:0] {
    EngIdle,
    EngAlloc,
    EngClear,
    EngInit,
    EngHeadDone,
    EngRegion
  } eng_state_e;

  typedef enum logic [1:0] {
    PhaseRow0,
    PhaseRow1,
    PhaseDone
  } phase_e;

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned BlockShift = 3;

  eng_state_e state_q, state_d;
  logic enabled_q, enabled_d;
  slot_t slot_q, slot_d;
  logic [PcW-1:0] pc_q, pc_d;
  mask_t mask_q, mask_d;
  logic [NeedW-1:0] need_q, need_d;
  logic [BlockIdxW-1:0] idx_q, idx_d;
  logic [BlocksPerWarp-1:0][BlockW-1:0] blocks_q, blocks_d;
  logic [BlockW-1:0] region_block_q, region_block_d;
  phase_e [NumBanks-1:0] phase_q, phase_d;
  logic drain_q, drain_d;
  done_status_e head_status_q, head_status_d;
  logic [NumBlocks-1:0] region_mask_q;

  // Launch queue
  logic head_valid;
  launch_t head;
  logic pop;
  logic push_ready;
  logic [QueueCountW-1:0] queue_count;

  ksc_fifo #(
      .Depth (QueueDepth),
      .data_t(launch_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (launch_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (queue_count)
  );

  // Partition modes
  logic running;
  logic draining;
  logic live;

  assign running = (part_state_i == PART_RUNNING);
  assign draining = (part_state_i == PART_DRAINING);
  assign live = running || draining;

  // Open the queue for the next cycle. A pop of this cycle and an enable at this edge are left out,
  // to keep the launch checks off the path, so each opens the queue one cycle later.
  logic [QueueCountW-1:0] queue_next;

  assign queue_next = queue_count + QueueCountW'(push_valid_i);
  assign ready_next_o = live && enabled_q && (queue_next != QueueCountW'(QueueDepth)) && init_done_i;

  // Region mask, stable while the partition runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_mask_q <= '0;
    end else begin
      for (int b = 0; b < NumBlocks; b++) begin
        region_mask_q[b] <= (BlockCountW'(b) >= reg_base_i) && (BlockCountW'(b) < reg_limit_i);
      end
    end
  end

  // Blocks needed and blocks free in the region
  logic [RegCountW:0] reg_round;
  logic unused_round;
  logic [NeedW-1:0] need;
  logic [BlockCountW-1:0] region_size;
  logic [NumBlocks-1:0] region_free;
  logic [BlockCountW-1:0] free_count;
  logic [BlockW-1:0] free_first;

  assign reg_round = {1'b0, head.reg_count} + (RegCountW + 1)'(BlockRegs - 1);
  assign need = reg_round[BlockShift+:NeedW];

  // Counts above MaxRegs are rejected, so the dropped bits never matter
  assign unused_round = ^{reg_round[RegCountW], reg_round[BlockShift-1:0]};
  assign region_size = reg_limit_i - reg_base_i;
  assign region_free = free_blocks_i & region_mask_q;

  always_comb begin
    free_count = '0;
    free_first = '0;
    for (int b = 0; b < NumBlocks; b++) begin
      free_count += BlockCountW'(region_free[b]);
    end
    for (int b = NumBlocks - 1; b >= 0; b--) begin
      if (region_free[b]) begin
        free_first = BlockW'(b);
      end
    end
  end

  // Lowest available slot
  slot_t slot_first;

  always_comb begin
    slot_first = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_avail_i[s]) begin
        slot_first = SlotW'(s);
      end
    end
  end

  // Head checks
  logic head_invalid;
  logic head_orphan;
  logic head_fits;

  assign head_invalid = (head.reg_count == '0) || (head.reg_count > RegCountW'(MaxRegs)) ||
                        (head.mask == '0) || (head.cta_warps == '0) ||
                        (BlockCountW'(need) > region_size);
  assign head_orphan = draining && !cta_active_i[head.cta];
  assign head_fits = (slot_avail_i != '0) && (free_count >= BlockCountW'(need));

  // Clear cursor
  logic [BlockW-1:0] clear_block;
  logic last_block;
  logic all_loaded;

  assign clear_block = (state_q == EngRegion) ? region_block_q : blocks_q[idx_q];
  assign last_block = (state_q == EngRegion) ?
                      (BlockCountW'(region_block_q) == reg_limit_i - 1'b1) :
                      (NeedW'(idx_q) == need_q - 1'b1);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      clr_offer_o[b].valid = ((state_q == EngClear) || (state_q == EngRegion)) && !drain_q &&
                             (phase_q[b] != PhaseDone);
      clr_offer_o[b].row = {clear_block, phase_q[b] == PhaseRow1};
    end
  end

  // Sequencer
  always_comb begin
    state_d = state_q;
    enabled_d = enabled_q;
    slot_d = slot_q;
    pc_d = pc_q;
    mask_d = mask_q;
    need_d = need_q;
    idx_d = idx_q;
    blocks_d = blocks_q;
    region_block_d = region_block_q;
    phase_d = phase_q;
    drain_d = drain_q;
    head_status_d = head_status_q;
    claim_o = 1'b0;
    alloc_valid_o = 1'b0;
    pop = 1'b0;

    // Advance bank phases on loads
    for (int b = 0; b < NumBanks; b++) begin
      if (clr_load_i[b]) begin
        phase_d[b] = (phase_q[b] == PhaseRow0) ? PhaseRow1 : PhaseDone;
      end
    end
    all_loaded = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      all_loaded &= (phase_d[b] == PhaseDone);
    end

    unique case (state_q)
      EngIdle: begin
        if (head_valid) begin
          if (!live) begin
            state_d = EngHeadDone;
            head_status_d = DONE_KILLED;
          end else if (head_invalid || head_orphan) begin
            state_d = EngHeadDone;
            head_status_d = DONE_REJECTED;
          end else if (head_fits) begin
            claim_o = 1'b1;
            pop = 1'b1;
            state_d = EngAlloc;
            slot_d = slot_first;
            pc_d = head.pc;
            mask_d = head.mask;
            need_d = need;
            idx_d = '0;
          end
        end else if (running && !enabled_q && init_done_i) begin
          if (reg_base_i < reg_limit_i) begin
            state_d = EngRegion;
            region_block_d = reg_base_i[BlockW-1:0];
            phase_d = '{default: PhaseRow0};
            drain_d = 1'b0;
          end else begin
            enabled_d = 1'b1;
          end
        end
      end

      // Take one block per cycle
      EngAlloc: begin
        alloc_valid_o   = 1'b1;
        blocks_d[idx_q] = free_first;
        if (NeedW'(idx_q) == need_q - 1'b1) begin
          state_d = EngClear;
          idx_d   = '0;
          phase_d = '{default: PhaseRow0};
          drain_d = 1'b0;
        end else begin
          idx_d = idx_q + 1'b1;
        end
      end

      EngClear, EngRegion: begin
        if (!drain_q && all_loaded) begin
          if (last_block) begin
            drain_d = 1'b1;
          end else begin
            idx_d = idx_q + BlockIdxW'(state_q == EngClear);
            region_block_d = region_block_q + BlockW'(state_q == EngRegion);
            phase_d = '{default: PhaseRow0};
          end
        end
        // Finish once every loaded row has been written
        if (drain_q && (clr_owned_i == '0)) begin
          drain_d = 1'b0;
          if (state_q == EngClear) begin
            state_d = EngInit;
          end else begin
            state_d   = EngIdle;
            enabled_d = 1'b1;
          end
        end
      end

      EngInit: begin
        if (init_grant_i) begin
          state_d = EngIdle;
        end
      end

      EngHeadDone: begin
        if (head_ack_i) begin
          pop = 1'b1;
          state_d = EngIdle;
        end
      end

      default: state_d = EngIdle;
    endcase

    // Forget the enable outside the running states
    if (!live) begin
      enabled_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EngIdle;
      enabled_q <= 1'b0;
      slot_q <= '0;
      pc_q <= '0;
      mask_q <= '0;
      need_q <= '0;
      idx_q <= '0;
      blocks_q <= '0;
      region_block_q <= '0;
      phase_q <= '{default: PhaseDone};
      drain_q <= 1'b0;
      head_status_q <= DONE_REJECTED;
    end else begin
      state_q <= state_d;
      enabled_q <= enabled_d;
      slot_q <= slot_d;
      pc_q <= pc_d;
      mask_q <= mask_d;
      need_q <= need_d;
      idx_q <= idx_d;
      blocks_q <= blocks_d;
      region_block_q <= region_block_d;
      phase_q <= phase_d;
      drain_q <= drain_d;
      head_status_q <= head_status_d;
    end
  end

  // Outputs
  assign claim_slot_o = slot_first;
  assign claim_launch_o = head;
  assign claim_blocks_o = need;
  assign alloc_slot_o = slot_q;
  assign alloc_idx_o = idx_q;
  assign alloc_block_o = free_first;

  assign init_req_o.valid = (state_q == EngInit);
  assign init_req_o.slot = slot_q;
  assign init_req_o.part = PartW'(Part);
  assign init_req_o.pc = pc_q;
  assign init_req_o.mask = mask_q;

  assign head_done_o = (state_q == EngHeadDone);
  assign head_status_o = head_status_q;
  assign head_launch_id_o = head.launch_id;

  assign busy_o = (state_q != EngIdle) || head_valid;
  assign queued_o = SlotCountW'(queue_count);
  assign region_zeroed_o = enabled_q;

  // Checks
  `KSC_ASSERT(AllocFromFreeRegion, alloc_valid_o |-> region_free[alloc_block_o])
  `KSC_ASSERT(ClaimHasSlot, claim_o |-> slot_avail_i[slot_first])
  `KSC_ASSERT(PushOnlyWhenRoom, push_valid_i |-> push_ready)
  `KSC_ASSERT(PushedToThisPartition, push_valid_i |-> launch_i.part == PartW'(Part))
  `KSC_ASSERT(GrantOnlyInInit, init_grant_i |-> state_q == EngInit)
  `KSC_ASSERT(AckOnlyForHead, head_ack_i |-> state_q == EngHeadDone)
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KSC_ASSERT(LoadOnlyOffered, clr_load_i[b] |-> clr_offer_o[b].valid)
  end
  `KSC_ASSERT(QueueBound, queue_count <= QueueCountW'(QueueDepth))
  `KSC_ASSERT(HeadHeldUntilAck, state_q == EngHeadDone |-> head_valid)

endmodule
