// Scheduler budget, single-issue and reclaim properties

module ksc_scheduler_props
  import ksc_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input part_cfg_t [NumParts-1:0]               part_cfg_i,
    input issue_t                                 issue_i,
    input logic      [NumSlots-1:0]               grant_vec_i,
    input logic      [NumSlots-1:0][NumSlots-1:0] older_i,
    input logic      [ WindowW-1:0]               win_i,
    input win_t                                   win_num_i,
    input logic      [NumParts-1:0][MemCreditW-1:0] mem_credit_i,
    input logic                                   first_i,
    input logic      [NumParts-1:0][ BudgetW-1:0] count_i,
    input logic      [NumParts-1:0][ BudgetW-1:0] budget_s1_i,
    input logic      [NumParts-1:0][ BudgetW-1:0] budget_win_i,
    input logic      [NumParts-1:0]               in_budget_i,
    input logic      [NumParts-1:0]               demand_i,
    input logic      [NumParts-1:0]               live_i,
    input part_t                                  grant_part_i,
    input logic                                   grant_reclaimed_i,
    input logic                                   cu_reclaim_busy_i,
    input logic      [   PartW-1:0]               rot_ptr_i,
    input retire_t   [NumRetire-1:0]              retire_i,
    input logic      [         4:0]               int_flight_i,
    input logic      [         4:0]               fma_flight_i
);

  localparam logic [WindowW-1:0] LastPos = WindowW'(WindowCycles - 1);
  localparam logic [WindowW-1:0] SamplePos = WindowW'(WindowCycles - 3);

  // Window position and budget of the window, as the scheduler's guide states them
  logic [WindowW-1:0] pos_q;
  logic first_q;
  logic [NumParts-1:0][BudgetW-1:0] sample_q;
  logic [NumParts-1:0][BudgetW-1:0] budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q    <= '0;
      first_q  <= 1'b1;
      sample_q <= '0;
      budget_q <= '0;
    end else begin
      pos_q   <= pos_q + 1'b1;
      first_q <= 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        if (first_q || (pos_q == SamplePos)) begin
          sample_q[p] <= part_cfg_i[p].budget;
        end
        if (first_q) begin
          budget_q[p] <= part_cfg_i[p].budget;
        end else if (pos_q == LastPos) begin
          budget_q[p] <= sample_q[p];
        end
      end
    end
  end

  // Count issues of the window, all and those without the reclaimed bit
  logic [NumParts-1:0][BudgetW-1:0] issued_q;
  logic [NumParts-1:0][BudgetW-1:0] in_budget_issued_q;
  logic [NumParts-1:0] hit;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      hit[p] = issue_i.valid && (issue_i.part == part_t'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      in_budget_issued_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (pos_q == LastPos) begin
          issued_q[p] <= '0;
          in_budget_issued_q[p] <= '0;
        end else begin
          issued_q[p] <= issued_q[p] + BudgetW'(hit[p]);
          in_budget_issued_q[p] <= in_budget_issued_q[p] + BudgetW'(hit[p] && !issue_i.reclaimed);
        end
      end
    end
  end

  // Number the windows from reset
  win_t num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_q <= '0;
    end else if (pos_q == LastPos) begin
      num_q <= num_q + 1'b1;
    end
  end

  // Keep the credit and the memory issues of the two cycles before
  logic [NumParts-1:0][MemCreditW-1:0] credit_d1_q, credit_d2_q;
  logic [NumParts-1:0] mem_hit, mem_hit_d1_q, mem_hit_d2_q;
  logic [NumParts-1:0] mem_place_ok;
  logic win_ok;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      mem_hit[p] = hit[p] && (issue_i.inst.pipe == PIPE_MEM);
      mem_place_ok[p] = !mem_hit[p] || ({1'b0, credit_d2_q[p]} >
                        (MemCreditW + 1)'(mem_hit_d2_q[p]) + (MemCreditW + 1)'(mem_hit_d1_q[p]));
    end
    win_ok = (win_num_i == num_q) && (!issue_i.valid || (issue_i.win == num_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_d1_q  <= '0;
      credit_d2_q  <= '0;
      mem_hit_d1_q <= '0;
      mem_hit_d2_q <= '0;
    end else begin
      credit_d1_q  <= mem_credit_i;
      credit_d2_q  <= credit_d1_q;
      mem_hit_d1_q <= mem_hit;
      mem_hit_d2_q <= mem_hit_d1_q;
    end
  end

  // Count in-budget INT and FMA instructions from issue to retire
  logic [4:0] int_q, fma_q;
  logic issue_int, issue_fma;
  logic retire_int, retire_fma;

  always_comb begin
    issue_int = issue_i.valid && !issue_i.reclaimed && (issue_i.inst.pipe == PIPE_INT);
    issue_fma = issue_i.valid && !issue_i.reclaimed && (issue_i.inst.pipe == PIPE_FMA);
    retire_int = retire_i[RetireInt].valid && !retire_i[RetireInt].reclaimed;
    retire_fma = retire_i[RetireFma].valid && !retire_i[RetireFma].reclaimed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_q <= '0;
      fma_q <= '0;
    end else begin
      int_q <= int_q + 5'(issue_int) - 5'(retire_int);
      fma_q <= fma_q + 5'(issue_fma) - 5'(retire_fma);
    end
  end

  // Follow the rotating pointer through in-budget grants
  logic [PartW-1:0] rot_q;
  logic grant_any;

  assign grant_any = (grant_vec_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (grant_any && !grant_reclaimed_i) begin
      rot_q <= grant_part_i + 1'b1;
    end
  end

  // A reclaimed grant finds no in-budget partition with demand and the reclaim unit neither busy nor
  // taken by the issue in flight, a reclaimed issue finds the unit free, the pointer moves only on
  // in-budget grants, and the flight counts hold in-budget work alone
  logic reclaim_idle_ok;
  logic reclaim_unit_ok;
  logic rotation_ok;
  logic flight_match;

  always_comb begin
    reclaim_idle_ok = !(grant_any && !in_budget_i[grant_part_i]) ||
                      ((demand_i & in_budget_i & live_i) == '0);
    reclaim_unit_ok = (!(grant_any && grant_reclaimed_i) ||
                       (!cu_reclaim_busy_i && !(issue_i.valid && issue_i.reclaimed))) &&
                      (!(issue_i.valid && issue_i.reclaimed) || !cu_reclaim_busy_i) &&
                      (!grant_any || (grant_reclaimed_i == !in_budget_i[grant_part_i]));
    rotation_ok = (rot_q == rot_ptr_i);
    flight_match = (int_q == int_flight_i) && (fma_q == fma_flight_i);
  end

  // Form the rules per partition
  logic [NumParts-1:0] within_budget;
  logic [NumParts-1:0] strict_budget;
  logic [NumParts-1:0] counts_match;
  logic [NumParts-1:0] stage1_sound;
  logic [NumParts-1:0] config_match;
  logic grant_one;
  logic older_antisymmetric;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      within_budget[p] = !(hit[p] && !issue_i.reclaimed) || (in_budget_issued_q[p] < budget_q[p]);
      strict_budget[p] = !(hit[p] && !issue_i.reclaimed) || (issued_q[p] < budget_q[p]);
      counts_match[p]  = (count_i[p] == issued_q[p]) && (in_budget_issued_q[p] <= issued_q[p]) &&
                         (issued_q[p] <= BudgetW'(pos_q));
      config_match[p]  = (budget_win_i[p] == budget_q[p]) && (budget_s1_i[p] == sample_q[p]) &&
                         ((pos_q > SamplePos) || (sample_q[p] == budget_q[p]));
      // An in-budget flag of the last position is for the next window, which starts empty
      if (!in_budget_i[p]) begin
        stage1_sound[p] = 1'b1;
      end else if (win_i == LastPos) begin
        stage1_sound[p] = (budget_s1_i[p] != '0);
      end else begin
        stage1_sound[p] = ({1'b0, count_i[p]} + (BudgetW + 1)'(hit[p])) < {1'b0, budget_win_i[p]};
      end
    end
    grant_one = ((grant_vec_i & (grant_vec_i - 1'b1)) == '0);
    older_antisymmetric = 1'b1;
    for (int i = 0; i < NumSlots; i++) begin
      for (int j = 0; j < NumSlots; j++) begin
        if (older_i[i][j] && older_i[j][i]) begin
          older_antisymmetric = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // Check the rules, and the supporting invariants that make them inductive
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (&within_budget);
      assert (&strict_budget);
      assert (grant_one);
      assert ((win_i == pos_q) && (first_i == first_q) && (!first_q || (pos_q == '0)));
      assert (&counts_match);
      assert (&config_match);
      assert (&stage1_sound);
      assert (older_antisymmetric);
      assert (win_ok);
      assert (&mem_place_ok);
      assert (reclaim_idle_ok);
      assert (reclaim_unit_ok);
      assert (rotation_ok);
      assert (flight_match);
    end
  end
`else
  BudgetPerWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &within_budget);
  InBudgetIssueUnderBudget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &strict_budget);
  OneIssuePerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_one);
  WindowFromReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (win_i == pos_q) && (first_i == first_q) && (!first_q || (pos_q == '0)));
  WindowCountsMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &counts_match);
  WindowBudgetLatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &config_match);
  InBudgetFlagSound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &stage1_sound);
  IssueWindowFromReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_ok);
  MemIssueFindsPlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &mem_place_ok);
  ReclaimOnlyInIdleSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_idle_ok);
  ReclaimUnitFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_unit_ok);
  RotationOnInBudgetGrants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rotation_ok);
  InBudgetFlightCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_match);
`endif

endmodule
