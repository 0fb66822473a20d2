// Slot manager

module ksc_slot_manager
  import ksc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         launch_valid_i,
    input  launch_t                      launch_i,
    output logic         [ NumParts-1:0] launch_ready_o,
    output logic         [ NumParts-1:0] region_zeroed_o,
    output logic                         done_valid_o,
    output done_t                        done_o,
    input  logic                         done_ready_i,
    input  part_cfg_t    [ NumParts-1:0] part_cfg_i,
    input  core_cfg_t                    core_cfg_i,
    input  logic                         rf_init_done_i,
    output warp_init_t                   warp_init_o,
    output slot_info_t   [ NumSlots-1:0] slot_info_o,
    output block_table_t [ NumSlots-1:0] block_table_o,
    output logic         [ NumSlots-1:0] warp_ready_o,
    output clr_req_t     [ NumBanks-1:0] clr_req_o,
    input  logic         [ NumBanks-1:0] clr_ready_i,
    input  issue_t                       issue_i,
    input  retire_t      [NumRetire-1:0] retire_i,
    input  logic         [ NumSlots-1:0] warp_exited_i,
    input  logic         [ NumSlots-1:0] fetch_busy_i,
    input  logic         [ NumSlots-1:0] store_pending_i,
    input  bar_arrive_t                  bar_arrive_i,
    output logic         [ NumSlots-1:0] bar_release_o,
    output logic         [ NumParts-1:0] part_resident_o,
    output logic         [ NumParts-1:0][SlotCountW-1:0] free_slots_o
);

  `include "ksc_assert.svh"

  typedef enum logic [1:0] {
    SlotFree,
    SlotLaunch,
    SlotRun,
    SlotDone
  } slot_state_e;

  localparam int unsigned NeedW = BlockIdxW + 1;
  localparam int unsigned InflightW = 6;
  localparam int unsigned RetireCountW = 3;

  // Cycles a stopped warp waits before it may complete, so an issue or fetch decided
  // from its last ready cycle has already shown up in the in-flight count and fetch_busy_i
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = 3;

  // Completion sources: one per slot, then one per launch-queue head
  localparam int unsigned NumSources = NumSlots + NumParts;
  localparam int unsigned SourceW = $clog2(NumSources);
  localparam int unsigned CompletionBound = NumSlots + 2 * NumParts;

  // Partition modes
  logic [NumParts-1:0] part_live;
  logic [NumParts-1:0] part_flush;
  logic [NumParts-1:0] part_halting;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_live[p] = (part_cfg_i[p].state == PART_RUNNING) ||
                     (part_cfg_i[p].state == PART_DRAINING);
      part_flush[p] = (part_cfg_i[p].state == PART_KILLING) ||
                      (part_cfg_i[p].state == PART_HALTING);
      part_halting[p] = (part_cfg_i[p].state == PART_HALTING);
    end
  end

  // Slot state
  slot_state_e [NumSlots-1:0] state_q, state_d;
  slot_info_t [NumSlots-1:0] info_q, info_d;
  block_table_t [NumSlots-1:0] table_q, table_d;
  logic [NumSlots-1:0][NeedW-1:0] nblocks_q, nblocks_d;
  logic [NumSlots-1:0][InflightW-1:0] inflight_q, inflight_d;
  logic [NumSlots-1:0] stop_q, stop_d;
  logic [NumSlots-1:0][SettleW-1:0] settle_q, settle_d;
  logic [NumSlots-1:0] trapped_q, trapped_d;
  trap_cause_e [NumSlots-1:0] cause_q, cause_d;
  logic [NumSlots-1:0][PcW-1:0] trap_pc_q, trap_pc_d;
  logic [NumSlots-1:0][SeqW-1:0] trap_seq_q, trap_seq_d;
  done_status_e [NumSlots-1:0] status_q, status_d;
  logic [NumSlots-1:0] ready_q, ready_d;
  logic [NumBlocks-1:0] free_q, free_d;

  // Slots each partition may launch into
  logic [NumParts-1:0][NumSlots-1:0] slot_avail;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_avail[p][s] = (state_q[s] == SlotFree) && !fetch_busy_i[s] &&
                           (core_cfg_i.slot_owner[s] == PartW'(p));
      end
    end
  end

  // Launch sequencers
  logic [NumParts-1:0] push;
  logic [NumParts-1:0] claim;
  slot_t [NumParts-1:0] claim_slot;
  launch_t [NumParts-1:0] claim_launch;
  logic [NumParts-1:0][NeedW-1:0] claim_blocks;
  logic [NumParts-1:0] alloc_valid;
  slot_t [NumParts-1:0] alloc_slot;
  logic [NumParts-1:0][BlockIdxW-1:0] alloc_idx;
  logic [NumParts-1:0][BlockW-1:0] alloc_block;
  clr_req_t [NumParts-1:0][NumBanks-1:0] clr_offer;
  logic [NumParts-1:0][NumBanks-1:0] clr_load;
  logic [NumParts-1:0][NumBanks-1:0] clr_owned;
  warp_init_t [NumParts-1:0] init_req;
  logic [NumParts-1:0] init_grant;
  logic [NumParts-1:0] head_done;
  done_status_e [NumParts-1:0] head_status;
  logic [NumParts-1:0][LaunchIdW-1:0] head_launch_id;
  logic [NumParts-1:0] head_ack;
  logic [NumParts-1:0] launch_busy;
  logic [NumParts-1:0] ready_next;
  logic [NumParts-1:0] launch_ready_q;
  logic [NumParts-1:0] launch_ready_d;
  logic [NumParts-1:0] part_held;
  logic [NumParts-1:0][NumCtas-1:0] cta_active;
  logic [NumParts-1:0][SlotCountW-1:0] queued;

  for (genvar p = 0; p < NumParts; p++) begin : g_launch
    assign push[p] = launch_valid_i && (launch_i.part == PartW'(p)) && launch_ready_q[p];

    ksc_slot_launch #(
        .Part(p)
    ) u_launch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .push_valid_i    (push[p]),
        .launch_i        (launch_i),
        .ready_next_o    (ready_next[p]),
        .part_state_i    (part_cfg_i[p].state),
        .reg_base_i      (part_cfg_i[p].reg_base),
        .reg_limit_i     (part_cfg_i[p].reg_limit),
        .init_done_i     (rf_init_done_i),
        .free_blocks_i   (free_q),
        .slot_avail_i    (slot_avail[p]),
        .cta_active_i    (cta_active[p]),
        .claim_o         (claim[p]),
        .claim_slot_o    (claim_slot[p]),
        .claim_launch_o  (claim_launch[p]),
        .claim_blocks_o  (claim_blocks[p]),
        .alloc_valid_o   (alloc_valid[p]),
        .alloc_slot_o    (alloc_slot[p]),
        .alloc_idx_o     (alloc_idx[p]),
        .alloc_block_o   (alloc_block[p]),
        .clr_offer_o     (clr_offer[p]),
        .clr_load_i      (clr_load[p]),
        .clr_owned_i     (clr_owned[p]),
        .region_zeroed_o (region_zeroed_o[p]),
        .init_req_o      (init_req[p]),
        .init_grant_i    (init_grant[p]),
        .head_done_o     (head_done[p]),
        .head_status_o   (head_status[p]),
        .head_launch_id_o(head_launch_id[p]),
        .head_ack_i      (head_ack[p]),
        .busy_o          (launch_busy[p]),
        .queued_o        (queued[p])
    );
  end

  // Clear request per bank, held until the writeback takes it
  clr_req_t [NumBanks-1:0] clr_q, clr_d;
  part_t [NumBanks-1:0] clr_owner_q, clr_owner_d;

  for (genvar b = 0; b < NumBanks; b++) begin : g_clear
    logic [NumParts-1:0] offer;
    logic [NumParts-1:0] grant;
    logic [PartW-1:0] grant_idx;
    logic grant_valid;
    logic load;

    for (genvar p = 0; p < NumParts; p++) begin : g_offer
      assign offer[p] = clr_offer[p][b].valid;
      assign clr_load[p][b] = load && grant[p];
      assign clr_owned[p][b] = clr_q[b].valid && (clr_owner_q[b] == PartW'(p));
    end

    assign load = !clr_q[b].valid || clr_ready_i[b];

    ksc_rr_arb #(
        .N(NumParts)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (offer),
        .advance_i  (load),
        .gnt_o      (grant),
        .gnt_idx_o  (grant_idx),
        .gnt_valid_o(grant_valid)
    );

    always_comb begin
      clr_d[b] = clr_q[b];
      clr_owner_d[b] = clr_owner_q[b];
      if (load) begin
        clr_d[b].valid = grant_valid;
        clr_d[b].row   = clr_offer[grant_idx][b].row;
        clr_owner_d[b] = grant_idx;
      end
    end

    `KSC_ASSERT_HANDSHAKE(ClearHandshake, clr_req_o[b].valid, clr_ready_i[b], clr_req_o[b].row)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clr_q <= '0;
      clr_owner_q <= '0;
    end else begin
      clr_q <= clr_d;
      clr_owner_q <= clr_owner_d;
    end
  end

  assign clr_req_o = clr_q;

  // Warp start, one per cycle
  logic [NumParts-1:0] init_valid;
  logic [PartW-1:0] init_idx;
  logic init_any;
  warp_init_t warp_init_q, warp_init_d;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      init_valid[p] = init_req[p].valid;
    end
  end

  ksc_rr_arb #(
      .N(NumParts)
  ) u_init_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (init_valid),
      .advance_i  (1'b1),
      .gnt_o      (init_grant),
      .gnt_idx_o  (init_idx),
      .gnt_valid_o(init_any)
  );

  // A warp whose partition is being flushed starts stopped and is never announced
  always_comb begin
    warp_init_d = '0;
    if (init_any && !part_flush[init_idx]) begin
      warp_init_d = init_req[init_idx];
    end
  end

  // Order two issue sequence numbers of one warp, which may wrap
  function automatic logic seq_older(input logic [SeqW-1:0] a, input logic [SeqW-1:0] b);
    logic [SeqW-1:0] diff;
    diff = a - b;
    return diff[SeqW-1];
  endfunction

  // Retire events per slot
  logic [NumSlots-1:0] issue_hit;
  logic [NumSlots-1:0][RetireCountW-1:0] retire_count;
  logic [NumSlots-1:0] trap_now;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      issue_hit[s] = issue_i.valid && (issue_i.slot == SlotW'(s));
      retire_count[s] = '0;
      trap_now[s] = 1'b0;
      for (int r = 0; r < NumRetire; r++) begin
        if (retire_i[r].valid && (retire_i[r].slot == SlotW'(s))) begin
          retire_count[s] += RetireCountW'(1);
          if (retire_i[r].cause != TRAP_NONE) begin
            trap_now[s] = 1'b1;
          end
        end
      end
    end
  end

  // Hold the retiring traps for a cycle before they are ordered and recorded. The writeback
  // retires in the cycle of its pick, so this register keeps the pick and the partition flush
  // behind it off the trap record. Every reader of the record also looks at the held traps.
  typedef struct packed {
    logic            valid;
    slot_t           slot;
    logic [SeqW-1:0] seq;
    logic [PcW-1:0]  pc;
    trap_cause_e     cause;
  } held_trap_t;

  held_trap_t [NumRetire-1:0] held_q, held_d;

  always_comb begin
    for (int r = 0; r < NumRetire; r++) begin
      held_d[r].valid = retire_i[r].valid && (retire_i[r].cause != TRAP_NONE);
      held_d[r].slot  = retire_i[r].slot;
      held_d[r].seq   = retire_i[r].seq;
      held_d[r].pc    = retire_i[r].pc;
      held_d[r].cause = retire_i[r].cause;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // Order the held lanes pairwise, in parallel, to keep the selection shallow
  logic [NumRetire-1:0][NumRetire-1:0] lane_older;

  always_comb begin
    for (int r = 0; r < NumRetire; r++) begin
      for (int j = 0; j < NumRetire; j++) begin
        lane_older[r][j] = seq_older(held_q[r].seq, held_q[j].seq);
      end
    end
  end

  // Oldest held trap per slot, the highest lane among equals, and whether it is older than
  // the trap already recorded
  logic [NumSlots-1:0] trap_hit;
  logic [NumSlots-1:0] trap_take;
  trap_cause_e [NumSlots-1:0] trap_cause;
  logic [NumSlots-1:0][PcW-1:0] trap_pc;
  logic [NumSlots-1:0][SeqW-1:0] trap_seq;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [NumRetire-1:0] lane_hit;
      logic [NumRetire-1:0] lane_win;
      logic [NumRetire-1:0] lane_beats;

      for (int r = 0; r < NumRetire; r++) begin
        lane_hit[r]   = held_q[r].valid && (held_q[r].slot == SlotW'(s));
        lane_beats[r] = !trapped_q[s] || seq_older(held_q[r].seq, trap_seq_q[s]);
      end

      trap_hit[s] = |lane_hit;
      trap_cause[s] = TRAP_NONE;
      trap_pc[s] = '0;
      trap_seq[s] = '0;
      for (int r = 0; r < NumRetire; r++) begin
        lane_win[r] = lane_hit[r];
        for (int j = 0; j < NumRetire; j++) begin
          if ((j > r) && lane_hit[j] && !lane_older[r][j]) begin
            lane_win[r] = 1'b0;
          end
          if ((j < r) && lane_hit[j] && lane_older[j][r]) begin
            lane_win[r] = 1'b0;
          end
        end
        if (lane_win[r]) begin
          trap_cause[s] = held_q[r].cause;
          trap_pc[s] = held_q[r].pc;
          trap_seq[s] = held_q[r].seq;
        end
      end
      trap_take[s] = |(lane_win & lane_beats);
    end
  end

  // Completion port
  logic [  NumParts-1:0] head_done_q;
  logic [NumSources-1:0] source_enq;
  logic [  NumSlots-1:0] completes;
  logic done_valid_q, done_valid_d;
  done_t done_q, done_d;
  logic [SourceW-1:0] done_src_q, done_src_d;
  logic [NumSources-1:0] source_ready;
  logic [SourceW-1:0] source_idx;
  logic source_any;
  logic done_load;
  logic done_ack;
  logic [NumSlots-1:0] slot_ack;

  assign done_load = !done_valid_q || done_ready_i;
  assign done_ack  = done_valid_q && done_ready_i;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      source_ready[s] = (state_q[s] == SlotDone) && !(done_valid_q && (done_src_q == SourceW'(s)));
      slot_ack[s] = done_ack && (done_src_q == SourceW'(s));
    end
    for (int p = 0; p < NumParts; p++) begin
      source_ready[NumSlots+p] = head_done[p] && head_done_q[p] &&
                                 !(done_valid_q && (done_src_q == SourceW'(NumSlots + p)));
      head_ack[p] = done_ack && (done_src_q == SourceW'(NumSlots + p));
    end
  end

  // Serve records in the order they were made

  always_comb begin
    source_enq = '0;
    source_enq[NumSlots-1:0] = completes;
    for (int p = 0; p < NumParts; p++) begin
      source_enq[NumSlots+p] = head_done[p] && !head_done_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_done_q <= '0;
    end else begin
      head_done_q <= head_done;
    end
  end

  ksc_slot_order #(
      .N(NumSources)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_i       (source_enq),
      .req_i       (source_ready),
      .pick_idx_o  (source_idx),
      .pick_valid_o(source_any)
  );

  // Build the record of the granted source
  done_t slot_record;
  done_t head_record;
  slot_t grant_slot;
  part_t grant_part;

  assign grant_slot = source_idx[SlotW-1:0];
  assign grant_part = source_idx[PartW-1:0];

  always_comb begin
    slot_record = '0;
    slot_record.launch_id = info_q[grant_slot].launch_id;
    slot_record.part = info_q[grant_slot].part;
    slot_record.slot = grant_slot;
    slot_record.status = status_q[grant_slot];
    slot_record.cause = TRAP_NONE;
    if (status_q[grant_slot] == DONE_TRAP) begin
      slot_record.cause = cause_q[grant_slot];
      slot_record.pc = trap_pc_q[grant_slot];
    end
    head_record = '0;
    head_record.launch_id = head_launch_id[grant_part];
    head_record.part = grant_part;
    head_record.status = head_status[grant_part];
    head_record.cause = TRAP_NONE;
  end

  always_comb begin
    done_valid_d = done_valid_q;
    done_d = done_q;
    done_src_d = done_src_q;
    if (done_load) begin
      done_valid_d = source_any;
      done_src_d = source_idx;
      done_d = (source_idx < SourceW'(NumSlots)) ? slot_record : head_record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
      done_src_q <= '0;
    end else begin
      done_valid_q <= done_valid_d;
      done_q <= done_d;
      done_src_q <= done_src_d;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // Blocks returned by accepted completions and taken by allocation
  logic [NumBlocks-1:0] block_release;
  logic [NumBlocks-1:0] block_take;

  always_comb begin
    block_release = '0;
    block_take = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int k = 0; k < BlocksPerWarp; k++) begin
        if (slot_ack[s] && (NeedW'(k) < nblocks_q[s])) begin
          block_release[table_q[s][k]] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      if (alloc_valid[p]) begin
        block_take[alloc_block[p]] = 1'b1;
      end
    end
  end

  assign free_d = (free_q | block_release) & ~block_take;

  // Exits, ignoring the stale level in the cycle of warp_init_o
  logic [NumSlots-1:0] exited;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      exited[s] = warp_exited_i[s] && !(warp_init_q.valid && (warp_init_q.slot == SlotW'(s)));
    end
  end

  // Slot lifecycle
  logic [NumSlots-1:0] slot_finished;

  always_comb begin
    state_d = state_q;
    info_d = info_q;
    table_d = table_q;
    nblocks_d = nblocks_q;
    inflight_d = inflight_q;
    stop_d = stop_q;
    settle_d = settle_q;
    trapped_d = trapped_q;
    cause_d = cause_q;
    trap_pc_d = trap_pc_q;
    trap_seq_d = trap_seq_q;
    status_d = status_q;
    completes = '0;

    for (int s = 0; s < NumSlots; s++) begin
      // Count instructions in flight
      inflight_d[s] = inflight_q[s] + InflightW'(issue_hit[s]) - InflightW'(retire_count[s]);

      // Record the oldest trap, which may retire after a younger one
      if (trap_take[s]) begin
        trapped_d[s] = 1'b1;
        cause_d[s]   = trap_cause[s];
        trap_pc_d[s] = trap_pc[s];
        trap_seq_d[s] = trap_seq[s];
      end

      if (state_q[s] == SlotRun) begin
        // Stop on trap, exit or flush
        if (trap_now[s] || exited[s] || part_flush[info_q[s].part]) begin
          stop_d[s] = 1'b1;
        end
        if (stop_q[s] && (settle_q[s] != SettleW'(SettleCycles))) begin
          settle_d[s] = settle_q[s] + 1'b1;
        end

        // Complete once nothing of the warp is left in flight
        if (stop_q[s] && (settle_q[s] == SettleW'(SettleCycles)) && (inflight_q[s] == '0) &&
            !issue_hit[s] && !fetch_busy_i[s]) begin
          completes[s] = 1'b1;
          state_d[s]   = SlotDone;
          if (part_flush[info_q[s].part]) begin
            status_d[s] = part_halting[info_q[s].part] ? DONE_FAULTED : DONE_KILLED;
          end else if (trapped_q[s] || trap_hit[s]) begin
            status_d[s] = DONE_TRAP;
          end else begin
            status_d[s] = DONE_OK;
          end
        end
      end

      // Free the slot once the completion is taken
      if (slot_ack[s]) begin
        state_d[s] = SlotFree;
      end
    end

    for (int p = 0; p < NumParts; p++) begin
      // Take a slot for a launch
      if (claim[p]) begin
        state_d[claim_slot[p]] = SlotLaunch;
        info_d[claim_slot[p]].part = PartW'(p);
        info_d[claim_slot[p]].launch_id = claim_launch[p].launch_id;
        info_d[claim_slot[p]].cta = claim_launch[p].cta;
        info_d[claim_slot[p]].arg = claim_launch[p].arg;
        info_d[claim_slot[p]].reg_count = claim_launch[p].reg_count;
        nblocks_d[claim_slot[p]] = claim_blocks[p];
        stop_d[claim_slot[p]] = 1'b0;
        settle_d[claim_slot[p]] = '0;
        trapped_d[claim_slot[p]] = 1'b0;
        cause_d[claim_slot[p]] = TRAP_NONE;
        trap_pc_d[claim_slot[p]] = '0;
      end

      // Record an allocated block
      if (alloc_valid[p]) begin
        table_d[alloc_slot[p]][alloc_idx[p]] = alloc_block[p];
      end

      // Start the warp
      if (init_grant[p]) begin
        state_d[init_req[p].slot] = SlotRun;
        stop_d[init_req[p].slot]  = part_flush[p];
      end
    end
  end

  // Ready to issue from the cycle after warp_init_o
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      ready_d[s] = (state_q[s] == SlotRun) && (state_d[s] == SlotRun) && !stop_d[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SlotFree};
      info_q <= '0;
      table_q <= '0;
      nblocks_q <= '0;
      inflight_q <= '0;
      stop_q <= '0;
      settle_q <= '0;
      trapped_q <= '0;
      cause_q <= '{default: TRAP_NONE};
      trap_pc_q <= '0;
      trap_seq_q <= '0;
      status_q <= '{default: DONE_OK};
      ready_q <= '0;
      free_q <= '1;
      warp_init_q <= '0;
    end else begin
      state_q <= state_d;
      info_q <= info_d;
      table_q <= table_d;
      nblocks_q <= nblocks_d;
      inflight_q <= inflight_d;
      stop_q <= stop_d;
      settle_q <= settle_d;
      trapped_q <= trapped_d;
      cause_q <= cause_d;
      trap_pc_q <= trap_pc_d;
      trap_seq_q <= trap_seq_d;
      status_q <= status_d;
      ready_q <= ready_d;
      free_q <= free_d;
      warp_init_q <= warp_init_d;
    end
  end

  assign warp_init_o   = warp_init_q;
  assign slot_info_o   = info_q;
  assign block_table_o = table_q;
  assign warp_ready_o  = ready_q;

  // Count a trap or an exit toward the barrier from the cycle after it, so that neither the held trap
  // lanes nor warp_exited_i reach the barrier sums. The warp_init_o cycle is masked again because
  // the exit level is still stale there.
  logic [NumSlots-1:0] exited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exited_q <= '0;
    end else begin
      exited_q <= exited;
    end
  end

  // CTA barriers
  logic [NumSlots-1:0] slot_live;
  logic [NumSlots-1:0][PartW+CtaW-1:0] slot_key;
  logic [NumParts-1:0][CtaW-1:0] claim_cta;
  logic [NumParts-1:0][CtaWarpsW-1:0] claim_warps;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_live[s] = (state_q[s] != SlotFree);
      slot_key[s] = {info_q[s].part, info_q[s].cta};
      slot_finished[s] = (state_q[s] == SlotDone) ||
                         ((state_q[s] == SlotRun) && (trapped_q[s] ||
                          (exited_q[s] && !(warp_init_q.valid && (warp_init_q.slot == SlotW'(s))))));
    end
    for (int p = 0; p < NumParts; p++) begin
      claim_cta[p]   = claim_launch[p].cta;
      claim_warps[p] = claim_launch[p].cta_warps;
    end
  end

  ksc_slot_barrier u_barrier (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_live_i    (part_live),
      .slot_live_i    (slot_live),
      .slot_key_i     (slot_key),
      .slot_finished_i(slot_finished),
      .store_pending_i(store_pending_i),
      .bar_arrive_i   (bar_arrive_i),
      .claim_valid_i  (claim),
      .claim_slot_i   (claim_slot),
      .claim_cta_i    (claim_cta),
      .claim_warps_i  (claim_warps),
      .free_valid_i   (done_ack && (done_src_q < SourceW'(NumSlots))),
      .free_slot_i    (done_src_q[SlotW-1:0]),
      .cta_active_o   (cta_active),
      .bar_release_o  (bar_release_o)
  );

  // Partitions holding anything
  always_comb begin
    part_held = launch_busy;
    for (int s = 0; s < NumSlots; s++) begin
      if (state_q[s] != SlotFree) begin
        part_held[info_q[s].part] = 1'b1;
      end
    end
  end

  // Register the launch ready bits, so no input reaches the launch port or the safety manager in the
  // same cycle. A draining partition that holds nothing closes its port, because its launches would all
  // be rejected and the safety manager may disable it at the next edge. A ready bit counts as resident,
  // so a launch taken in its cycle keeps the partition from leaving the draining state.
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      launch_ready_d[p] = ready_next[p] && ((part_cfg_i[p].state == PART_RUNNING) || part_held[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_ready_q <= '0;
    end else begin
      launch_ready_q <= launch_ready_d;
    end
  end

  assign launch_ready_o  = launch_ready_q;
  assign part_resident_o = part_held | launch_ready_q;

  // Owned slots without a warp or a completion, less the launches queued for them. A queue can hold more
  // launches than there are such slots, so the count stops at zero.
  logic [NumParts-1:0][SlotCountW-1:0] free_slots_q, free_slots_d;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [SlotCountW-1:0] idle;
      idle = '0;
      for (int s = 0; s < NumSlots; s++) begin
        idle += SlotCountW'((state_q[s] == SlotFree) && (core_cfg_i.slot_owner[s] == PartW'(p)));
      end
      free_slots_d[p] = (idle > queued[p]) ? idle - queued[p] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_slots_q <= '0;
    end else begin
      free_slots_q <= free_slots_d;
    end
  end

  assign free_slots_o = free_slots_q;

  // Records waiting at the completion port
  logic [SourceW:0] completion_count;

  always_comb begin
    completion_count = '0;
    for (int i = 0; i < NumSources; i++) begin
      completion_count += (SourceW + 1)'((i < NumSlots) ? (state_q[i] == SlotDone) :
                                                          head_done[i-NumSlots]);
    end
  end

  // The slot manager reads only the slot, part and valid of an issue
  logic unused_inputs;
  assign unused_inputs = ^{core_cfg_i.scrub_interval, issue_i};

  // Checks
  `KSC_ASSERT_HANDSHAKE(DoneHandshake, done_valid_o, done_ready_i, done_o)
  `KSC_ASSERT_KNOWN(LaunchValidKnown, launch_valid_i)
  `KSC_ASSERT(
      LaunchNeverDisabled,
      launch_valid_i && launch_ready_o[launch_i.part] |->
      (part_cfg_i[launch_i.part].state != PART_DISABLED) && (part_cfg_i[launch_i.part].state != PART_HALTED)
      && rf_init_done_i)
  `KSC_ASSERT(CompletionQueueBound, completion_count <= (SourceW + 1)'(CompletionBound))
  `KSC_ASSERT(
      DoneHoldsRecord,
      done_valid_q && (done_src_q < SourceW'(NumSlots)) |-> state_q[done_src_q[SlotW-1:0]] == SlotDone)
  `KSC_ASSERT(IssueToRunningWarp, issue_i.valid |-> state_q[issue_i.slot] == SlotRun)
  `KSC_ASSERT(IssueMatchesOwner, issue_i.valid |-> issue_i.part == info_q[issue_i.slot].part)
  `KSC_ASSERT(WarpInitOnce, warp_init_q.valid |-> state_q[warp_init_q.slot] == SlotRun)
  `KSC_ASSERT_KNOWN(DoneValidKnown, done_valid_o)

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `KSC_ASSERT(
        InflightNoUnderflow,
        {1'b0, inflight_q[s]} + (InflightW + 1)'(issue_hit[s]) >= (InflightW + 1)'(retire_count[s]))
    `KSC_ASSERT(InflightNoOverflow, !(issue_hit[s] && (inflight_q[s] == '1)))
    `KSC_ASSERT(RetireFromRunningWarp, retire_count[s] != '0 |-> state_q[s] == SlotRun)
    `KSC_ASSERT(CompletionNoOverwrite, completes[s] |-> state_q[s] != SlotDone)
    `KSC_ASSERT(NoRelaunchWhileFetchBusy,
                state_q[s] == SlotFree && state_d[s] == SlotLaunch |-> !fetch_busy_i[s])
    `KSC_ASSERT(ReadyOnlyRunning, warp_ready_o[s] |-> state_q[s] == SlotRun)
  end

  `KSC_ASSERT(BlockFreedOnce, (block_release & free_q) == '0)
  `KSC_ASSERT(BlockAllocatedOnce, (block_take & ~free_q) == '0)

endmodule
