// Partitioned scheduler

module ksc_scheduler
  import ksc_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  part_cfg_t  [ NumParts-1:0]               part_cfg_i,
  input  slot_info_t [ NumSlots-1:0]               slot_info_i,
  // Only valid and slot of warp_init and ctrl_done are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  warp_init_t                               warp_init_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [ NumSlots-1:0]               warp_ready_i,
  input  logic       [ NumSlots-1:0]               head_valid_i,
  input  dec_t       [ NumSlots-1:0]               head_i,
  input  logic       [ NumSlots-1:0]               hazard_free_i,
  input  logic       [ NumSlots-1:0]               trk_avail_i,
  input  logic       [ NumParts-1:0][MemCreditW-1:0] mem_credit_i,
  input  logic       [    NumCu-1:0]               cu_busy_i,
  input  part_t      [    NumCu-1:0]               cu_part_i,
  input  logic                                     cu_reclaim_busy_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctrl_done_t                               ctrl_done_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  mask_t      [ NumSlots-1:0]               active_mask_i,
  input  retire_t    [NumRetire-1:0]               retire_i,
  output issue_t                                   issue_o,
  output rank_t                                    rank_o,
  output logic       [ NumSlots-1:0][NumSlots-1:0] age_older_o,
  output logic       [ NumParts-1:0]               starve_wd_o,
  output logic       [ NumParts-1:0]               progress_wd_o,
  output logic       [ NumParts-1:0][ BudgetW-1:0] issued_o,
  output logic       [ NumParts-1:0][ BudgetW-1:0] reclaimed_o
);

  `include "ksc_assert.svh"

  localparam int unsigned UsedW = BudgetW + 1;
  localparam int unsigned AccW = BudgetW + WindowW;
  localparam int unsigned KeyW = LevelW + 1 + PartW;
  localparam int unsigned CuSumW = CuCountW + 2;

  // A pipe at full rate holds about six instructions between issue and retire (one every two
  // cycles over the collector, the pipe and the result pool). Two more cover staging.
  localparam int unsigned FlightCap = 8;
  localparam int unsigned FlightW = 5;

  // Window positions with a fixed role
  localparam logic [WindowW-1:0] LastPos = WindowW'(WindowCycles - 1);
  localparam logic [WindowW-1:0] NextWinPos0 = WindowW'(WindowCycles - 2);
  localparam logic [WindowW-1:0] LatchPos = WindowW'(WindowCycles - 3);

  // ------------------------------------------------------------------
  // State declarations
  // ------------------------------------------------------------------

  logic [WindowW-1:0] win_q;
  win_t win_num_q;
  logic first_q;

  // Configuration seen by the stage-1 decision and by the running window
  logic [NumParts-1:0][LevelW-1:0] level_s1_q, level_win_q;
  logic [NumParts-1:0][BudgetW-1:0] budget_s1_q, budget_win_q;
  logic [NumParts-1:0] slack_s1_q;

  logic [NumParts-1:0][BudgetW-1:0] count_q, count_d;
  logic [NumParts-1:0][BudgetW-1:0] reclaim_count_q, reclaim_count_d;
  logic [NumParts-1:0][AccW-1:0] pace_acc_q, pace_acc_d;
  logic [NumParts-1:0][BudgetW-1:0] issued_q, reclaimed_q;

  logic [PartW-1:0] rot_ptr_q;
  rank_t rank_q, rank_d;

  logic [NumParts-1:0][NumSlots-1:0] elig_q, elig_d;
  logic [NumParts-1:0] in_budget_q, in_budget_d;
  logic [NumParts-1:0] demand_q, demand_d;

  logic [NumSlots-1:0][SeqW-1:0] seq_q;
  logic [NumSlots-1:0] ctrl_pending_q;
  issue_t issue_q, issue_d;

  logic [NumSlots-1:0][NumSlots-1:0] older;

  // Stage-2 results
  logic [NumParts-1:0][NumSlots-1:0] cand;
  logic [NumParts-1:0][NumSlots-1:0] oldest;
  logic [NumParts-1:0] part_live;
  logic [NumParts-1:0] has_cand;
  logic [NumParts-1:0] pick_set;
  logic [NumParts-1:0] budget_demand;
  logic [NumParts-1:0] part_win;
  logic grant_valid;
  logic grant_reclaimed;
  part_t grant_part;
  slot_t grant_slot;
  logic [NumSlots-1:0] grant_vec;

  // ------------------------------------------------------------------
  // Window and configuration latch
  // ------------------------------------------------------------------

  // Sample level, budget and slack_en at position 1021, because the stage-1 decision made at
  // position 1022 is already for an issue in the next window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      win_num_q <= '0;
      first_q <= 1'b1;
      level_s1_q <= '0;
      budget_s1_q <= '0;
      slack_s1_q <= '0;
      level_win_q <= '0;
      budget_win_q <= '0;
    end else begin
      win_q   <= win_q + 1'b1;
      first_q <= 1'b0;
      if (win_q == LastPos) begin
        win_num_q <= win_num_q + 1'b1;
      end
      if (first_q || win_q == LatchPos) begin
        for (int p = 0; p < NumParts; p++) begin
          level_s1_q[p]  <= part_cfg_i[p].level;
          budget_s1_q[p] <= part_cfg_i[p].budget;
          slack_s1_q[p]  <= part_cfg_i[p].slack_en;
        end
      end
      if (first_q) begin
        for (int p = 0; p < NumParts; p++) begin
          level_win_q[p]  <= part_cfg_i[p].level;
          budget_win_q[p] <= part_cfg_i[p].budget;
        end
      end else if (win_q == LastPos) begin
        level_win_q  <= level_s1_q;
        budget_win_q <= budget_s1_q;
      end
    end
  end

  // ------------------------------------------------------------------
  // Issue counters and pace
  // ------------------------------------------------------------------

  // Count issue_o in the window that holds its cycle
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic hit;
      hit = issue_q.valid && (issue_q.part == part_t'(p));
      count_d[p] = count_q[p] + BudgetW'(hit);
      reclaim_count_d[p] = reclaim_count_q[p] + BudgetW'(hit && issue_q.reclaimed);
      pace_acc_d[p] = pace_acc_q[p] + AccW'(first_q ? part_cfg_i[p].budget : budget_win_q[p]);
      if (win_q == LastPos) begin
        pace_acc_d[p] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      reclaim_count_q <= '0;
      pace_acc_q <= '0;
      issued_q <= '0;
      reclaimed_q <= '0;
    end else begin
      pace_acc_q <= pace_acc_d;
      if (win_q == LastPos) begin
        issued_q <= count_d;
        reclaimed_q <= reclaim_count_d;
        count_q <= '0;
        reclaim_count_q <= '0;
      end else begin
        count_q <= count_d;
        reclaim_count_q <= reclaim_count_d;
      end
    end
  end

  assign issued_o = issued_q;
  assign reclaimed_o = reclaimed_q;

  // ------------------------------------------------------------------
  // Partition rank
  // ------------------------------------------------------------------

  // Order by level, then behind pace, then distance from the rotating pointer
  always_comb begin
    logic [NumParts-1:0][KeyW-1:0] key;
    logic behind;
    logic [PartW-1:0] rot;
    for (int p = 0; p < NumParts; p++) begin
      behind = ({count_q[p], WindowW'(0)} < AccW'(pace_acc_q[p]));
      rot = PartW'(NumParts - 1) - (PartW'(p) - rot_ptr_q);
      key[p] = {level_win_q[p], behind, rot};
      rank_d.in_budget[p] = (count_q[p] < budget_win_q[p]);
    end
    for (int p = 0; p < NumParts; p++) begin
      rank_d.pos[p] = '0;
      for (int q = 0; q < NumParts; q++) begin
        if (q != p && key[q] > key[p]) begin
          rank_d.pos[p] = rank_d.pos[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        rank_q.pos[p] <= PartW'(p);
      end
      rank_q.in_budget <= '0;
      rot_ptr_q <= '0;
    end else begin
      rank_q <= rank_d;
      // Move the pointer on in-budget grants only, so reclaimed work leaves the order of the
      // in-budget partitions as it would be without it
      if (grant_valid && !grant_reclaimed) begin
        rot_ptr_q <= grant_part + 1'b1;
      end
    end
  end

  assign rank_o = rank_q;

  // ------------------------------------------------------------------
  // Age order
  // ------------------------------------------------------------------

  ksc_age_matrix #(
    .N(NumSlots)
  ) u_age (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(warp_init_i.valid),
    .alloc_idx_i  (warp_init_i.slot),
    .older_o      (older)
  );

  assign age_older_o = older;

  // ------------------------------------------------------------------
  // Stage 1: eligibility
  // ------------------------------------------------------------------

  // The grant of this cycle issues next cycle and issue_o issues now. Neither is visible yet in
  // head, scoreboard, tracker or the collector's busy flags, so both are masked out and counted as
  // pending. Reclaimed ones hold the reclaim unit and no ordinary unit.
  logic [NumParts-1:0] pend_issue;
  logic [NumParts-1:0] pend_grant;
  logic [NumParts-1:0] pend_issue_ord;
  logic [NumParts-1:0] pend_grant_ord;
  logic [NumParts-1:0][UsedW-1:0] used;
  logic [NumParts-1:0][CuCountW-1:0] cu_held;
  logic [NumParts-1:0][CuCountW-1:0] cu_unmet;
  logic [NumParts-1:0] cu_spare;
  logic [NumParts-1:0] may_issue;
  logic [CuCountW-1:0] cu_taken;
  logic [CuCountW-1:0] cu_free;
  logic [CuSumW-1:0] unmet_sum;
  logic reclaim_free;
  logic [NumSlots-1:0] warp_ok;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      pend_issue[p] = issue_q.valid && (issue_q.part == part_t'(p));
      pend_grant[p] = grant_valid && (grant_part == part_t'(p));
      pend_issue_ord[p] = pend_issue[p] && !issue_q.reclaimed;
      pend_grant_ord[p] = pend_grant[p] && !grant_reclaimed;
    end
    reclaim_free = !cu_reclaim_busy_i && !(issue_q.valid && issue_q.reclaimed) &&
                   !(grant_valid && grant_reclaimed);
  end

  // Count budget use of the window that the decided issue lands in
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      if (win_q == NextWinPos0) begin
        used[p] = '0;
      end else if (win_q == LastPos) begin
        used[p] = UsedW'(pend_grant[p]);
      end else begin
        used[p] = UsedW'(count_q[p]) + UsedW'(pend_issue[p]) + UsedW'(pend_grant[p]);
      end
      in_budget_d[p] = (used[p] < UsedW'(budget_s1_q[p]));
    end
  end

  // Count ordinary collector units held and free, pending ones included
  always_comb begin
    cu_taken = CuCountW'(|pend_issue_ord) + CuCountW'(|pend_grant_ord);
    for (int p = 0; p < NumParts; p++) begin
      cu_held[p] = CuCountW'(pend_issue_ord[p]) + CuCountW'(pend_grant_ord[p]);
    end
    for (int u = 0; u < NumCu; u++) begin
      if (cu_busy_i[u]) begin
        cu_taken = cu_taken + 1'b1;
        cu_held[cu_part_i[u]] = cu_held[cu_part_i[u]] + 1'b1;
      end
    end
    cu_free   = (cu_taken >= CuCountW'(NumCu)) ? '0 : CuCountW'(NumCu) - cu_taken;
    unmet_sum = '0;
    // Reserve units for in-budget partitions with demand. The flags come from the previous
    // decision to keep the grant off this path, which moves a reservation by one cycle at most.
    for (int p = 0; p < NumParts; p++) begin
      logic [CuCountW-1:0] short;
      short = (cu_held[p] < part_cfg_i[p].cu_min) ? part_cfg_i[p].cu_min - cu_held[p] : '0;
      cu_unmet[p] = (demand_q[p] && in_budget_q[p]) ? short : '0;
      unmet_sum = unmet_sum + CuSumW'(cu_unmet[p]);
    end
  end

  // Apply the collector rule and the budget rule per partition
  // An in-budget partition takes an ordinary unit, a partition past its budget only the reclaim
  // unit, so slack_en never lends an in-budget partition a unit the ordinary rule refuses.
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic below_min;
      logic [CuSumW-1:0] others_unmet;
      below_min = (cu_held[p] < part_cfg_i[p].cu_min) && (cu_free != '0);
      others_unmet = unmet_sum - CuSumW'(cu_unmet[p]);
      cu_spare[p] = (CuSumW'(cu_free) > others_unmet);
      may_issue[p] = ((part_cfg_i[p].state == PART_RUNNING) ||
                      (part_cfg_i[p].state == PART_DRAINING)) &&
                     (in_budget_d[p] ? (below_min || cu_spare[p]) :
                                       (slack_s1_q[p] && reclaim_free));
    end
  end

  // Count in-budget INT and FMA instructions from issue to retire
  // The grant of this cycle is left out to keep stage 2 off this path, so a pipe can reach one
  // more than FlightCap. Reclaimed instructions have their own staging place and pool entry, so
  // they are not counted.
  logic [NumSlots-1:0] head_int, head_fma;
  logic issue_int, issue_fma;
  logic [FlightW-1:0] int_flight_q, fma_flight_q;
  logic [FlightW-1:0] int_base, fma_base;
  logic int_room, fma_room;
  logic int_retire, fma_retire;
  logic [NumSlots-1:0] pipe_ok;

  assign int_retire = retire_i[RetireInt].valid && !retire_i[RetireInt].reclaimed;
  assign fma_retire = retire_i[RetireFma].valid && !retire_i[RetireFma].reclaimed;

  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      head_int[w] = (head_i[w].pipe == PIPE_INT);
      head_fma[w] = (head_i[w].pipe == PIPE_FMA);
    end
    issue_int = issue_q.valid && !issue_q.reclaimed && (issue_q.inst.pipe == PIPE_INT);
    issue_fma = issue_q.valid && !issue_q.reclaimed && (issue_q.inst.pipe == PIPE_FMA);
    int_base  = int_flight_q + FlightW'(issue_int);
    fma_base  = fma_flight_q + FlightW'(issue_fma);
    int_room  = (int_base < FlightW'(FlightCap));
    fma_room  = (fma_base < FlightW'(FlightCap));
    for (int w = 0; w < NumSlots; w++) begin
      pipe_ok[w] = (!head_int[w] || int_room) && (!head_fma[w] || fma_room);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_flight_q <= '0;
      fma_flight_q <= '0;
    end else begin
      int_flight_q <= int_base - FlightW'(int_retire);
      fma_flight_q <= fma_base - FlightW'(fma_retire);
    end
  end

  // Count memory places taken by the issue and the grant in flight, which the credit does not
  // show yet
  logic [NumSlots-1:0] head_mem;
  logic [NumParts-1:0] mem_room;

  always_comb begin
    logic grant_mem;
    logic issue_mem;
    for (int w = 0; w < NumSlots; w++) begin
      head_mem[w] = (head_i[w].pipe == PIPE_MEM);
    end
    grant_mem = |(grant_vec & head_mem);
    issue_mem = issue_q.valid && (issue_q.inst.pipe == PIPE_MEM);
    for (int p = 0; p < NumParts; p++) begin
      logic [MemCreditW:0] mem_used;
      mem_used = (MemCreditW + 1)'(issue_mem && pend_issue[p]) +
                 (MemCreditW + 1)'(grant_mem && pend_grant[p]);
      mem_room[p] = ({1'b0, mem_credit_i[p]} > mem_used);
    end
  end

  // Combine per-warp readiness
  // A warp of an in-budget partition whose pipe has FlightCap instructions in flight waits while
  // the partition has another warp that can issue. Units queued for a saturated pipe then leave
  // room for the other pipe. The rule never takes a partition's last candidate, and it does not
  // apply to reclaimed work, which the counts leave out.
  logic [NumParts-1:0] has_free_pipe;

  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      warp_ok[w] = warp_ready_i[w] && head_valid_i[w] && hazard_free_i[w] && !ctrl_pending_q[w] &&
                   (!head_mem[w] || (trk_avail_i[w] && mem_room[slot_info_i[w].part])) &&
                   !grant_vec[w] &&
                   !(issue_q.valid && (issue_q.slot == slot_t'(w)));
    end
    for (int p = 0; p < NumParts; p++) begin
      has_free_pipe[p] = 1'b0;
      for (int w = 0; w < NumSlots; w++) begin
        has_free_pipe[p] |= warp_ok[w] && pipe_ok[w] && (slot_info_i[w].part == part_t'(p));
      end
      for (int w = 0; w < NumSlots; w++) begin
        elig_d[p][w] = warp_ok[w] && (slot_info_i[w].part == part_t'(p)) && may_issue[p] &&
                       (pipe_ok[w] || !has_free_pipe[p] || !in_budget_d[p]);
      end
    end
  end

  // Flag partitions with a warp that passes every test but the collector and pipe rules
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      demand_d[p] = ((part_cfg_i[p].state == PART_RUNNING) ||
                     (part_cfg_i[p].state == PART_DRAINING)) &&
                    |(warp_ok & slot_mask(part_t'(p)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q <= '0;
      in_budget_q <= '0;
      demand_q <= '0;
    end else begin
      elig_q <= elig_d;
      in_budget_q <= in_budget_d;
      demand_q <= demand_d;
    end
  end

  // ------------------------------------------------------------------
  // Stage 2: oldest warp per partition, then one partition by rank
  // ------------------------------------------------------------------

  // Drop a partition that left RUNNING or DRAINING and a warp that lost warp_ready since stage 1
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_live[p] = (part_cfg_i[p].state == PART_RUNNING) ||
                     (part_cfg_i[p].state == PART_DRAINING);
      cand[p] = part_live[p] ? (elig_q[p] & warp_ready_i) : '0;
      has_cand[p] = |cand[p];
    end
  end

  // Find the oldest candidate of each partition
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int w = 0; w < NumSlots; w++) begin
        logic [NumSlots-1:0] self;
        self = '0;
        self[w] = 1'b1;
        oldest[p][w] = cand[p][w] && (&(~cand[p] | older[w] | self));
      end
    end
  end

  // Prefer in-budget partitions; reclaim only when none of them has demand
  // A partition refused a unit or waiting for a pipe has demand but no candidate, and its slot is
  // not idle.
  always_comb begin
    budget_demand = demand_q & in_budget_q & part_live;
    if (|(has_cand & in_budget_q)) begin
      pick_set = has_cand & in_budget_q;
    end else if (|budget_demand) begin
      pick_set = '0;
    end else begin
      pick_set = has_cand & ~in_budget_q;
    end
    for (int p = 0; p < NumParts; p++) begin
      part_win[p] = pick_set[p];
      for (int q = 0; q < NumParts; q++) begin
        if (q != p && pick_set[q] && rank_q.pos[q] <= rank_q.pos[p]) begin
          part_win[p] = 1'b0;
        end
      end
    end
    grant_part = '0;
    grant_vec  = '0;
    for (int p = 0; p < NumParts; p++) begin
      if (part_win[p]) begin
        grant_part = part_t'(p);
        grant_vec  = oldest[p];
      end
    end
    grant_valid = |grant_vec;
    grant_reclaimed = !(|(has_cand & in_budget_q));
    grant_slot  = '0;
    for (int w = 0; w < NumSlots; w++) begin
      if (grant_vec[w]) begin
        grant_slot = slot_t'(w);
      end
    end
  end

  // ------------------------------------------------------------------
  // Issue register and per-warp state
  // ------------------------------------------------------------------

  always_comb begin
    issue_d = '0;
    issue_d.valid = grant_valid;
    issue_d.slot = grant_slot;
    issue_d.part = grant_part;
    issue_d.seq = seq_q[grant_slot];
    issue_d.reclaimed = grant_valid && grant_reclaimed;
    // Name the window of the issue cycle, the next one when the grant is in the last position
    issue_d.win = win_num_q + win_t'(win_q == LastPos);
    issue_d.active = active_mask_i[grant_slot];
    issue_d.inst = head_i[grant_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      seq_q <= '0;
      ctrl_pending_q <= '0;
    end else begin
      issue_q <= issue_d;
      for (int w = 0; w < NumSlots; w++) begin
        if (warp_init_i.valid && warp_init_i.slot == slot_t'(w)) begin
          seq_q[w] <= '0;
          ctrl_pending_q[w] <= 1'b0;
        end else begin
          if (grant_valid && grant_slot == slot_t'(w)) begin
            seq_q[w] <= seq_q[w] + 1'b1;
          end
          if (issue_q.valid && issue_q.slot == slot_t'(w) && issue_q.inst.pipe == PIPE_CTRL) begin
            ctrl_pending_q[w] <= 1'b1;
          end else if (ctrl_done_i.valid && ctrl_done_i.slot == slot_t'(w)) begin
            ctrl_pending_q[w] <= 1'b0;
          end
        end
      end
    end
  end

  assign issue_o = issue_q;

  // ------------------------------------------------------------------
  // Watchdogs
  // ------------------------------------------------------------------

  logic [NumParts-1:0][WatchdogW-1:0] starve_count_q, progress_count_q;
  logic [NumParts-1:0] starve_pulse_q, progress_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_count_q   <= '0;
      progress_count_q <= '0;
      starve_pulse_q   <= '0;
      progress_pulse_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        logic starved;
        logic resident;
        logic retired;
        logic [WatchdogW-1:0] starve_limit;
        logic [WatchdogW-1:0] progress_limit;
        starve_limit = part_cfg_i[p].starve_limit;
        progress_limit = part_cfg_i[p].progress_limit;

        // Starvation: in budget with a candidate and no grant
        starved = in_budget_q[p] && has_cand[p] && !pend_grant[p];
        starve_pulse_q[p] <= 1'b0;
        if (starve_limit == '0 || pend_grant[p]) begin
          starve_count_q[p] <= '0;
        end else if (starved && starve_count_q[p] < starve_limit) begin
          starve_count_q[p] <= starve_count_q[p] + 1'b1;
          starve_pulse_q[p] <= (starve_count_q[p] + 1'b1 == starve_limit);
        end

        // Progress: ready warps and no retire of the partition
        resident = |(warp_ready_i & slot_mask(part_t'(p)));
        retired  = 1'b0;
        for (int l = 0; l < NumRetire; l++) begin
          retired |= retire_i[l].valid && (retire_i[l].part == part_t'(p));
        end
        progress_pulse_q[p] <= 1'b0;
        if (progress_limit == '0 || retired || !resident) begin
          progress_count_q[p] <= '0;
        end else if (progress_count_q[p] < progress_limit) begin
          progress_count_q[p] <= progress_count_q[p] + 1'b1;
          progress_pulse_q[p] <= (progress_count_q[p] + 1'b1 == progress_limit);
        end
      end
    end
  end

  // Select the slots whose current owner is partition p
  function automatic logic [NumSlots-1:0] slot_mask(input part_t part);
    for (int w = 0; w < NumSlots; w++) begin
      slot_mask[w] = (slot_info_i[w].part == part);
    end
  endfunction

  assign starve_wd_o   = starve_pulse_q;
  assign progress_wd_o = progress_pulse_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

`ifdef KSC_ASSERTIONS_ON
  logic [NumSlots-1:0] ready_d1, ready_d2;
  logic [NumSlots-1:0] hazard_free_d1, hazard_free_d2;
  logic [NumSlots-1:0] head_valid_d1, head_valid_d2;
  logic issue_valid_d1, issue_valid_d2;
  slot_t issue_slot_d1, issue_slot_d2;
  logic [NumParts-1:0][MemCreditW-1:0] mem_credit_d1, mem_credit_d2;
  logic [NumParts-1:0] mem_issue_d1, mem_issue_d2;
  logic [NumParts-1:0] mem_issue;
  logic [PartW-1:0] rot_expect_q;

  // Follow the rotating pointer through in-budget grants alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_expect_q <= '0;
    end else if (issue_d.valid && !issue_d.reclaimed) begin
      rot_expect_q <= issue_d.part + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      mem_issue[p] = issue_q.valid && (issue_q.inst.pipe == PIPE_MEM) && (issue_q.part == part_t'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_d1 <= '0;
      ready_d2 <= '0;
      hazard_free_d1 <= '0;
      hazard_free_d2 <= '0;
      head_valid_d1 <= '0;
      head_valid_d2 <= '0;
      issue_valid_d1 <= 1'b0;
      issue_valid_d2 <= 1'b0;
      issue_slot_d1 <= '0;
      issue_slot_d2 <= '0;
      mem_credit_d1 <= '0;
      mem_credit_d2 <= '0;
      mem_issue_d1 <= '0;
      mem_issue_d2 <= '0;
    end else begin
      ready_d1 <= warp_ready_i;
      ready_d2 <= ready_d1;
      hazard_free_d1 <= hazard_free_i;
      hazard_free_d2 <= hazard_free_d1;
      head_valid_d1 <= head_valid_i;
      head_valid_d2 <= head_valid_d1;
      issue_valid_d1 <= issue_q.valid;
      issue_valid_d2 <= issue_valid_d1;
      issue_slot_d1 <= issue_q.slot;
      issue_slot_d2 <= issue_slot_d1;
      mem_credit_d1 <= mem_credit_i;
      mem_credit_d2 <= mem_credit_d1;
      mem_issue_d1 <= mem_issue;
      mem_issue_d2 <= mem_issue_d1;
    end
  end

  // Check each memory issue against the credit that stage 1 saw two cycles before
  logic [NumParts-1:0] mem_place_ok;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      mem_place_ok[p] = !mem_issue[p] ||
                        ({1'b0, mem_credit_d2[p]} >
                         (MemCreditW + 1)'(mem_issue_d2[p]) + (MemCreditW + 1)'(mem_issue_d1[p]));
    end
  end

  `KSC_ASSERT(OneGrantPerCycle, $onehot0(grant_vec))
  `KSC_ASSERT(GrantIsEligible, (grant_vec & ~(elig_q[0] | elig_q[1] | elig_q[2] | elig_q[3])) == '0)
  `KSC_ASSERT_IF(GrantHasSlot, |pick_set, grant_vec != '0)
  `KSC_ASSERT_IF(
    IssuedWarpWasReady, issue_q.valid,
    ready_d2[issue_q.slot] && head_valid_d2[issue_q.slot] && hazard_free_d2[issue_q.slot])
  `KSC_ASSERT_IF(NoIssueWithCtrlPending, issue_q.valid, !ctrl_pending_q[issue_q.slot])
  `KSC_ASSERT_IF(
    NoRepeatWithinThree, issue_q.valid,
    !(issue_valid_d1 && issue_slot_d1 == issue_q.slot) && !(issue_valid_d2 && issue_slot_d2 == issue_q.slot))
  `KSC_ASSERT_IF(
    BudgetNotExceeded, issue_q.valid && !issue_q.reclaimed,
    (count_q[issue_q.part] - reclaim_count_q[issue_q.part]) < budget_win_q[issue_q.part])
  `KSC_ASSERT_IF(IssueHasFreeUnit, issue_q.valid && !issue_q.reclaimed, !(&cu_busy_i))
  `KSC_ASSERT_IF(ReclaimedIssueHasReclaimUnit, issue_q.valid && issue_q.reclaimed, !cu_reclaim_busy_i)
  `KSC_ASSERT_IF(ReclaimGrantUnitFree, grant_valid && grant_reclaimed,
                 !cu_reclaim_busy_i && !(issue_q.valid && issue_q.reclaimed))
  `KSC_ASSERT_IF(ReclaimGrantMatchesBudget, grant_valid, grant_reclaimed == !in_budget_q[grant_part])
  `KSC_ASSERT(RotationOnInBudgetGrant, rot_ptr_q == rot_expect_q)
  `KSC_ASSERT_IF(ReclaimOnlyWithoutBudgetDemand, grant_valid && !in_budget_q[grant_part],
                 !(|(demand_q & in_budget_q & part_live)))
  `KSC_ASSERT(MemIssueHasPlace, mem_place_ok == '1)
  `KSC_ASSERT_IF(IssueWindowOfIssueCycle, issue_q.valid, issue_q.win == win_num_q)
  `KSC_ASSERT(CollectorNotOversubscribed, cu_taken <= CuCountW'(NumCu))
  `KSC_ASSERT_IF(IntRetireWasIssued, int_retire, int_base != '0)
  `KSC_ASSERT_IF(FmaRetireWasIssued, fma_retire, fma_base != '0)
  `KSC_ASSERT(FlightNoOverflow, (int_base != '1) && (fma_base != '1))
  `KSC_ASSERT_KNOWN(IssueValidKnown, issue_q.valid)

  for (genvar p = 0; p < NumParts; p++) begin : g_rank_check
    for (genvar q = p + 1; q < NumParts; q++) begin : g_pair
      `KSC_ASSERT(RankUnique, rank_q.pos[p] != rank_q.pos[q])
    end
  end
`endif

endmodule
