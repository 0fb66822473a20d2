// Slack reclaim, collector minimum and fault cause tests

// Loop kernels and the feed shared by the tests below
class ksc_share_test extends ksc_sched_test;
  localparam int LoopCounter = 1;
  localparam int LoopOne = 15;

  int loop_iterations = 100;

  function new(string name, ksc_env env);
    super.new(name, env);
  endfunction

  // Give a loop of twelve independent instructions, IADD with an immediate and FADD in turn, then the
  // counter, its compare and the branch back
  function ksc_kernel loop_kernel(string label, int iterations);
    ksc_kernel k = new(label, 32'h0800_0000 + 32'h0004_0000 * kernels_built++);
    int top;
    void'(k.add(ksc_asm::mov(LoopCounter, 0)));
    void'(k.add(ksc_asm::s2r(2, SR_LANE)));
    for (int r = 3; r < 9; r++) void'(k.add(ksc_asm::iaddi(r, 2, r)));
    for (int r = 9; r < 15; r++) void'(k.add(ksc_asm::i2f(r, 2, 0)));
    void'(k.add(ksc_asm::mov(LoopOne, 32'h3F80_0000)));
    top = k.words.size();
    for (int n = 0; n < 12; n++)
      if (n % 2 == 0) void'(k.add(ksc_asm::iaddi(3 + n / 2, 3 + n / 2, n + 1)));
      else void'(k.add(ksc_asm::fadd(9 + n / 2, 9 + n / 2, LoopOne)));
    void'(k.add(ksc_asm::iaddi(LoopCounter, LoopCounter, 1)));
    void'(k.add(ksc_asm::isetpi(0, LoopCounter, iterations, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 0)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Keep `count` loop warps of a partition resident until stop_feed is set
  task keep_loops(int part, int count, int iterations);
    int ids[$];
    ksc_launch_item item;
    while (!stop_feed) begin
      for (int j = ids.size() - 1; j >= 0; j--)
        if (rsb.records.exists(ids[j]) && rsb.records[ids[j]].done) ids.delete(j);
      if (ids.size() < count) begin
        launch_warp(loop_kernel($sformatf("p%0d_loop_%0d", part, rsb.launched_by_part[part]), iterations), part,
                    16, '1, item);
        ids.push_back(item.launch.launch_id);
      end else begin
        wait_cycles(16);
      end
    end
  endtask

  // Wait until every partition in the set has `count` warps started
  task wait_started(bit [NumParts-1:0] parts, int count, int limit = 20000);
    longint start = ksc_clock::cycle;
    for (int p = 0; p < NumParts; p++)
      while (parts[p] && rsb.started_in(p) < count && ksc_clock::cycle - start < limit) wait_cycles(8);
    $display("[test] %s: warps started at cycle %0d", name, ksc_clock::cycle);
  endtask
endclass

// Partitions 0 and 1 at their full budget of 400 beside partition 2 at budget 32, with or without slack reclaim
class ksc_reclaim_keep_test extends ksc_share_test;
  localparam int BudgetFull = 400;
  localparam int BudgetSmall = 32;

  bit slack;
  int seen[$];

  function new(ksc_env env, string name);
    super.new(name, env);
    slack = name == "reclaim_keep";
    rsb.expect_no_reclaim = !slack;
    env.memory.latency_min = 20;
    env.memory.latency_max = 60;
    env.monitor.done_stall_percent = 0;
    env.watchdog_cycles = 400_000;
  endfunction

  virtual task configure();
    // Lower budgets before raising others, so the sum never passes 1,024
    env.apb.write(part_reg(3, PartBudget), 0);
    env.apb.write(part_reg(2, PartBudget), BudgetSmall);
    env.apb.write(part_reg(0, PartBudget), BudgetFull);
    env.apb.write(part_reg(1, PartBudget), BudgetFull);
    env.apb.write(part_reg(0, PartCtrl), 0);
    env.apb.write(part_reg(1, PartCtrl), 0);
    env.apb.write(part_reg(2, PartCtrl), 3 | (slack ? CtrlSlack : 0));
    for (int p = 0; p < 3; p++) env.enable(p);
    for (int p = 0; p < 3; p++) watch_part[p] = 1;
    $display("[test] %s: budgets %0d %0d %0d 0, levels 0 0 3, slack reclaim of partition 2 %s", name, BudgetFull,
             BudgetFull, BudgetSmall, slack ? "on" : "off");
  endtask

  virtual task stimulus();
    for (int p = 0; p < 3; p++) begin
      automatic int part = p;
      fork
        keep_loops(part, per_core(6), loop_iterations);
      join_none
    end
    wait_started(4'b0111, per_core(6));
    wait_cycles(2048);
    measure(6, 4'b0111, 1, slack ? "slack on" : "slack off", seen);
    stop_feed = 1;
  endtask

  // Judge each measured window on the exact count of the retire trace
  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++) begin
      int least[2] = '{1 << 30, 1 << 30};
      int taken_low = 1 << 30;
      int taken_high = 0;
      foreach (seen[i]) begin
        ksc_window_count_t c[3];
        for (int p = 0; p < 3; p++) c[p] = env.window.count(p, seen[i], sc);
        $display("[test] %s: sub-core %0d window %0d: partition 0 %0d, partition 1 %0d, partition 2 %0d (%0d reclaimed)",
                 name, sc, seen[i], c[0].issued, c[1].issued, c[2].issued, c[2].reclaimed);
        for (int p = 0; p < 2; p++) begin
          if (c[p].issued < least[p]) least[p] = c[p].issued;
          if (c[p].issued != BudgetFull)
            env.sb.fail($sformatf("sub-core %0d window %0d: partition %0d issued %0d, budget %0d", sc, seen[i], p,
                                  c[p].issued, BudgetFull));
        end
        if (c[2].reclaimed < taken_low) taken_low = c[2].reclaimed;
        if (c[2].reclaimed > taken_high) taken_high = c[2].reclaimed;
        if (slack && c[2].reclaimed == 0)
          env.sb.fail($sformatf("sub-core %0d window %0d: partition 2 reclaimed nothing with slack reclaim on", sc,
                                seen[i]));
      end
      $display("RECLAIM_KEEP partition0_min=%0d partition1_min=%0d budget=%0d partition2_reclaimed=%0d..%0d slack=%0d windows=%0d subcore=%0d result=%s",
               least[0], least[1], BudgetFull, taken_low, taken_high, slack, seen.size(), sc,
               least[0] == BudgetFull && least[1] == BudgetFull && (!slack || taken_low > 0) ? "MET" : "MISSED");
    end
  endtask
endclass

// The isolation target with partitions 1 to 3 reclaiming beyond a budget of 64
class ksc_isolation_reclaim_test extends ksc_share_test;
  int level[NumParts];
  int solo_seen[$];
  int busy_seen[$];

  function new(ksc_env env);
    super.new("isolation_reclaim", env);
    rsb.expect_no_reclaim = 0;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.monitor.done_stall_percent = 0;
    env.watchdog_cycles = 400_000;
    loop_iterations = 40;
    level[0] = 0;
    for (int p = 1; p < NumParts; p++) level[p] = $urandom_range(0, 3);
  endfunction

  virtual task configure();
    env.apb.write(part_reg(0, PartBudget), 256);
    env.apb.write(part_reg(0, PartCtrl), level[0]);
    for (int p = 1; p < NumParts; p++) begin
      env.apb.write(part_reg(p, PartBudget), 64);
      env.apb.write(part_reg(p, PartCtrl), level[p] | CtrlSlack);
    end
    env.enable(0);
    watch_part[0] = 1;
    $display("[test] %s: budgets 256 64 64 64, levels %0d %0d %0d %0d, slack reclaim on partitions 1 to 3, memory latency 400",
             name, level[0], level[1], level[2], level[3]);
  endtask

  virtual task stimulus();
    fork
      keep_loops(0, per_core(8), loop_iterations);
    join_none
    wait_started(4'b0001, per_core(8));
    wait_cycles(1024);
    measure(4, 4'b0001, 0, "solo", solo_seen);

    // Add the reclaiming partitions and let the memory fill up
    for (int p = 1; p < NumParts; p++) env.enable(p);
    for (int p = 1; p < NumParts; p++) begin
      automatic int part = p;
      fork
        keep_resident(part, '{KERNEL_CONTROL}, per_core(8));
      join_none
    end
    wait_cycles(2048);
    measure(8, 4'b1111, 1, "loaded", busy_seen);
    stop_feed = 1;
  endtask

  // Hold partition 0 to 250 issues and to 2% of its solo run
  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++) begin
      for (int p = 1; p < NumParts; p++) env.window.show(p, busy_seen[0], busy_seen[$], sc);
      void'(env.window.isolation_figure(0, solo_seen, busy_seen, "reclaim", env.sb, 1, 250, 0.98, sc));
    end
  endtask
endclass

// A partition with collector minimum 0 while idle partitions hold minimums that sum to 8
class ksc_cu_min_idle_test extends ksc_share_test;
  // Seven dependent instructions at about 20 cycles each and two I-cache misses of at most 40 cycles
  // need about 300 cycles, so 2,000 leaves room for any arbitration but none for a partition that never
  // gets a unit
  localparam int Bound = 2000;
  int cu_min[NumParts] = '{3, 3, 2, 0};
  int write_order[NumParts] = '{3, 2, 0, 1};
  bit finished_work;

  function new(ksc_env env, string name);
    super.new(name, env);
    finished_work = name == "cu_min_idle_after";
    env.monitor.done_stall_percent = 0;
  endfunction

  virtual task configure();
    word_t data;

    // Write the minimums while every partition is DISABLED, lowering before raising so the sum never
    // passes 8, and read them back
    foreach (write_order[i]) env.apb.write(part_reg(write_order[i], PartCuMin), cu_min[write_order[i]]);
    for (int p = 0; p < NumParts; p++) begin
      env.apb.read(part_reg(p, PartCuMin), data);
      if (data[3:0] != cu_min[p])
        env.sb.fail($sformatf("CU_MIN of partition %0d reads %0d after a write of %0d", p, data[3:0], cu_min[p]));
    end
    for (int p = 0; p < NumParts; p++) env.enable(p);
    for (int p = 0; p < NumParts; p++) watch_part[p] = 1;
    $display("[test] %s: CU_MIN 3 3 2 0 accepted, all four partitions enabled", name);
  endtask

  function ksc_kernel short_kernel(string label);
    ksc_kernel k = new(label, 32'h0800_0000 + 32'h0004_0000 * kernels_built++);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::mov(2, 5)));
    void'(k.add(ksc_asm::iadd(3, 1, 2)));
    void'(k.add(ksc_asm::i2f(4, 3, 0)));
    void'(k.add(ksc_asm::fadd(5, 4, 4)));
    void'(k.add(ksc_asm::iaddi(6, 3, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    ksc_launch_item earlier[$];
    longint accepted;
    longint waited;
    int id;

    // Let partitions 0 to 2 run loops to their end first
    if (finished_work) begin
      for (int p = 0; p < 3; p++)
        repeat (per_core(2)) begin
          launch_warp(loop_kernel($sformatf("p%0d_loop_%0d", p, rsb.launched_by_part[p]), 10), p, 16, '1, item);
          earlier.push_back(item);
        end
      env.wait_done();
      foreach (earlier[i]) check_status(earlier[i], DONE_OK);
      $display("[test] %s: work of partitions 0 to 2 finished at cycle %0d", name, ksc_clock::cycle);
    end

    launch_warp(short_kernel("p3_short"), 3, 8, '1, item);
    id = item.launch.launch_id;
    while (!env.window.launch_seen.exists(id)) wait_cycles(1);
    accepted = env.window.launch_seen[id];
    $display("[test] %s: launch %0d of partition 3 accepted at edge %0d", name, id, accepted);
    while (!rsb.records[id].done && env.window.edge_count - accepted <= Bound) wait_cycles(1);
    waited = env.window.edge_count - accepted;
    if (!rsb.records[id].done) begin
      env.sb.fail($sformatf("launch %0d of partition 3 not complete %0d cycles after its acceptance, %0d retires",
                            id, Bound, rsb.records[id].retired));

      // Kill the partition so the run ends here
      rsb.lossy[id] = 1;
      watch_part[3] = 0;
      env.apb.write(part_reg(3, PartCmd), CmdKill);
      return;
    end
    check_status(item, DONE_OK);
    if (rsb.records[id].retired != 7)
      env.sb.fail($sformatf("launch %0d retired %0d instructions, expected 7", id, rsb.records[id].retired));
    $display("CU_MIN_IDLE cycles=%0d bound=%0d retires=%0d variant=%s result=MET", waited, Bound,
             rsb.records[id].retired, finished_work ? "after_work" : "idle");
  endtask
endclass

// One retire of the warp under test
typedef struct {
  int          seq;
  word_t       pc;
  trap_cause_e cause;
  int          subcore;
} ksc_cause_retire_t;

// A double-bit error in R5 of a looping warp, and the causes of the instructions that the halt flushes
class ksc_fault_cause_test extends ksc_share_test;
  localparam int Part = 1;
  localparam int Row = 41;
  localparam int Lane = 3;

  ksc_cause_retire_t seen[$];
  int                watched = -1;
  word_t             reader_pc;

  function new(ksc_env env);
    super.new("fault_cause", env);
    env.monitor.done_stall_percent = 0;
    expect_faults(Part);
  endfunction

  virtual task configure();
    env.set_region(Part, 20, 21);
    env.enable(Part);
    $display("[test] %s: partition %0d with REGION blocks 20 to 21", name, Part);
  endtask

  function ksc_kernel reader_kernel();
    ksc_kernel k = new("p1_r5_loop", 32'h0800_0000 + 32'h0004_0000 * kernels_built++);
    int top;
    void'(k.add(ksc_asm::s2r(0, SR_LANE)));
    void'(k.add(ksc_asm::mov(5, 7)));
    void'(k.add(ksc_asm::mov(7, 2000)));
    top = k.words.size();
    void'(k.add(ksc_asm::iadd(6, 5, 6)));
    void'(k.add(ksc_asm::iaddi(7, 7, -1)));
    void'(k.add(ksc_asm::isetpi(0, 7, 0, CMP_GT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 0)));
    void'(k.add(ksc_asm::exit_warp()));
    reader_pc = k.base + 8 * top;
    return k;
  endfunction

  // Note every retire of the watched launch
  task watch_retires();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && int'(env.vif.retire[sc][l].launch_id) == watched) begin
            ksc_cause_retire_t r;
            r.seq = env.vif.retire[sc][l].seq;
            r.pc = env.vif.retire[sc][l].pc;
            r.cause = env.vif.retire[sc][l].cause;
            r.subcore = sc;
            seen.push_back(r);
          end
    end
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    ksc_warp_record rec;
    int waited;
    int bank;
    word_t data;
    int reader_seq = -1;
    int faulted = 0;
    int killed = 0;

    fork
      watch_retires();
    join_none
    launch_warp(reader_kernel(), Part, 8, '1, item);
    watched = item.launch.launch_id;
    rsb.lossy[watched] = 1;
    rec = rsb.records[watched];
    while (rec.retired < 20) wait_cycles(1);

    // Flip bits 4 and 17 of lane 3 of R5, which lies in bank (5 + slot) mod 4, row 41
    bank = (5 + rec.slot) % NumBanks;
    $display("[test] %s: injecting sub-core %0d bank %0d row %0d word %0d bits 4 and 17 without verify at cycle %0d, after %0d retires",
             name, rec.subcore, bank, Row, Lane, ksc_clock::cycle, rec.retired);
    write_inject(inject_rf(bank, Row, Lane, 4, 17, 1, 0, rec.subcore));
    wait_state(Part, PART_HALTED, 5000, waited);
    env.apb.read(part_reg(Part, PartState), data);
    if (data[6:4] != FAULT_ECC_DOUBLE || env.vif.fault_status[Part].fault !== FAULT_ECC_DOUBLE)
      env.sb.fail($sformatf("partition %0d halted with STATE.fault_class %0d and fault_status_o class %s, expected ecc_double",
                            Part, data[6:4], env.vif.fault_status[Part].fault.name()));
    else
      $display("[test] %s: partition %0d halted with ecc_double", name, Part);
    while (!rec.done) wait_cycles(1);
    if (!(rsb.final_status[watched] == DONE_FAULTED ||
          (rsb.final_status[watched] == DONE_TRAP && rsb.fault_retired.exists(watched))))
      env.sb.fail($sformatf("launch %0d completed %s, expected FAULTED", watched,
                            rsb.final_status[watched].name()));

    // The oldest flushed reader of R5 read the error, since each reader waits for the one before
    foreach (seen[i]) begin
      if (seen[i].cause == TRAP_NONE) continue;
      $display("[test] %s: seq %0d pc %08h [%s] retired %s", name, seen[i].seq, seen[i].pc,
               disasm(env.code.get(seen[i].pc)), seen[i].cause.name());
      if (seen[i].pc == reader_pc && (reader_seq < 0 || seen[i].seq < reader_seq)) reader_seq = seen[i].seq;
    end
    foreach (seen[i]) begin
      if (seen[i].cause == TRAP_NONE) continue;
      if (seen[i].cause == TRAP_FAULT) faulted++;
      if (seen[i].cause == TRAP_KILLED) killed++;
      if (seen[i].seq == reader_seq && seen[i].cause != TRAP_FAULT)
        env.sb.fail($sformatf("seq %0d, the IADD that read R5, retired %s, expected TRAP_FAULT", seen[i].seq,
                              seen[i].cause.name()));
      if (seen[i].seq != reader_seq && seen[i].cause != TRAP_KILLED)
        env.sb.fail($sformatf("seq %0d [%s] retired %s, expected TRAP_KILLED", seen[i].seq,
                              disasm(env.code.get(seen[i].pc)), seen[i].cause.name()));
    end
    if (reader_seq < 0) env.sb.fail("no IADD that reads R5 retired with a trap cause");
    $display("FAULT_CAUSE reader_seq=%0d fault=%0d killed=%0d result=%s", reader_seq, faulted, killed,
             reader_seq >= 0 && faulted == 1 ? "MET" : "MISSED");

    // Leave the partition DISABLED
    env.apb.write(part_reg(Part, PartFault), FaultClearAll);
    wait_state(Part, PART_DISABLED, 200, waited);
  endtask
endclass

// Build a test of this file by name, or return null
function automatic ksc_test share_test(string name, ksc_env env);
  case (name)
    "reclaim_keep", "reclaim_keep_off": begin
      automatic ksc_reclaim_keep_test t = new(env, name);
      return t;
    end
    "isolation_reclaim": begin
      automatic ksc_isolation_reclaim_test t = new(env);
      return t;
    end
    "cu_min_idle", "cu_min_idle_after": begin
      automatic ksc_cu_min_idle_test t = new(env, name);
      return t;
    end
    "fault_cause": begin
      automatic ksc_fault_cause_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
