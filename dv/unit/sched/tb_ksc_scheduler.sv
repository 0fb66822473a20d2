// Scheduler unit testbench

module tb_ksc_scheduler;
  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned ProgLen = 4096;
  localparam int unsigned FlightCap = 8;

  logic                                     clk;
  logic                                     rst_n;

  part_cfg_t  [ NumParts-1:0]               part_cfg;
  slot_info_t [ NumSlots-1:0]               slot_info;
  warp_init_t                               warp_init;
  logic       [ NumSlots-1:0]               warp_ready;
  logic       [ NumSlots-1:0]               head_valid;
  dec_t       [ NumSlots-1:0]               head;
  logic       [ NumSlots-1:0]               hazard_free;
  logic       [ NumSlots-1:0]               trk_avail;
  logic       [ NumParts-1:0][MemCreditW-1:0] mem_credit;
  logic       [    NumCu-1:0]               cu_busy;
  part_t      [    NumCu-1:0]               cu_part;
  logic                                     cu_reclaim_busy;
  ctrl_done_t                               ctrl_done;
  mask_t      [ NumSlots-1:0]               active_mask;
  retire_t    [NumRetire-1:0]               retire;
  issue_t                                   issue;
  rank_t                                    rank;
  logic       [ NumSlots-1:0][NumSlots-1:0] age_older;
  logic       [ NumParts-1:0]               starve_wd;
  logic       [ NumParts-1:0]               progress_wd;
  logic       [ NumParts-1:0][ BudgetW-1:0] issued;
  logic       [ NumParts-1:0][ BudgetW-1:0] reclaimed;

  ksc_scheduler dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .part_cfg_i   (part_cfg),
    .slot_info_i  (slot_info),
    .warp_init_i  (warp_init),
    .warp_ready_i (warp_ready),
    .head_valid_i (head_valid),
    .head_i       (head),
    .hazard_free_i(hazard_free),
    .trk_avail_i  (trk_avail),
    .mem_credit_i (mem_credit),
    .cu_busy_i    (cu_busy),
    .cu_part_i    (cu_part),
    .cu_reclaim_busy_i(cu_reclaim_busy),
    .ctrl_done_i  (ctrl_done),
    .active_mask_i(active_mask),
    .retire_i     (retire),
    .issue_o      (issue),
    .rank_o       (rank),
    .age_older_o  (age_older),
    .starve_wd_o  (starve_wd),
    .progress_wd_o(progress_wd),
    .issued_o     (issued),
    .reclaimed_o  (reclaimed)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Environment settings of one trial
  // ------------------------------------------------------------------

  int errors;
  bit env_on;  // model state advances
  bit warp_used[NumSlots];
  bit launched[NumSlots];
  bit warp_dep[NumSlots];  // each instruction reads the previous destination
  int warp_ctrl_every[NumSlots];  // every n-th instruction is a control one, 0 = none
  int ready_at[NumSlots];  // cycle at which warp_ready rises
  int sb_latency;
  int cu_hold;
  int ctrl_delay;
  int retire_every;  // retire a partition-0 event every n cycles, 0 = never
  pipe_e warp_pipe[NumSlots];  // pipe of every non-control instruction of the warp
  int warp_len[NumSlots];  // instructions in the warp's program
  int retire_lag;  // cycles from a unit's release to the retire of its INT or FMA instruction
  int mem_hold_max;  // a memory place stays taken 0 to this many cycles after the issue
  int mem_hold_fixed;  // or exactly this many, when not negative

  // Model state
  int cyc;
  int ptr[NumSlots];
  int seq_model[NumSlots];
  int pend_exp[NumSlots][MaxRegs];
  bit ctrl_out[NumSlots];
  int ctrl_done_at[NumSlots];
  int cu_free_at[NumCu];
  pipe_e cu_pipe[NumCu];
  part_t cu_owner[NumCu];
  // Reclaimed instructions in the reclaim unit, each busy before its cycle. The unit holds one, but
  // the model keeps every one it is given so that a clash is reported and nothing is lost.
  int rcl_free_at[$];
  pipe_e rcl_pipe[$];
  part_t rcl_owner[$];
  int rcl_unit_clash;  // reclaimed issues that found the reclaim unit busy
  int retire_due[2][$];
  part_t retire_part[2][$];
  bit retire_rcl[2][$];
  int in_flight[2];
  int max_in_flight[2];
  int pipe_issues[2];
  int win_count[NumParts];
  int win_inb[NumParts];
  int win_rcl[NumParts];
  int last_count[NumParts];
  int last_rcl[NumParts];
  int windows_done;
  int total_issues;
  int issues_per_part[NumParts];
  int max_held[NumParts];
  int rot_ptr_model;
  rank_t rank_exp;
  bit rank_exp_valid;
  int budget_now[NumParts];  // budget of the running window per the contract
  int budget_next[NumParts];
  int level_win[NumParts];
  int last_issue_pos[NumParts];
  int first_issue_cycle;
  int starve_pulses[NumParts];
  int progress_pulses[NumParts];
  int starve_pulse_cycle[NumParts];
  int progress_pulse_cycle[NumParts];
  int issue_cycles[$];
  int issue_parts[$];
  bit issue_rcl[$];
  int issue_slots[$];
  int mem_out[NumParts];  // memory places taken, as the memory pipe counts them
  int mem_return_at[NumParts][$];
  int mem_issues[NumParts];
  int mem_violations;
  int max_mem_out[NumParts];
  int win_issues[1 << WinTagW];
  bit [5:0] demand_hist[NumParts];  // firm demand in each of the last six cycles, newest in bit 0
  int reclaims_per_part[NumParts];
  int watch_from;  // cycle from which min_reached_at is recorded
  int min_reached_at[NumParts];
  int rcl_beside_demand;  // reclaimed issues while an in-budget partition had firm demand

  // Build instruction i of warp w
  function automatic dec_t inst_of(int w, int i);
    dec_t d;
    d = '0;
    d.pc = 32'h1000_0000 + 32'(w) * 32'h0001_0000 + 32'(i) * 8;
    d.opcode = (warp_pipe[w] == PIPE_FMA) ? OP_FADD : (warp_pipe[w] == PIPE_MEM) ? OP_LDG : OP_IADD;
    d.pipe = warp_pipe[w];
    if (warp_ctrl_every[w] != 0 && (i % warp_ctrl_every[w]) == warp_ctrl_every[w] - 1) begin
      d.opcode = OP_BRA;
      d.pipe = PIPE_CTRL;
      d.wr_kind = WR_NONE;
    end else if (warp_dep[w]) begin
      d.wr_kind = WR_REG;
      d.rd = RegIdxW'((i % 60) + 1);
      d.ra = RegIdxW'(((i + 59) % 60) + 1);
      d.reads_a = (i > 0);
    end else begin
      d.wr_kind = WR_NONE;
    end
    return d;
  endfunction

  // Drive head, readiness and hazards from model state
  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      warp_ready[w] = env_on && launched[w] && (cyc >= ready_at[w]);
      head_valid[w] = env_on && warp_used[w] && (ptr[w] < warp_len[w]);
      head[w] = inst_of(w, ptr[w]);
      hazard_free[w] = 1'b1;
      if (head[w].reads_a && cyc < pend_exp[w][head[w].ra]) hazard_free[w] = 1'b0;
      if (head[w].wr_kind == WR_REG && cyc < pend_exp[w][head[w].rd]) hazard_free[w] = 1'b0;
      active_mask[w] = 32'hFFFF_0000 | 32'(w);
    end
    for (int u = 0; u < NumCu; u++) begin
      cu_busy[u] = env_on && (cyc < cu_free_at[u]);
    end
    cu_reclaim_busy = 1'b0;
    foreach (rcl_free_at[i]) cu_reclaim_busy |= env_on && (cyc < rcl_free_at[i]);
  end

  assign trk_avail = '1;

  // Give the credits the memory pipe would show
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      mem_credit[p] = MemCreditW'(MemCredits - mem_out[p]);
    end
  end

  // Rank expected from the contract: level, behind pace, rotating pointer
  function automatic rank_t rank_model();
    rank_t r;
    int key[NumParts];
    int pos_in_win;
    pos_in_win = cyc % WindowCycles;
    for (int p = 0; p < NumParts; p++) begin
      int behind;
      int rot;
      behind = (win_count[p] * WindowCycles < budget_now[p] * pos_in_win) ? 1 : 0;
      rot = (NumParts - 1) - ((p - rot_ptr_model + NumParts) % NumParts);
      key[p] = level_win[p] * 8 + behind * 4 + rot;
      r.in_budget[p] = (win_count[p] < budget_now[p]);
    end
    for (int p = 0; p < NumParts; p++) begin
      int n;
      n = 0;
      for (int q = 0; q < NumParts; q++) if (q != p && key[q] > key[p]) n++;
      r.pos[p] = PartW'(n);
    end
    return r;
  endfunction

  // Firm demand: at least three warps of an in-budget partition pass every per-warp test of stage 1
  // apart from the collector and pipe rules, so that one of them is neither the grant nor the issue in
  // flight. Memory heads and the cycles near a window end are left out, because their timing is not
  // modelled to the cycle. The model judges the demand rules only on demand held six cycles running,
  // which the scheduler must see whatever cycle it samples it in.
  function automatic bit firm_demand(int q);
    int ready_warps;
    int pos_in_win;
    pos_in_win = cyc % WindowCycles;
    if (!(part_cfg[q].state inside {PART_RUNNING, PART_DRAINING})) return 1'b0;
    if (pos_in_win < 8 || pos_in_win > WindowCycles - 8) return 1'b0;
    if (win_count[q] + 3 >= budget_now[q]) return 1'b0;
    ready_warps = 0;
    for (int w = 0; w < NumSlots; w++) begin
      if (int'(slot_info[w].part) == q && warp_ready[w] && head_valid[w] && hazard_free[w] &&
          !ctrl_out[w] && head[w].pipe != PIPE_MEM) begin
        ready_warps++;
      end
    end
    return ready_warps >= 3;
  endfunction

  // ------------------------------------------------------------------
  // Checks and model update at every clock
  // ------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && env_on) begin
      int pos_in_win;
      rank_t rank_next;
      pos_in_win = cyc % WindowCycles;

      // Model the rank registered this cycle from counts before this cycle's issue
      if (issue.valid && !issue.reclaimed) rot_ptr_model = (int'(issue.part) + 1) % NumParts;
      rank_next = rank_model();

      // Compare the registered rank with the model of the previous cycle
      if (rank_exp_valid && rank !== rank_exp) begin
        $error("cycle %0d: rank %h expected %h", cyc, rank, rank_exp);
        errors++;
      end

      if (issue.valid) begin
        int w;
        int p;
        int free_units;
        int held[NumParts];
        int unmet[NumParts];
        int unmet_sum;
        dec_t exp_inst;
        w = int'(issue.slot);
        p = int'(issue.part);
        exp_inst = inst_of(w, ptr[w]);
        issue_cycles.push_back(cyc);
        issue_parts.push_back(p);
        issue_rcl.push_back(issue.reclaimed);
        issue_slots.push_back(w);

        // Check the issued instruction is the warp's head, once
        if (!warp_used[w] || issue.inst !== exp_inst || int'(issue.seq) != seq_model[w]) begin
          $error("cycle %0d: warp %0d issued pc %h seq %0d, expected pc %h seq %0d", cyc, w,
                 issue.inst.pc, issue.seq, exp_inst.pc, seq_model[w]);
          errors++;
        end
        if (p != int'(slot_info[w].part) || issue.active !== active_mask[w]) begin
          $error("cycle %0d: warp %0d issued with wrong partition or mask", cyc, w);
          errors++;
        end
        if (cyc < ready_at[w]) begin
          $error("cycle %0d: warp %0d issued before warp_ready", cyc, w);
          errors++;
        end

        // Check no source or destination was pending
        if ((exp_inst.reads_a && cyc < pend_exp[w][exp_inst.ra]) ||
            (exp_inst.wr_kind == WR_REG && cyc < pend_exp[w][exp_inst.rd])) begin
          $error("cycle %0d: warp %0d issued pc %h over a pending register", cyc, w, exp_inst.pc);
          errors++;
        end
        if (ctrl_out[w]) begin
          $error("cycle %0d: warp %0d issued with a control instruction pending", cyc, w);
          errors++;
        end

        // Check the window number against a counter that starts at 0 after reset
        if (issue.win !== win_t'(cyc / WindowCycles)) begin
          $error("cycle %0d: issue in window %0d carries win %0d", cyc, cyc / WindowCycles,
                 issue.win);
          errors++;
        end
        win_issues[issue.win]++;

        // Check the collector rule on the state the units show now. Only a partition with firm
        // demand counts its unmet minimum, so the model never asks for more than the rule reserves.
        // A reclaimed issue takes the reclaim unit and no ordinary one.
        free_units = 0;
        unmet_sum  = 0;
        for (int q = 0; q < NumParts; q++) held[q] = 0;
        for (int u = 0; u < NumCu; u++) begin
          if (cu_busy[u]) held[cu_part[u]]++;
          else free_units++;
        end
        for (int q = 0; q < NumParts; q++) begin
          unmet[q] = (held[q] < part_cfg[q].cu_min) ? int'(part_cfg[q].cu_min) - held[q] : 0;
          if (q == p || demand_hist[q] != '1) unmet[q] = 0;
          unmet_sum += unmet[q];
        end
        if (issue.reclaimed) begin
          if (cu_reclaim_busy) begin
            $error("cycle %0d: reclaimed issue of partition %0d with the reclaim unit busy", cyc, p);
            errors++;
            rcl_unit_clash++;
          end
        end else if (free_units == 0) begin
          $error("cycle %0d: issue with no free collector unit", cyc);
          errors++;
        end else if (!(held[p] < part_cfg[p].cu_min) && !(free_units > unmet_sum)) begin
          $error("cycle %0d: partition %0d took a unit reserved for others (held %0d free %0d unmet %0d)",
                 cyc, p, held[p], free_units, unmet_sum);
          errors++;
        end

        // Check budget and reclaim rules
        if (issue.reclaimed) begin
          if (!part_cfg[p].slack_en) begin
            $error("cycle %0d: reclaimed issue of partition %0d without slack_en", cyc, p);
            errors++;
          end
          if (win_inb[p] < budget_now[p]) begin
            $error("cycle %0d: partition %0d reclaimed while in budget", cyc, p);
            errors++;
          end
          for (int q = 0; q < NumParts; q++) begin
            if (q != p && demand_hist[q] == '1) begin
              $error("cycle %0d: partition %0d reclaimed while partition %0d had ready warps in budget",
                     cyc, p, q);
              errors++;
              rcl_beside_demand++;
            end
          end
          reclaims_per_part[p]++;
        end else if (win_inb[p] >= budget_now[p]) begin
          $error("cycle %0d: partition %0d exceeded budget %0d", cyc, p, budget_now[p]);
          errors++;
        end

        // Update the model: pop, scoreboard, unit, control
        ptr[w] <= ptr[w] + 1;
        seq_model[w] <= seq_model[w] + 1;
        if (exp_inst.wr_kind == WR_REG) pend_exp[w][exp_inst.rd] <= cyc + 1 + sb_latency;
        if (exp_inst.pipe == PIPE_CTRL) begin
          ctrl_out[w] <= 1'b1;
          ctrl_done_at[w] <= cyc + ctrl_delay;
        end
        if (issue.reclaimed) begin
          rcl_free_at.push_back(cyc + 1 + cu_hold);
          rcl_pipe.push_back(exp_inst.pipe);
          rcl_owner.push_back(part_t'(p));
        end else begin
          for (int u = 0; u < NumCu; u++) begin
            if (!cu_busy[u]) begin
              cu_free_at[u] <= cyc + 1 + cu_hold;
              cu_part[u] <= part_t'(p);
              cu_pipe[u] <= exp_inst.pipe;
              cu_owner[u] <= part_t'(p);
              held[p]++;
              if (held[p] > max_held[p]) max_held[p] = held[p];
              break;
            end
          end
        end
        // Count in-budget INT and FMA instructions in flight, as the flight rule does
        if (exp_inst.pipe inside {PIPE_INT, PIPE_FMA} && !issue.reclaimed) begin
          int k;
          k = (exp_inst.pipe == PIPE_FMA) ? 1 : 0;
          in_flight[k]++;
          pipe_issues[k]++;
          if (in_flight[k] > max_in_flight[k]) max_in_flight[k] = in_flight[k];
        end
        win_count[p]++;
        if (issue.reclaimed) win_rcl[p]++;
        else win_inb[p]++;
        last_issue_pos[p] = pos_in_win;
        total_issues++;
        issues_per_part[p]++;
        if (first_issue_cycle < 0) first_issue_cycle = cyc;
      end

      // Take a memory place at the issue and return it after the hold
      for (int p = 0; p < NumParts; p++) begin
        int taken;
        taken = mem_out[p];
        if (mem_return_at[p].size() > 0 && mem_return_at[p][0] <= cyc) begin
          void'(mem_return_at[p].pop_front());
          taken--;
        end
        if (issue.valid && int'(issue.part) == p && issue.inst.pipe == PIPE_MEM) begin
          if (mem_out[p] >= MemCredits) begin
            $error("cycle %0d: memory issue of partition %0d without a credit", cyc, p);
            errors++;
            mem_violations++;
          end
          mem_issues[p]++;
          mem_return_at[p].push_back(cyc + 1 + ((mem_hold_fixed >= 0) ? mem_hold_fixed :
                                                 $urandom_range(0, mem_hold_max)));
          taken++;
        end
        mem_out[p] <= taken;
        if (taken > max_mem_out[p]) max_mem_out[p] = taken;
      end

      // Release control instructions
      ctrl_done <= '0;
      for (int w = 0; w < NumSlots; w++) begin
        if (ctrl_out[w] && cyc + 1 == ctrl_done_at[w]) begin
          ctrl_done.valid <= 1'b1;
          ctrl_done.slot <= slot_t'(w);
          ctrl_done.redirect <= 1'b0;
        end
        if (ctrl_out[w] && cyc == ctrl_done_at[w]) ctrl_out[w] <= 1'b0;
      end

      // Retire INT and FMA instructions a while after their unit is released, one per lane and
      // cycle, so the scheduler's pipe counts see what the write-back would report
      for (int u = 0; u < NumCu; u++) begin
        if (cu_busy[u] && cyc + 1 == cu_free_at[u] && cu_pipe[u] inside {PIPE_INT, PIPE_FMA}) begin
          int k;
          k = (cu_pipe[u] == PIPE_FMA) ? 1 : 0;
          retire_due[k].push_back(cyc + 1 + retire_lag);
          retire_part[k].push_back(cu_owner[u]);
          retire_rcl[k].push_back(1'b0);
        end
      end
      for (int i = rcl_free_at.size() - 1; i >= 0; i--) begin
        if (cyc + 1 == rcl_free_at[i]) begin
          if (rcl_pipe[i] inside {PIPE_INT, PIPE_FMA}) begin
            int k;
            k = (rcl_pipe[i] == PIPE_FMA) ? 1 : 0;
            retire_due[k].push_back(cyc + 1 + retire_lag);
            retire_part[k].push_back(rcl_owner[i]);
            retire_rcl[k].push_back(1'b1);
          end
          rcl_free_at.delete(i);
          rcl_pipe.delete(i);
          rcl_owner.delete(i);
        end
      end
      retire <= '0;
      for (int k = 0; k < 2; k++) begin
        if (retire_due[k].size() > 0 && retire_due[k][0] <= cyc) begin
          retire[k == 1 ? RetireFma : RetireInt].valid <= 1'b1;
          retire[k == 1 ? RetireFma : RetireInt].part <= retire_part[k][0];
          retire[k == 1 ? RetireFma : RetireInt].reclaimed <= retire_rcl[k][0];
          if (!retire_rcl[k][0]) in_flight[k]--;
          void'(retire_due[k].pop_front());
          void'(retire_part[k].pop_front());
          void'(retire_rcl[k].pop_front());
        end
      end

      // Retire a partition-0 control event now and then
      if (retire_every != 0 && (cyc % retire_every) == 0) begin
        retire[RetireCtrl].valid <= 1'b1;
        retire[RetireCtrl].part  <= '0;
      end

      // Watch the watchdog pulses
      for (int p = 0; p < NumParts; p++) begin
        if (starve_wd[p]) begin
          starve_pulses[p]++;
          starve_pulse_cycle[p] = cyc;
        end
        if (progress_wd[p]) begin
          progress_pulses[p]++;
          progress_pulse_cycle[p] = cyc;
        end
      end

      // Close a window and compare the last-window counts
      if (pos_in_win == WindowCycles - 1) begin
        for (int p = 0; p < NumParts; p++) begin
          last_count[p] = win_count[p];
          last_rcl[p] = win_rcl[p];
          win_count[p] = 0;
          win_inb[p] = 0;
          win_rcl[p] = 0;
          budget_now[p] = budget_next[p];
          level_win[p] = int'(part_cfg[p].level);
        end
        windows_done++;
      end
      if (pos_in_win == 0 && windows_done > 0) begin
        for (int p = 0; p < NumParts; p++) begin
          if (int'(issued[p]) != last_count[p] || int'(reclaimed[p]) != last_rcl[p]) begin
            $error("cycle %0d: partition %0d issued_o %0d reclaimed_o %0d, expected %0d %0d", cyc,
                   p, issued[p], reclaimed[p], last_count[p], last_rcl[p]);
            errors++;
          end
        end
      end

      // Latch the next window's budget where the contract samples it
      if (pos_in_win == WindowCycles - 3) begin
        for (int p = 0; p < NumParts; p++) budget_next[p] = int'(part_cfg[p].budget);
      end

      // Record firm demand and the first cycle each partition holds its minimum
      for (int q = 0; q < NumParts; q++) begin
        int held_now;
        demand_hist[q] = {demand_hist[q][4:0], firm_demand(q)};
        held_now = 0;
        for (int u = 0; u < NumCu; u++) if (cu_busy[u] && int'(cu_part[u]) == q) held_now++;
        if (cyc >= watch_from && min_reached_at[q] < 0 && held_now >= int'(part_cfg[q].cu_min)) begin
          min_reached_at[q] = cyc;
        end
      end

      rank_exp = rank_next;
      rank_exp_valid = 1'b1;
      cyc <= cyc + 1;
    end
  end

  // ------------------------------------------------------------------
  // Trial control
  // ------------------------------------------------------------------

  task automatic clear_setup();
    for (int w = 0; w < NumSlots; w++) begin
      warp_used[w] = 1'b0;
      warp_dep[w] = 1'b0;
      warp_ctrl_every[w] = 0;
      ready_at[w] = 0;
      slot_info[w] = '0;
      warp_pipe[w] = PIPE_INT;
      warp_len[w] = ProgLen;
    end
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '0;
      part_cfg[p].state = PART_RUNNING;
      part_cfg[p].budget = 256;
      part_cfg[p].cu_min = 0;
    end
    sb_latency = 1;
    cu_hold = 2;
    ctrl_delay = 4;
    retire_every = 0;
    retire_lag = 0;
    mem_hold_max = 0;
    mem_hold_fixed = -1;
    watch_from = 0;
  endtask

  // Reset, launch the used warps in slot order and run a number of cycles
  task automatic run_trial(int cycles);
    env_on = 1'b0;
    rst_n = 1'b0;
    warp_init = '0;
    ctrl_done = '0;
    retire = '0;
    cyc = 0;
    rank_exp_valid = 1'b0;
    windows_done = 0;
    total_issues = 0;
    first_issue_cycle = -1;
    rot_ptr_model = 0;
    issue_cycles.delete();
    issue_parts.delete();
    issue_rcl.delete();
    issue_slots.delete();
    rcl_beside_demand = 0;
    rcl_unit_clash = 0;
    rcl_free_at.delete();
    rcl_pipe.delete();
    rcl_owner.delete();
    for (int w = 0; w < NumSlots; w++) begin
      ptr[w] = 0;
      launched[w] = 1'b0;
      seq_model[w] = 0;
      ctrl_out[w] = 1'b0;
      ctrl_done_at[w] = 0;
      for (int r = 0; r < MaxRegs; r++) pend_exp[w][r] = 0;
    end
    for (int u = 0; u < NumCu; u++) begin
      cu_free_at[u] = 0;
      cu_part[u] = '0;
      cu_pipe[u] = PIPE_INT;
      cu_owner[u] = '0;
    end
    for (int k = 0; k < 2; k++) begin
      retire_due[k].delete();
      retire_part[k].delete();
      retire_rcl[k].delete();
      in_flight[k] = 0;
      max_in_flight[k] = 0;
      pipe_issues[k] = 0;
    end
    for (int w = 0; w < (1 << WinTagW); w++) win_issues[w] = 0;
    for (int p = 0; p < NumParts; p++) begin
      mem_out[p] = 0;
      max_mem_out[p] = 0;
      mem_return_at[p].delete();
      mem_issues[p] = 0;
      win_count[p] = 0;
      win_inb[p] = 0;
      win_rcl[p] = 0;
      last_count[p] = 0;
      last_rcl[p] = 0;
      issues_per_part[p] = 0;
      max_held[p] = 0;
      budget_now[p] = 0;
      budget_next[p] = int'(part_cfg[p].budget);
      level_win[p] = 0;
      last_issue_pos[p] = -1;
      starve_pulses[p] = 0;
      progress_pulses[p] = 0;
      starve_pulse_cycle[p] = -1;
      progress_pulse_cycle[p] = -1;
      demand_hist[p] = '0;
      reclaims_per_part[p] = 0;
      min_reached_at[p] = -1;
    end
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;

    // Cycle 0 holds reset values of the window latch, cycle 1 on the configuration
    env_on = 1'b1;
    @(negedge clk);
    for (int p = 0; p < NumParts; p++) begin
      budget_now[p] = int'(part_cfg[p].budget);
      level_win[p]  = int'(part_cfg[p].level);
    end

    // Launch warps in slot order so slot order is age order
    for (int w = 0; w < NumSlots; w++) begin
      if (warp_used[w]) begin
        warp_init.valid = 1'b1;
        warp_init.slot  = slot_t'(w);
        warp_init.part  = slot_info[w].part;
        @(negedge clk);
        launched[w] = 1'b1;
      end
    end
    warp_init = '0;
    repeat (cycles) @(negedge clk);
    env_on = 1'b0;
  endtask

  task automatic check(bit cond, string msg);
    if (!cond) begin
      $error("%s", msg);
      errors++;
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Dependent chains never issue twice or over a pending source
  task automatic test_dependent();
    int ok_runs;
    $display("[sched] dependent chains and control instructions");
    for (int lat = 1; lat <= 6; lat += 5) begin
      clear_setup();
      for (int w = 0; w < 4; w++) begin
        warp_used[w] = 1'b1;
        warp_dep[w] = 1'b1;
        warp_ctrl_every[w] = (w == 0) ? 0 : 5 + w;
        slot_info[w].part = part_t'(w % 2);
      end
      sb_latency = lat;
      run_trial(600);
      ok_runs = 0;
      for (int w = 0; w < 4; w++) if (ptr[w] > 20) ok_runs++;
      check(ok_runs == 4, $sformatf("dependent chains stalled at latency %0d", lat));
      $display("[sched]   latency %0d: %0d issues, warp 0 issued %0d", lat, total_issues, ptr[0]);
    end

    // One warp alone issues a dependent chain once per sb_latency + 2 cycles at best
    clear_setup();
    warp_used[5] = 1'b1;
    warp_dep[5]  = 1'b1;
    sb_latency   = 1;
    run_trial(300);
    check(ptr[5] > 50, "single dependent warp made too little progress");
    $display("[sched]   single warp: %0d issues in 300 cycles", ptr[5]);
  endtask

  // Budget running out on every position at the end of the window
  task automatic test_budget_edge();
    bit hit_last;
    bit hit_before;
    int budget;
    $display("[sched] budget boundary sweep");
    budget = 16;
    hit_last = 1'b0;
    hit_before = 1'b0;
    for (int start = WindowCycles - budget - 10; start <= WindowCycles - budget + 4; start++) begin
      int in_w0;
      int last_pos;
      int first_w1;
      clear_setup();
      part_cfg[0].budget = BudgetW'(budget);
      for (int w = 0; w < 4; w++) begin
        warp_used[w] = 1'b1;
        ready_at[w]  = start;
      end
      run_trial(WindowCycles + 64 - 5);
      in_w0 = 0;
      last_pos = -1;
      first_w1 = -1;
      foreach (issue_cycles[i]) begin
        if (issue_cycles[i] < WindowCycles) begin
          in_w0++;
          last_pos = issue_cycles[i];
        end else if (first_w1 < 0) begin
          first_w1 = issue_cycles[i] - WindowCycles;
        end
      end

      // Check issues came back to back from the first one
      foreach (issue_cycles[i]) begin
        if (i > 0 && issue_cycles[i] != issue_cycles[i-1] + 1 &&
            !(issue_cycles[i-1] < WindowCycles && issue_cycles[i] >= WindowCycles)) begin
          if (issue_cycles[i] < WindowCycles || i - in_w0 < budget) begin
            $error("start %0d: gap between issues at %0d and %0d", start, issue_cycles[i-1],
                   issue_cycles[i]);
            errors++;
          end
        end
      end
      check(in_w0 <= budget, $sformatf("start %0d: %0d issues in window 0", start, in_w0));
      if (in_w0 == budget) begin
        check(first_w1 == 0, $sformatf(
              "start %0d: budget spent at %0d, next window starts at %0d", start, last_pos, first_w1
              ));
        if (last_pos == WindowCycles - 1) hit_last = 1'b1;
        if (last_pos == WindowCycles - 2) hit_before = 1'b1;
      end else begin
        check(last_pos == WindowCycles - 1, $sformatf(
              "start %0d: in budget but idle at the window end", start));
      end
      check(windows_done >= 1 && last_count[0] == in_w0, "window count mismatch");
    end
    check(hit_last, "no trial spent the budget on the window's last cycle");
    check(hit_before, "no trial spent the budget one cycle before the window's end");
    $display("[sched]   budget spent on cycle 1023: %0d, on cycle 1022: %0d", hit_last, hit_before);

    // A budget change takes effect only in the next window
    $display("[sched] budget change mid-window");
    clear_setup();
    part_cfg[0].budget = 300;
    for (int w = 0; w < 4; w++) warp_used[w] = 1'b1;
    fork
      run_trial(2 * WindowCycles + 40);
      begin
        repeat (500) @(negedge clk);
        part_cfg[0].budget = 10;
      end
    join
    check(issued[0] == 10, $sformatf("window 1 issued %0d, expected 10", issued[0]));
    $display("[sched]   window 1 issued %0d (budget 300 then 10)", issued[0]);
  endtask

  // Slack reclaim takes only what in-budget partitions leave, one instruction at a time in the
  // reclaim unit. A reclaimed issue at cycle t keeps the unit busy through t + cu_hold, so the next
  // one comes at t + cu_hold + 3 at the earliest.
  task automatic test_reclaim();
    int gaps;
    int short_gaps;
    int long_gaps;
    int prev;
    $display("[sched] slack reclaim");
    clear_setup();
    part_cfg[0].budget   = 8;
    part_cfg[0].slack_en = 1'b1;
    part_cfg[1].budget   = 8;
    for (int w = 0; w < 8; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = part_t'(w / 4);
    end
    run_trial(2 * WindowCycles + 10);
    check(issued[1] == 8 && reclaimed[1] == 0, $sformatf("partition 1 issued %0d", issued[1]));
    check(issued[0] - reclaimed[0] == 8 && reclaimed[0] > 0, $sformatf(
          "partition 0 issued %0d reclaimed %0d", issued[0], reclaimed[0]));
    check(rcl_unit_clash == 0, $sformatf("%0d reclaimed issues found the reclaim unit busy",
                                         rcl_unit_clash));

    // Measure the spacing of reclaimed issues of window 1 with no in-budget issue between them
    gaps = 0;
    short_gaps = 0;
    long_gaps = 0;
    prev = -1;
    foreach (issue_cycles[i]) begin
      if (issue_cycles[i] < WindowCycles || issue_cycles[i] >= 2 * WindowCycles) continue;
      if (!issue_rcl[i]) begin
        prev = -1;
        continue;
      end
      if (prev >= 0) begin
        gaps++;
        if (issue_cycles[i] - prev < cu_hold + 3) short_gaps++;
        if (issue_cycles[i] - prev > cu_hold + 3) long_gaps++;
      end
      prev = issue_cycles[i];
    end
    check(gaps > 100 && short_gaps == 0 && long_gaps == 0, $sformatf(
          "%0d reclaim gaps, %0d shorter and %0d longer than %0d cycles", gaps, short_gaps,
          long_gaps, cu_hold + 3));
    $display("[sched]   window 1: p0 issued %0d reclaimed %0d, p1 issued %0d, %0d reclaim gaps all %0d cycles",
             issued[0], reclaimed[0], issued[1], gaps - short_gaps - long_gaps, cu_hold + 3);
  endtask

  // Idle partitions reserve no unit: minimums 3, 3, 2 and 0 with only partition 3 ready, then the
  // others become ready and must reach their minimums
  task automatic test_idle_minimums();
    int ready_cycle;
    int early_issues;
    int limit;
    $display("[sched] minimums of partitions without ready warps");
    clear_setup();
    ready_cycle = 400;
    cu_hold = 30;
    part_cfg[0].cu_min = 3;
    part_cfg[1].cu_min = 3;
    part_cfg[2].cu_min = 2;
    part_cfg[3].cu_min = 0;
    for (int w = 0; w < 16; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = part_t'(w % 4);
      if (w % 4 != 3) ready_at[w] = ready_cycle;
    end
    watch_from = ready_cycle;
    run_trial(1000);

    // Expect partition 3 to issue alone, then every minimum met once the held units come back
    early_issues = 0;
    foreach (issue_cycles[i]) if (issue_cycles[i] < ready_cycle && issue_parts[i] == 3) early_issues++;
    check(early_issues > 0, $sformatf(
          "partition 3 (minimum 0) issued nothing in %0d cycles beside idle partitions", ready_cycle));
    limit = ready_cycle + 2 * cu_hold + 20;
    for (int p = 0; p < 3; p++) begin
      check(min_reached_at[p] >= 0 && min_reached_at[p] <= limit, $sformatf(
            "partition %0d reached its minimum %0d at cycle %0d, expected by %0d", p,
            part_cfg[p].cu_min, min_reached_at[p], limit));
    end
    $display("[sched]   partition 3 alone: %0d issues before cycle %0d; minimums 3 3 2 met at %0d %0d %0d",
             early_issues, ready_cycle, min_reached_at[0], min_reached_at[1], min_reached_at[2]);
  endtask

  // No reclaim beside an in-budget partition that is refused a unit. Partition 1 (minimum 4) has no
  // warp, partition 0 (minimum 2) always has ready warps, and partition 2 spends its budget of 8.
  task automatic test_reclaim_refused();
    $display("[sched] slack reclaim beside a partition at its collector minimum");
    clear_setup();
    cu_hold = 6;
    part_cfg[0].budget = 1024;
    part_cfg[0].cu_min = 2;
    part_cfg[1].cu_min = 4;
    part_cfg[2].budget = 8;
    part_cfg[2].slack_en = 1'b1;
    part_cfg[2].cu_min = 2;
    for (int w = 0; w < 12; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = (w < 8) ? 2'd0 : 2'd2;
    end
    run_trial(2 * WindowCycles + 10);
    check(reclaimed[2] == 0 && rcl_beside_demand == 0, $sformatf(
          "partition 2 reclaimed %0d in window 1, %0d reclaims beside ready in-budget warps",
          reclaimed[2], rcl_beside_demand));
    $display("[sched]   window 1: p0 issued %0d, p2 issued %0d reclaimed %0d", issued[0], issued[2],
             reclaimed[2]);
  endtask

  // Reclaimed INT work leaves the in-budget flight count alone, and none is granted beside
  // in-budget work waiting for a full pipe
  task automatic test_reclaim_pipe();
    int solo;
    int solo_max;
    $display("[sched] slack reclaim and pipe occupancy");

    // Two dependent INT chains of partition 0, alone and beside INT reclaim. The slow retires keep
    // the INT pipe busy for a long time after each issue.
    for (int shared = 0; shared < 2; shared++) begin
      clear_setup();
      retire_lag = 20;
      sb_latency = 8;
      part_cfg[0].budget = 1024;
      for (int w = 0; w < 2; w++) begin
        warp_used[w] = 1'b1;
        warp_dep[w]  = 1'b1;
      end
      if (shared == 1) begin
        part_cfg[2].budget = 0;
        part_cfg[2].slack_en = 1'b1;
        for (int w = 8; w < 12; w++) begin
          warp_used[w] = 1'b1;
          slot_info[w].part = 2'd2;
        end
      end
      run_trial(600);
      if (shared == 0) begin
        solo = issues_per_part[0];
        solo_max = max_in_flight[0];
      end
    end
    check(reclaims_per_part[2] > 0 && rcl_unit_clash == 0, $sformatf(
          "%0d reclaimed issues, %0d of them with the reclaim unit busy", reclaims_per_part[2],
          rcl_unit_clash));
    check(issues_per_part[0] == solo && max_in_flight[0] == solo_max, $sformatf(
          "partition 0 issued %0d beside reclaim, %0d alone (in-budget INT at most %0d and %0d in flight)",
          issues_per_part[0], solo, max_in_flight[0], solo_max));
    $display("[sched]   slow INT retires: %0d reclaimed issues, in-budget INT at most %0d in flight, p0 %0d issues (%0d alone)",
             reclaims_per_part[2], max_in_flight[0], issues_per_part[0], solo);

    // Ready INT warps of partition 0 with the INT pipe full, FMA warps of partition 2 past budget
    clear_setup();
    cu_hold = 6;
    retire_lag = 4;
    part_cfg[0].budget = 1024;
    part_cfg[2].budget = 4;
    part_cfg[2].slack_en = 1'b1;
    for (int w = 0; w < 4; w++) warp_used[w] = 1'b1;
    for (int w = 8; w < 12; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = 2'd2;
      warp_pipe[w] = PIPE_FMA;
    end
    run_trial(600);
    check(reclaims_per_part[2] == 0 && max_in_flight[0] > FlightCap, $sformatf(
          "%0d FMA issues reclaimed beside ready INT warps in budget (INT at most %0d in flight)",
          reclaims_per_part[2], max_in_flight[0]));
    $display("[sched]   INT full beside FMA reclaim: %0d reclaimed, INT at most %0d in flight",
             reclaims_per_part[2], max_in_flight[0]);
  endtask

  // Reclaim by a partition with budget 0 takes slots that an in-budget partition of dependent chains
  // leaves idle, and the in-budget partition issues in the same cycles as it does alone. With units
  // held 20 cycles and a minimum of 2 the partition needs more units than its minimum. The last
  // variant runs four chains, two of them FMA, with slow retires, so the partition also runs out of
  // units and fills its INT pipe.
  task automatic test_reclaim_idle();
    int solo;
    int idle;
    int moved;
    int solo_cycles[$];
    int shared_cycles[$];
    int holds[4] = '{2, 20, 20, 20};
    int minimums[4] = '{2, 8, 2, 0};
    int chains[4] = '{2, 2, 2, 4};
    int lags[4] = '{0, 0, 0, 12};
    $display("[sched] slack reclaim of idle slots");
    for (int variant = 0; variant < 4; variant++) begin
      for (int shared = 0; shared < 2; shared++) begin
        clear_setup();
        sb_latency = 4;
        cu_hold = holds[variant];
        retire_lag = lags[variant];
        part_cfg[0].budget = 1024;
        part_cfg[0].cu_min = CuCountW'(minimums[variant]);
        for (int w = 0; w < chains[variant]; w++) begin
          warp_used[w] = 1'b1;
          warp_dep[w]  = 1'b1;
          if (w >= 2) warp_pipe[w] = PIPE_FMA;
        end
        if (shared == 1) begin
          part_cfg[2].budget = 0;
          part_cfg[2].slack_en = 1'b1;
          for (int w = 8; w < 12; w++) begin
            warp_used[w] = 1'b1;
            slot_info[w].part = 2'd2;
          end
        end
        run_trial(2 * WindowCycles + 10);

        // Keep partition 0's issue cycles of both runs up to the end of window 1. The shared run
        // launches more warps, so it runs a few cycles longer.
        if (shared == 0) begin
          solo = int'(issued[0]);
          solo_cycles.delete();
        end else begin
          shared_cycles.delete();
        end
        foreach (issue_cycles[i]) begin
          if (issue_parts[i] != 0 || issue_cycles[i] >= 2 * WindowCycles) continue;
          if (shared == 0) solo_cycles.push_back(issue_cycles[i]);
          else shared_cycles.push_back(issue_cycles[i]);
        end
      end
      moved = 0;
      foreach (solo_cycles[i]) begin
        if (i >= shared_cycles.size() || shared_cycles[i] != solo_cycles[i]) moved++;
      end
      if (shared_cycles.size() != solo_cycles.size()) moved++;
      idle = WindowCycles - int'(issued[0]);
      $display("[sched]   units held %0d cycles, minimum %0d: p0 issued %0d (%0d alone), %0d issue cycles moved, p2 reclaimed %0d of %0d idle slots (%0.1f%%)",
               cu_hold, minimums[variant], issued[0], solo, moved, reclaimed[2], idle,
               100.0 * reclaimed[2] / idle);
      check(int'(issued[0]) == solo && moved == 0, $sformatf(
            "units held %0d cycles, minimum %0d: p0 issued %0d beside reclaim, %0d alone, %0d issue cycles moved",
            cu_hold, minimums[variant], issued[0], solo, moved));
      if (variant != 1) begin
        check(reclaimed[2] > 0, $sformatf(
              "units held %0d cycles, minimum %0d: no reclaim of %0d idle slots", cu_hold,
              minimums[variant], idle));
      end
    end
  endtask

  // Collector minimums with long-held units
  task automatic test_collector();
    $display("[sched] collector unit limits");
    clear_setup();
    cu_hold = 30;
    part_cfg[0].cu_min = 3;
    part_cfg[1].cu_min = 1;
    part_cfg[2].cu_min = 1;
    part_cfg[3].cu_min = 0;
    part_cfg[3].level = 3;
    for (int w = 0; w < 16; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = part_t'(w % 4);
    end
    run_trial(1500);
    for (int p = 0; p < NumParts; p++) begin
      check(max_held[p] >= int'(part_cfg[p].cu_min), $sformatf(
            "partition %0d never reached its minimum", p));
      check(issues_per_part[p] > 0, $sformatf("partition %0d never issued", p));
    end
    $display("[sched]   issues %0d %0d %0d %0d, max held %0d %0d %0d %0d", issues_per_part[0],
             issues_per_part[1], issues_per_part[2], issues_per_part[3], max_held[0], max_held[1],
             max_held[2], max_held[3]);

    // Minimums of disabled partitions reserve nothing
    clear_setup();
    cu_hold = 30;
    for (int p = 0; p < NumParts; p++) part_cfg[p].cu_min = 2;
    for (int p = 1; p < NumParts; p++) part_cfg[p].state = PART_DISABLED;
    for (int w = 0; w < 12; w++) warp_used[w] = 1'b1;
    run_trial(300);
    check(max_held[0] == NumCu, $sformatf(
          "partition 0 alone held at most %0d units with the others disabled", max_held[0]));
    $display("[sched]   partition 0 alone holds %0d units", max_held[0]);
  endtask

  // A pipe with FlightCap instructions in flight waits while the partition has other work
  task automatic test_pipe_flight();
    $display("[sched] pipe occupancy");
    clear_setup();
    cu_hold = 6;
    retire_lag = 4;
    for (int w = 0; w < 10; w++) begin
      warp_used[w] = 1'b1;
      warp_pipe[w] = (w < 6) ? PIPE_INT : PIPE_FMA;
    end
    run_trial(600);
    check(max_in_flight[0] <= FlightCap + 1, $sformatf(
          "%0d INT instructions in flight beside ready FMA warps", max_in_flight[0]));
    check(pipe_issues[0] > 50 && pipe_issues[1] > 50, $sformatf(
          "INT issues %0d, FMA issues %0d", pipe_issues[0], pipe_issues[1]));
    $display("[sched]   mixed: INT %0d issues, at most %0d in flight; FMA %0d issues", pipe_issues[0],
             max_in_flight[0], pipe_issues[1]);

    // Without other work the partition keeps issuing to the busy pipe
    for (int w = 6; w < 10; w++) warp_pipe[w] = PIPE_INT;
    run_trial(600);
    check(max_in_flight[0] > FlightCap + 1, $sformatf(
          "INT-only warps held to %0d in flight", max_in_flight[0]));
    $display("[sched]   INT only: %0d issues, at most %0d in flight", pipe_issues[0],
             max_in_flight[0]);
  endtask

  // Fill one pipe from partition 1, then offer partition 0 a warp per pipe, oldest for the full one
  task automatic run_pipe_order(pipe_e full_pipe, int fill, output int first_issue[3]);
    pipe_e other_pipe;
    int fill_issues;
    other_pipe = (full_pipe == PIPE_FMA) ? PIPE_INT : PIPE_FMA;
    clear_setup();

    // Hold every retire past the end of the trial
    retire_lag = 10_000;

    // Spread the fill over four partition-1 warps
    for (int w = 4; w < 8; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = 2'd1;
      warp_pipe[w] = full_pipe;
      warp_len[w] = fill / 4 + ((w - 4 < fill % 4) ? 1 : 0);
    end

    // Offer one instruction per warp once the fill has issued
    for (int w = 0; w < 3; w++) begin
      warp_used[w] = 1'b1;
      warp_len[w]  = 1;
      ready_at[w]  = 60;
    end
    warp_pipe[0] = full_pipe;
    warp_pipe[1] = other_pipe;
    warp_pipe[2] = PIPE_MEM;
    run_trial(100);

    // Check the fill issued before the offer and nothing retired
    fill_issues = 0;
    foreach (issue_cycles[i]) if (issue_parts[i] == 1 && issue_cycles[i] < 60) fill_issues++;
    check(fill_issues == fill && total_issues == fill + 3, $sformatf(
          "%s fill: %0d of %0d issued before the offer, %0d issues in all", full_pipe.name(),
          fill_issues, fill, total_issues));
    check(in_flight[0] + in_flight[1] == total_issues - 1, $sformatf(
          "%s fill: retires not held", full_pipe.name()));

    for (int w = 0; w < 3; w++) first_issue[w] = -1;
    foreach (issue_cycles[i]) if (issue_slots[i] < 3) first_issue[issue_slots[i]] = issue_cycles[i];
  endtask

  // A younger warp for a pipe with room or memory issues ahead of an older warp for a full pipe
  task automatic test_pipe_order();
    int first_issue[3];
    $display("[sched] pipe occupancy order");
    for (int k = 0; k < 2; k++) begin
      pipe_e full_pipe;
      full_pipe = (k == 0) ? PIPE_FMA : PIPE_INT;

      // Expect the younger warps first with FlightCap in flight
      run_pipe_order(full_pipe, FlightCap, first_issue);
      check(first_issue[0] > 0 && first_issue[1] > 0 && first_issue[2] > 0 &&
            first_issue[1] < first_issue[2] && first_issue[2] < first_issue[0], $sformatf(
            "%s pipe full: older warp at %0d, other pipe at %0d, memory at %0d",
            full_pipe.name(), first_issue[0], first_issue[1], first_issue[2]));
      $display("[sched]   %s at %0d in flight: other pipe at %0d, memory at %0d, older warp at %0d",
               full_pipe.name(), FlightCap, first_issue[1], first_issue[2], first_issue[0]);

      // Expect age order one below FlightCap
      run_pipe_order(full_pipe, FlightCap - 1, first_issue);
      check(first_issue[0] > 0 && first_issue[0] < first_issue[1] &&
            first_issue[1] < first_issue[2], $sformatf(
            "%s pipe with room: older warp at %0d, other pipe at %0d, memory at %0d",
            full_pipe.name(), first_issue[0], first_issue[1], first_issue[2]));
      $display("[sched]   %s at %0d in flight: older warp at %0d, other pipe at %0d, memory at %0d",
               full_pipe.name(), FlightCap - 1, first_issue[0], first_issue[1], first_issue[2]);
    end
  endtask

  // Rank order: level first, then pace and rotation
  task automatic test_rank();
    int share[NumParts];
    $display("[sched] rank order");
    clear_setup();
    part_cfg[2].level  = 3;
    part_cfg[2].budget = 100;
    for (int w = 0; w < 16; w++) begin
      warp_used[w] = 1'b1;
      ready_at[w] = 20;
      slot_info[w].part = part_t'(w % 4);
    end
    run_trial(WindowCycles);

    // Partition 2 ranks first, so it takes its budget from the start of the window
    for (int p = 0; p < NumParts; p++) share[p] = 0;
    for (int i = 0; i < issue_parts.size() && i < 100; i++) share[issue_parts[i]]++;
    check(share[2] == 100, $sformatf(
          "top-level partition took %0d of the first 100 issues", share[2]));

    // Equal levels share by budget through pace and rotation
    clear_setup();
    part_cfg[0].budget = 512;
    part_cfg[1].budget = 256;
    part_cfg[2].budget = 128;
    part_cfg[3].budget = 128;
    for (int w = 0; w < 16; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = part_t'(w % 4);
    end
    run_trial(2 * WindowCycles + 4);
    for (int p = 0; p < NumParts; p++) share[p] = 0;
    foreach (issue_cycles[i]) begin
      if (issue_cycles[i] >= WindowCycles && issue_cycles[i] < WindowCycles + 512) begin
        share[issue_parts[i]]++;
      end
    end
    check(share[0] >= 250 && share[0] <= 262 && share[1] >= 122 && share[1] <= 134, $sformatf(
          "half-window shares %0d %0d %0d %0d", share[0], share[1], share[2], share[3]));
    $display("[sched]   half-window shares %0d %0d %0d %0d", share[0], share[1], share[2],
             share[3]);
  endtask

  // Starvation and progress watchdogs
  task automatic test_watchdogs();
    $display("[sched] watchdogs");
    // Starve partition 1 behind an INT flood of partition 0. Memory instructions can't flood,
    // because each waits for its partition's credit.
    clear_setup();
    part_cfg[0].level = 3;
    part_cfg[0].budget = 1000;
    part_cfg[1].budget = 20;
    part_cfg[1].starve_limit = 50;
    for (int w = 0; w < 5; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = (w == 4) ? 2'd1 : 2'd0;
      warp_pipe[w] = PIPE_INT;
    end
    ready_at[4] = 200;
    run_trial(400);
    check(starve_pulses[1] == 1 && starve_pulse_cycle[1] >= 250 && starve_pulse_cycle[1] <= 256,
          $sformatf("starve pulses %0d at %0d", starve_pulses[1], starve_pulse_cycle[1]));
    check(starve_pulses[0] == 0 && progress_pulses[0] == 0 && progress_pulses[1] == 0,
          "unexpected watchdog pulse");
    $display("[sched]   starve pulse at %0d", starve_pulse_cycle[1]);

    // Let partition 0 issue memory instructions, which retire nowhere in this testbench
    clear_setup();
    part_cfg[0].level = 3;
    part_cfg[0].budget = 1000;
    part_cfg[0].progress_limit = 100;
    part_cfg[1].progress_limit = 0;
    mem_hold_max = 10;
    for (int w = 0; w < 5; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = (w == 4) ? 2'd1 : 2'd0;
      warp_pipe[w] = PIPE_MEM;
    end
    ready_at[4] = 200;
    run_trial(400);
    check(
      progress_pulses[0] == 1 && progress_pulse_cycle[0] >= 100 && progress_pulse_cycle[0] <= 106,
      $sformatf("progress pulses %0d at %0d", progress_pulses[0], progress_pulse_cycle[0]));
    check(starve_pulses == '{default: 0} && progress_pulses[1] == 0, "unexpected watchdog pulse");
    $display("[sched]   progress pulse at %0d", progress_pulse_cycle[0]);

    // Regular retires keep the progress watchdog quiet
    clear_setup();
    part_cfg[0].progress_limit = 100;
    warp_used[0] = 1'b1;
    retire_every = 50;
    run_trial(400);
    check(progress_pulses[0] == 0, "progress watchdog fired despite retires");
    $display("[sched]   no progress pulse with a retire every 50 cycles");
  endtask

  // Starvation count restarts from zero at every reset and grant
  task automatic test_starve_reset();
    int first_p1_issue;
    int last_p1_issue;
    $display("[sched] starvation watchdog across a reset and after a grant");
    clear_setup();
    part_cfg[0].level = 3;
    part_cfg[0].budget = 1000;
    part_cfg[1].budget = 20;
    part_cfg[1].starve_limit = 50;
    for (int w = 0; w < 5; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = (w == 4) ? 2'd1 : 2'd0;
      warp_pipe[w] = PIPE_INT;
    end

    // Starve partition 1 for 30 cycles, then reset with the limit held
    run_trial(30);
    check(starve_pulses[1] == 0, $sformatf("starve pulse at %0d before the limit",
                                           starve_pulse_cycle[1]));
    run_trial(150);

    // Expect one pulse a limit after the starvation began, counted from zero
    first_p1_issue = -1;
    foreach (issue_cycles[i]) begin
      if (issue_parts[i] == 1 && first_p1_issue < 0) first_p1_issue = issue_cycles[i];
    end
    check(first_p1_issue < 0 || first_p1_issue > 60, $sformatf(
          "partition 1 issued at %0d, the test needs it starved", first_p1_issue));
    check(starve_pulses[1] == 1 && starve_pulse_cycle[1] >= 50 && starve_pulse_cycle[1] <= 60,
          $sformatf("starve pulses %0d at %0d after reset, expected one at 50 to 60",
                    starve_pulses[1], starve_pulse_cycle[1]));
    $display("[sched]   starve pulse at %0d after reset, partition 1 first issued at %0d",
             starve_pulse_cycle[1], first_p1_issue);

    // Let partition 1 issue alone until cycle 100, then starve it behind partition 0
    part_cfg[1].budget = 200;
    for (int w = 0; w < 4; w++) ready_at[w] = 100;
    run_trial(200);
    last_p1_issue = -1;
    foreach (issue_cycles[i]) begin
      if (issue_parts[i] == 1) last_p1_issue = issue_cycles[i];
    end
    check(last_p1_issue >= 90 && last_p1_issue <= 110, $sformatf(
          "partition 1 last issued at %0d, the test needs it granted until cycle 100",
          last_p1_issue));

    // Expect the count cleared by the last grant and one pulse a limit later
    check(starve_pulses[1] == 1 && starve_pulse_cycle[1] >= last_p1_issue + 50 &&
          starve_pulse_cycle[1] <= last_p1_issue + 56, $sformatf(
          "starve pulses %0d at %0d, last grant at %0d, limit 50", starve_pulses[1],
          starve_pulse_cycle[1], last_p1_issue));
    $display("[sched]   last grant at %0d, starve pulse at %0d", last_p1_issue,
             starve_pulse_cycle[1]);
  endtask

  // Memory instructions issue only within the partition's credit, the grant in flight included,
  // and compute warps of the same partition fill the cycles between them
  task automatic test_mem_credit();
    $display("[sched] memory credits");
    for (int hold = 0; hold < 2; hold++) begin
      clear_setup();
      mem_hold_max = (hold == 0) ? 0 : 20;
      part_cfg[0].level = 3;
      for (int w = 0; w < 24; w++) begin
        warp_used[w] = 1'b1;
        slot_info[w].part = (w < 8) ? 2'd0 : part_t'(1 + w % 3);
        warp_pipe[w] = (w < 4) ? PIPE_MEM : PIPE_INT;
      end
      mem_violations = 0;
      run_trial(3 * WindowCycles);
      check(mem_issues[0] > 0, "partition 0 issued no memory instruction");
      check(int'(issued[0]) >= 250, $sformatf(
            "partition 0 issued %0d in its last window with memory holds up to %0d", issued[0],
            mem_hold_max));
      $display("[sched]   holds up to %0d cycles: %0d memory issues, %0d issues in the last window, %0d without a credit",
               mem_hold_max, mem_issues[0], issued[0], mem_violations);
    end
  endtask

  // Places that come back a fixed time after the issue, so that the returns fall on every cycle
  // position against the grants of four memory warps issuing back to back
  task automatic test_mem_places();
    $display("[sched] memory places returned at every cycle position");
    for (int hold = 0; hold <= 12; hold++) begin
      int back_to_back;
      clear_setup();
      mem_hold_fixed = hold;
      part_cfg[0].level = 3;
      part_cfg[0].budget = 1000;
      for (int w = 0; w < 12; w++) begin
        warp_used[w] = 1'b1;
        slot_info[w].part = (w < 4 || w >= 8) ? 2'd0 : 2'd1;
        warp_pipe[w] = (w < 4) ? PIPE_MEM : PIPE_INT;
      end
      mem_violations = 0;
      run_trial(600);
      back_to_back = 0;
      for (int i = 1; i < issue_cycles.size(); i++) begin
        if (issue_cycles[i] == issue_cycles[i-1] + 1 && issue_slots[i] < 4 && issue_slots[i-1] < 4)
          back_to_back++;
      end
      $display("[sched]   places back %2d cycles after the issue: %0d memory issues, %0d back to back, at most %0d places taken",
               hold + 1, mem_issues[0], back_to_back, max_mem_out[0]);
      check(mem_violations == 0, $sformatf("hold %0d: %0d memory issues without a place", hold,
                                           mem_violations));
      check(mem_issues[0] > 0, $sformatf("hold %0d: no memory issue", hold));
      check(max_mem_out[0] <= int'(MemCredits), "more places taken than the queue holds");
      if (hold >= 4) check(max_mem_out[0] == int'(MemCredits), $sformatf(
                           "hold %0d: partition 0 never used all %0d places", hold, MemCredits));
      if (hold >= 4) check(back_to_back > 0, $sformatf(
                           "hold %0d: no memory issues back to back", hold));
    end
  endtask

  // Issues near every window end, through the wrap of the window number to 0
  task automatic test_window_number();
    int near_end[4];
    int after_wrap;
    int last = (1 << WinTagW) - 1;
    $display("[sched] window number through its wrap");
    clear_setup();

    // Give each warp as many instructions as its sequence number can count
    for (int w = 0; w < 8; w++) begin
      warp_used[w] = 1'b1;
      slot_info[w].part = 2'd0;
      warp_pipe[w] = PIPE_INT;
      warp_len[w] = (1 << SeqW) - 1;
    end
    part_cfg[0].budget = 1024;
    run_trial((last + 3) * WindowCycles);
    near_end = '{0, 0, 0, 0};
    after_wrap = 0;
    foreach (issue_cycles[i]) begin
      int pos;
      pos = issue_cycles[i] % WindowCycles;
      if (issue_cycles[i] / WindowCycles == last + 1) after_wrap++;
      if (issue_cycles[i] >= WindowCycles) begin
        if (pos == WindowCycles - 2) near_end[0]++;
        if (pos == WindowCycles - 1) near_end[1]++;
        if (pos == 0) near_end[2]++;
        if (pos == 1) near_end[3]++;
      end
    end
    $display("[sched]   %0d issues in window %0d, %0d in window %0d (win 0), issues at positions 1022, 1023, 0 and 1 of later windows: %0d %0d %0d %0d",
             win_issues[last], last, after_wrap, last + 1, near_end[0], near_end[1], near_end[2], near_end[3]);
    check(win_issues[last] > 0 && after_wrap > 0, "no issue on one side of the wrap");
    check(total_issues > (last + 1) * WindowCycles / 2, "too few issues to pass the wrap");
    check(near_end[0] > 0 && near_end[1] > 0 && near_end[2] > 0 && near_end[3] > 0,
          "no issue at one of the positions around a window end");
  endtask

  // Watch for a hang
  initial begin
    #50_000_000;
    $fatal(1, "[sched] cycle watchdog expired");
  end

  initial begin
    errors = 0;
    env_on = 1'b0;
    rst_n  = 1'b0;
    clear_setup();
    test_dependent();
    test_budget_edge();
    test_reclaim();
    test_reclaim_refused();
    test_reclaim_pipe();
    test_reclaim_idle();
    test_collector();
    test_idle_minimums();
    test_pipe_flight();
    test_pipe_order();
    test_rank();
    test_watchdogs();
    test_starve_reset();
    test_mem_credit();
    test_mem_places();
    test_window_number();
    if (errors != 0) begin
      $fatal(1, "[sched] FAILED with %0d errors", errors);
    end
    $display("[sched] PASSED");
    $finish;
  end

endmodule
