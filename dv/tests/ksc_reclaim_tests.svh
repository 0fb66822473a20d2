// Exact slack reclaim and the fault cause of a flushed store

// One retire of a run, with its cycle counted from the run's first accepted launch
typedef struct {
  longint  at;
  int      subcore;
  int      lane;
  retire_t r;
} ksc_run_retire_t;

// Partition 0 beside partition 1 at budget 0, once with slack reclaim clear and once with it set
class ksc_reclaim_exact_test extends ksc_sched_test;
  localparam int Runs = 2;
  localparam int LoopCount = 7;
  localparam int LoopOne = 8;
  localparam int LoopFp = 9;
  localparam int LoopThree = 10;
  localparam int LoopLoad = 10;

  // Retires of windows 0 to Windows - 1 are compared, and the core is reset this many cycles after the
  // last of them ends, so that every issue of those windows has retired
  localparam int Windows = 5;
  localparam int CutMargin = 300;

  string     work;
  int        p0_warps = 8;
  int        p1_warps = 8;
  int        icache_latency;

  // Slack reclaim of partition 1 in the second run. +SECOND_SLACK=0 makes both runs alike, which shows
  // that the testbench itself repeats a run exactly
  int        second_slack = 1;

  ksc_kernel kernels[2];
  int        run_index = -1;
  longint    since_release;
  longint    first_accept[Runs];
  ksc_run_retire_t trace[Runs][$];
  int        issued[Runs][TbSubCores][NumParts][Windows];
  int        reclaimed[Runs][TbSubCores][NumParts][Windows];

  function new(ksc_env env, string name);
    super.new(name, env);
    work = name.substr(14, name.len() - 1);
    case (work)
      "iadd", "fadd": p0_warps = 4;
      "mix": p0_warps = 6;
      default: p0_warps = 8;
    endcase
    rsb.expect_no_reclaim = 0;
    void'($value$plusargs("SECOND_SLACK=%d", second_slack));

    // Remove every random choice of the models, so both runs see the same ports. The seed picks only
    // the I-cache latency, which holds for both runs.
    icache_latency = $urandom_range(1, 12);
    env.icache.latency_min = icache_latency;
    env.icache.latency_max = icache_latency;
    env.icache.stall_percent = 0;
    env.memory.latency_min = 20;
    env.memory.latency_max = 20;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
    env.launcher.gap_max = 0;
  endfunction

  // Start both partitions' kernels alike: lane, argument, a per-lane address and the loop constants
  function ksc_kernel start(string label, word_t base);
    ksc_kernel k = new(label, base);
    void'(k.add(ksc_asm::s2r(0, SR_LANE)));
    void'(k.add(ksc_asm::s2r(1, SR_ARG)));
    void'(k.add(ksc_asm::shli(2, 0, 2)));
    void'(k.add(ksc_asm::iadd(3, 1, 2)));
    void'(k.add(ksc_asm::mov(LoopCount, 400)));
    void'(k.add(ksc_asm::mov(LoopOne, 1)));
    void'(k.add(ksc_asm::mov(LoopFp, 32'h3F80_0000)));
    void'(k.add(ksc_asm::mov(LoopThree, 3)));
    return k;
  endfunction

  function void finish(ksc_kernel k, int top);
    void'(k.add(ksc_asm::iaddi(LoopCount, LoopCount, 32'hFFFF_FFFF)));
    void'(k.add(ksc_asm::isetpi(0, LoopCount, 0, CMP_GT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 0)));
    void'(k.add(ksc_asm::exit_warp()));
  endfunction

  // Build partition 0's dependent loop of the chosen work
  function ksc_kernel part0_kernel();
    ksc_kernel k = start($sformatf("p0_%s", work), 32'h0C00_0000);
    int top = k.words.size();
    for (int j = 0; j < 12; j++)
      case (work)
        "iadd": void'(k.add(ksc_asm::iaddi(LoopOne, LoopOne, j + 1)));
        "fadd": void'(k.add(ksc_asm::fadd(LoopFp, LoopFp, LoopFp)));
        "mix":
          if (j % 2 == 0) void'(k.add(ksc_asm::iaddi(LoopOne, LoopOne, j + 1)));
          else void'(k.add(ksc_asm::fadd(LoopFp, LoopFp, LoopFp)));
        "ldg":
          if (j % 3 == 0) void'(k.add(ksc_asm::ldg(LoopLoad, 3, 0)));
          else void'(k.add(ksc_asm::iadd(LoopOne, LoopOne, LoopLoad)));
        default: void'(k.add(ksc_asm::ffma(LoopFp, LoopFp, LoopThree, 11)));
      endcase
    finish(k, top);
    return k;
  endfunction

  // Build partition 1's loop of independent work: IMAD and FFMA beside the FFMA chain, else IADD and FADD
  function ksc_kernel part1_kernel();
    ksc_kernel k = start("p1_independent", 32'h0C10_0000);
    int top = k.words.size();
    for (int j = 0; j < 12; j++) begin
      int rd = 11 + j % 5;
      if (work == "ffma")
        void'(k.add(j % 2 == 0 ? ksc_asm::imad(rd, LoopOne, LoopThree, LoopFp) :
                                 ksc_asm::ffma(rd, LoopFp, LoopThree, LoopOne)));
      else
        void'(k.add(j % 2 == 0 ? ksc_asm::iadd(rd, LoopOne, LoopThree) : ksc_asm::fadd(rd, LoopFp, LoopFp)));
    end
    finish(k, top);
    return k;
  endfunction

  // Count edges from the release of reset, and note every retire of the current run and its first
  // accepted launch
  task record();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) begin
        since_release = 0;
        continue;
      end
      since_release++;
      if (run_index < 0) continue;
      if (first_accept[run_index] < 0 && env.vif.launch_valid === 1'b1 &&
          env.vif.launch_ready[env.vif.launch.part] === 1'b1)
        first_accept[run_index] = since_release;
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1) begin
            ksc_run_retire_t e;
            e.at = since_release - first_accept[run_index];
            e.subcore = sc;
            e.lane = l;
            e.r = env.vif.retire[sc][l];
            trace[run_index].push_back(e);
          end
      sample_cycle();
    end
  endtask

  // Sample more of the ports in each cycle of a run, after its retires
  virtual task sample_cycle();
  endtask

  task configure_run(int r);
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartBudget), 0);
    env.apb.write(part_reg(0, PartBudget), 1024);
    env.apb.write(part_reg(0, PartCtrl), 0);
    env.apb.write(part_reg(1, PartCtrl), r == 1 && second_slack ? CtrlSlack : 0);
    env.enable(0);
    env.enable(1);
    $display("[test] %s: run %0d, budgets 1024 0 0 0, levels 0 0, slack reclaim of partition 1 %s, I-cache latency %0d",
             name, r, r == 1 && second_slack ? "set" : "clear", icache_latency);
  endtask

  // Queue the warps of both partitions in turn, with the same launch IDs and CTA indices in every run
  task launch_all();
    int count[2] = '{per_core(p0_warps), per_core(p1_warps)};
    int n = 0;
    env.next_launch_id = 1;
    for (int i = 0; count[0] > 0 || count[1] > 0; i++) begin
      int part = i % 2;
      ksc_launch_item item;
      if (count[part] == 0) continue;
      count[part]--;
      item = env.make_launch(kernels[part], part, 16, '1, 32'h1000_0000 + 32'h0000_1000 * n);
      item.launch.cta = n % 8;
      env.launch(item);
      n++;
    end
    $display("[test] %s: %0d warps of partition 0 and %0d of partition 1 queued at cycle %0d", name,
             per_core(p0_warps), per_core(p1_warps), ksc_clock::cycle);
  endtask

  // Reset the core in the middle of the work, and drop what the scoreboard expects of it
  task cut();
    ksc_launch_item item;
    run_index = -1;
    #3 env.vif.rst_n = 0;
    while (env.launcher.todo.try_get(item) != 0) item = null;
    wait_cycles(3);
    env.sb.abandon_all();
    rsb.lossy.delete();
    env.model_mem.copy_from(env.mem);
  endtask

  task one_run(int r);
    first_accept[r] = -1;
    run_index = r;
    env.reset(10);
    env.apb.check(RegId, IdValue);
    env.wait_init();
    configure_run(r);
    launch_all();

    // The units leave reset on the third edge after the release, where window 0 starts
    for (int w = 1; w <= Windows; w++) begin
      while (since_release < 3 + longint'(WindowCycles) * w) wait_cycles(1);
      $display("[test] %s: run %0d reached window %0d at cycle %0d, %0d retires so far", name, r, w,
               ksc_clock::cycle, trace[r].size());
    end
    while (since_release < 3 + longint'(WindowCycles) * Windows + CutMargin) wait_cycles(1);
    $display("[test] %s: run %0d cut by a core reset at cycle %0d, first launch accepted %0d cycles after the release",
             name, r, ksc_clock::cycle, first_accept[r]);
    cut();
    count_run(r);
  endtask

  // Count issues per window from the retire trace's window field
  function void count_run(int r);
    foreach (trace[r][i]) begin
      int w = int'(trace[r][i].r.win);
      int p = int'(trace[r][i].r.part);
      if (w >= Windows) continue;
      issued[r][trace[r][i].subcore][p][w]++;
      if (trace[r][i].r.reclaimed) reclaimed[r][trace[r][i].subcore][p][w]++;
    end
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int w = 0; w < Windows; w++)
        $display("[test] %s: run %0d sub-core %0d window %0d: partition 0 issued %0d, partition 1 issued %0d (%0d reclaimed)",
                 name, r, sc, w, issued[r][sc][0][w], issued[r][sc][1][w], reclaimed[r][sc][1][w]);
  endfunction

  function string show(ksc_run_retire_t e);
    return $sformatf("cycle %0d sub-core %0d lane %0d slot %0d launch %0d seq %0d pc %08h win %0d reclaimed %0d cause %0d sig %08h",
                     e.at, e.subcore, e.lane, e.r.slot, e.r.launch_id, e.r.seq, e.r.pc, e.r.win, e.r.reclaimed,
                     e.r.cause, e.r.sig);
  endfunction

  function bit same(ksc_run_retire_t a, ksc_run_retire_t b);
    return a.at == b.at && a.subcore == b.subcore && a.lane == b.lane && a.r.part == b.r.part &&
           a.r.slot == b.r.slot && a.r.launch_id == b.r.launch_id && a.r.seq == b.r.seq && a.r.pc == b.r.pc &&
           a.r.reclaimed == b.r.reclaimed && a.r.win == b.r.win && a.r.cause == b.r.cause && a.r.sig == b.r.sig;
  endfunction

  // Compare partition 0's retires of both runs record for record, and give the number that differ
  function int compare_trace(output int records);
    ksc_run_retire_t own[Runs][$];
    int differ = 0;
    int longest;
    for (int r = 0; r < Runs; r++)
      foreach (trace[r][i]) if (trace[r][i].r.part == 0) own[r].push_back(trace[r][i]);
    records = own[0].size();
    longest = own[0].size() > own[1].size() ? own[0].size() : own[1].size();
    if (own[0].size() != own[1].size())
      env.sb.fail($sformatf("partition 0 retired %0d instructions with slack reclaim clear and %0d with it set",
                            own[0].size(), own[1].size()));
    for (int i = 0; i < longest; i++) begin
      if (i < own[0].size() && i < own[1].size() && same(own[0][i], own[1][i])) continue;
      differ++;
      if (differ <= 5)
        $display("[test] %s: partition 0 retire %0d differs:\n    clear %s\n    set   %s", name, i,
                 i < own[0].size() ? show(own[0][i]) : "none", i < own[1].size() ? show(own[1][i]) : "none");
    end
    return differ;
  endfunction

  virtual task run();
    int records;
    int differ;
    env.start();
    fork
      watch_faults();
      record();
    join_none
    watch_part[0] = 1;
    watch_part[1] = 1;
    kernels[0] = part0_kernel();
    kernels[1] = part1_kernel();
    $display("[test] %s: partition 0 kernel:\n%s", name, kernels[0].listing());
    $display("[test] %s: partition 1 kernel:\n%s", name, kernels[1].listing());
    for (int r = 0; r < Runs; r++) one_run(r);
    env.final_checks();

    if (first_accept[0] != first_accept[1])
      env.sb.fail($sformatf("the first launch was accepted %0d cycles after the release in run 0 and %0d in run 1",
                            first_accept[0], first_accept[1]));
    differ = compare_trace(records);
    if (differ > 0) env.sb.fail($sformatf("%0d of partition 0's retire records differ between the runs", differ));

    // Judge every window of every sub-core, and require that reclaim took place at all
    for (int sc = 0; sc < TbSubCores; sc++) begin
      int sum[Runs] = '{0, 0};
      int taken_low = 1 << 30;
      int taken_high = 0;
      int equal = 1;
      for (int w = 0; w < Windows; w++) begin
        if (issued[0][sc][0][w] != issued[1][sc][0][w]) begin
          equal = 0;
          env.sb.fail($sformatf("sub-core %0d window %0d: partition 0 issued %0d with slack reclaim clear, %0d with it set",
                                sc, w, issued[0][sc][0][w], issued[1][sc][0][w]));
        end
        if (w >= 2) begin
          for (int r = 0; r < Runs; r++) sum[r] += issued[r][sc][0][w];
          if (reclaimed[1][sc][1][w] < taken_low) taken_low = reclaimed[1][sc][1][w];
          if (reclaimed[1][sc][1][w] > taken_high) taken_high = reclaimed[1][sc][1][w];
        end
      end
      if (second_slack && taken_low == 0)
        env.sb.fail($sformatf("sub-core %0d: partition 1 reclaimed nothing in a window from 2 on", sc));
      $display("RECLAIM_EXACT work=%s subcore=%0d windows2to4_off=%0d windows2to4_on=%0d reclaimed=%0d..%0d records=%0d differing=%0d icache_latency=%0d result=%s",
               work, sc, sum[0], sum[1], taken_low, taken_high, records, differ, icache_latency,
               equal && differ == 0 && (taken_low > 0 || !second_slack) ? "MET" : "MISSED");
    end
  endtask
endclass

// Partition 1 killed while it reclaims, at several positions of one window, in a run with its slack
// reclaim clear and in one with it set
class ksc_reclaim_kill_test extends ksc_reclaim_exact_test;
  localparam int Victim = 1;

  // Allow 100 cycles in KILLING. The flush reaches the collector in two, granted reads return in two,
  // a killed reclaimed instruction drops and retires in a few more, a warp completes four cycles after it
  // stops with nothing in flight, and the 16 completions of two sub-cores leave one a cycle, which adds
  // up to about 40
  localparam int KillLimit = 100;

  // Read partition 1's registers this many cycles after the kill, the same in both runs
  localparam int ReadAfter = KillLimit + 4;

  int     kill_window = 2;
  int     positions[$];
  int     position;
  longint kill_start;
  longint killing_at[Runs];
  longint disabled_at[Runs];
  int     killed_done[Runs];
  int     other_done[Runs];
  int     killed_retires[Runs];
  int     own_while_killing[Runs];
  int     ready_after[Runs];
  word_t  state_read[Runs];
  word_t  fault_read[Runs];
  word_t  tags_read[Runs];
  event   kill_go;
  event   read_go;
  event   cut_go;

  // Count the failing positions and cases for the closing line
  int     failed_positions[$];
  int     changed_cases;
  int     differ_cases;
  int     fell_cases;
  int     worst_fall;
  int     longest_kill;

  function new(ksc_env env, string name);
    string list;
    super.new(env, name);
    work = "ffma";
    p0_warps = 8;
    p1_warps = 8;
    icache_latency = 3;
    env.icache.latency_min = 3;
    env.icache.latency_max = 3;
    env.memory.latency_min = 4;
    env.memory.latency_max = 4;
    void'($value$plusargs("KILL_WINDOW=%d", kill_window));

    // Take the positions from +KILL_AT, a list separated by commas, or spread 24 from 100 to 951
    if ($value$plusargs("KILL_AT=%s", list)) begin
      int from = 0;
      for (int i = 0; i <= list.len(); i++)
        if (i == list.len() || list[i] == ",") begin
          if (i > from) positions.push_back(list.substr(from, i - 1).atoi());
          from = i + 1;
        end
    end else begin
      for (int i = 0; i < 24; i++) positions.push_back(100 + 37 * i);
    end
    if (kill_window < 1 || kill_window + 1 >= Windows)
      $fatal(1, "kill window %0d leaves no window before it or after it to count", kill_window);
    foreach (positions[i])
      if (positions[i] < 0 || positions[i] >= WindowCycles)
        $fatal(1, "kill position %0d lies outside a window", positions[i]);

    // Give every position room for its own failures, and each run some 4,500 cycles with the kill in
    // window 2
    env.sb.max_errors += positions.size() * (Runs * 7 + TbSubCores * 3);
    env.watchdog_cycles = 20_000 + longint'(positions.size()) * Runs * (kill_window + 3) * WindowCycles;
  endfunction

  // Time the kill and the register reads, and watch partition 1 from the kill on. A sample at edge n
  // shows cycle n - 1, the kill's access phase is cycle kill_start + 1 and KILLING starts in the next
  virtual task sample_cycle();
    int r = run_index;
    longint kill_cycle = kill_start + 1;
    if (since_release == kill_start) -> kill_go;
    if (since_release == kill_start + ReadAfter) -> read_go;
    if (since_release == 3 + longint'(WindowCycles) * (kill_window + 2) + CutMargin) -> cut_go;
    if (since_release <= kill_cycle) return;

    // Count completions and killed retires of partition 1
    if (env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1 && env.vif.done.part == Victim) begin
      if (env.vif.done.status == DONE_KILLED) killed_done[r]++;
      else other_done[r]++;
    end
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int l = 0; l < NumRetire; l++)
        if (env.vif.retire[sc][l].valid === 1'b1) begin
          if (env.vif.retire[sc][l].part == Victim && env.vif.retire[sc][l].cause == TRAP_KILLED)
            killed_retires[r]++;
          if (env.vif.retire[sc][l].part == 0 && disabled_at[r] < 0) own_while_killing[r]++;
        end

    // Note the first cycles of KILLING and DISABLED, and launch_ready_o[1] past the kill's first cycle
    if (killing_at[r] < 0 && env.vif.fault_status[Victim].state === PART_KILLING) killing_at[r] = since_release;
    if (disabled_at[r] < 0 && killing_at[r] >= 0 && env.vif.fault_status[Victim].state === PART_DISABLED)
      disabled_at[r] = since_release;
    if (since_release > kill_cycle + 2 && env.vif.launch_ready[Victim] !== 1'b0) ready_after[r]++;
  endtask

  task kill_run(int r);
    first_accept[r] = -1;
    killing_at[r] = -1;
    disabled_at[r] = -1;
    killed_done[r] = 0;
    other_done[r] = 0;
    killed_retires[r] = 0;
    own_while_killing[r] = 0;
    ready_after[r] = 0;
    trace[r].delete();

    // The setup phase of the kill starts in the cycle before position k, so its access phase is at k
    kill_start = 2 + longint'(WindowCycles) * kill_window + position;
    run_index = r;
    env.reset(10);
    env.apb.check(RegId, IdValue);
    env.wait_init();
    configure_run(r);
    launch_all();

    // Let partition 1's warps die, and forget the killed retires of earlier runs, whose launch IDs repeat
    rsb.lossy_seq.delete();
    rsb.fault_retired.delete();
    foreach (rsb.records[id]) if (rsb.records[id].item.launch.part == Victim) rsb.lossy[id] = 1;

    // Kill partition 1, read its registers once the kill must have ended, and cut the run
    @(kill_go);
    env.apb.write(part_reg(Victim, PartCmd), CmdKill);
    $display("[test] %s: run %0d, partition 1 killed at position %0d of window %0d (cycle %0d)", name, r,
             position, kill_window, ksc_clock::cycle);
    @(read_go);
    env.apb.read(part_reg(Victim, PartState), state_read[r]);
    env.apb.read(part_reg(Victim, PartFault), fault_read[r]);
    env.apb.read(part_reg(Victim, PartTags), tags_read[r]);
    @(cut_go);
    cut();
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int p = 0; p < NumParts; p++)
        for (int w = 0; w < Windows; w++) begin
          issued[r][sc][p][w] = 0;
          reclaimed[r][sc][p][w] = 0;
        end
    foreach (trace[r][i]) begin
      int w = int'(trace[r][i].r.win);
      if (w >= Windows) continue;
      issued[r][trace[r][i].subcore][trace[r][i].r.part][w]++;
      if (trace[r][i].r.reclaimed) reclaimed[r][trace[r][i].subcore][trace[r][i].r.part][w]++;
    end
    $display("[test] %s: run %0d, KILLING from cycle %0d to %0d after the release, %0d KILLED completions, %0d killed retires, partition 0 retired %0d meanwhile",
             name, r, killing_at[r], disabled_at[r], killed_done[r], killed_retires[r], own_while_killing[r]);
  endtask

  // Check the kill of one run against the state table and the register descriptions
  function bit kill_ok(int r);
    string run_name = r == 0 ? "slack reclaim clear" : "slack reclaim set";
    string where = $sformatf("position %0d, %s", position, run_name);
    int fails = env.sb.errors;
    if (killing_at[r] != kill_start + 3)
      env.sb.fail($sformatf("%s: fault_status_o first shows KILLING at cycle %0d, expected %0d", where,
                            killing_at[r], kill_start + 3));
    if (disabled_at[r] < 0)
      env.sb.fail($sformatf("%s: partition 1 never reached DISABLED after the kill", where));
    else if (disabled_at[r] - killing_at[r] > KillLimit)
      env.sb.fail($sformatf("%s: partition 1 was KILLING for %0d cycles, more than %0d", where,
                            disabled_at[r] - killing_at[r], KillLimit));
    if (own_while_killing[r] == 0)
      env.sb.fail($sformatf("%s: partition 0 retired nothing while partition 1 was KILLING", where));
    if (killed_done[r] != per_core(p1_warps) || other_done[r] != 0)
      env.sb.fail($sformatf("%s: %0d KILLED and %0d other completions of partition 1 after the kill, expected %0d KILLED",
                            where, killed_done[r], other_done[r], per_core(p1_warps)));
    if (ready_after[r] != 0)
      env.sb.fail($sformatf("%s: launch_ready_o[1] high in %0d cycles after the kill's first cycle", where,
                            ready_after[r]));
    if (state_read[r][7:0] != 0 || fault_read[r][9:0] != 0 || tags_read[r][6:0] != 0)
      env.sb.fail($sformatf("%s: %0d cycles after the kill STATE %08h FAULT %08h TAGS %08h, expected DISABLED with no fault and no tag",
                            where, ReadAfter, state_read[r], fault_read[r], tags_read[r]));
    if (r == 0 && killed_retires[r] != 0)
      env.sb.fail($sformatf("%s: %0d killed retires of partition 1, which never issued past window 0", where,
                            killed_retires[r]));
    return env.sb.errors == fails;
  endfunction

  // Compare partition 0's records of both runs in each sub-core, and report the first that differs
  function bit trace_same(int sc);
    ksc_run_retire_t own[Runs][$];
    longint kill_at = kill_start + 2 - first_accept[0];
    for (int r = 0; r < Runs; r++)
      foreach (trace[r][i]) if (trace[r][i].r.part == 0 && trace[r][i].subcore == sc) own[r].push_back(trace[r][i]);
    for (int i = 0; i < own[0].size() || i < own[1].size(); i++) begin
      if (i < own[0].size() && i < own[1].size() && same(own[0][i], own[1][i])) continue;
      env.sb.fail($sformatf("position %0d sub-core %0d: partition 0 record %0d of %0d differs (%s the kill)\n    expected %s\n    seen     %s",
                            position, sc, i, own[0].size(),
                            i < own[0].size() && own[0][i].at <= kill_at ? "before" : "after",
                            i < own[0].size() ? show(own[0][i]) : "none",
                            i < own[1].size() ? show(own[1][i]) : "none"));
      return 0;
    end
    return 1;
  endfunction

  // Run one kill position twice and judge it
  task judge_position();
    int met = 1;
    for (int r = 0; r < Runs; r++) kill_run(r);
    if (first_accept[0] != first_accept[1])
      env.sb.fail($sformatf("position %0d: the first launch was accepted %0d cycles after the release in run 0 and %0d in run 1",
                            position, first_accept[0], first_accept[1]));
    for (int r = 0; r < Runs; r++) met &= kill_ok(r);
    for (int sc = 0; sc < TbSubCores; sc++) begin
      int off = issued[0][sc][0][kill_window] + issued[0][sc][0][kill_window + 1];
      int on = issued[1][sc][0][kill_window] + issued[1][sc][0][kill_window + 1];
      int taken = reclaimed[1][sc][Victim][kill_window - 1];
      bit equal = trace_same(sc);
      if (off != on)
        env.sb.fail($sformatf("position %0d sub-core %0d: partition 0 issued %0d in windows %0d and %0d with slack reclaim clear, %0d with it set",
                              position, sc, off, kill_window, kill_window + 1, on));
      if (second_slack && taken == 0)
        env.sb.fail($sformatf("position %0d sub-core %0d: partition 1 reclaimed nothing in window %0d, before the kill",
                              position, sc, kill_window - 1));
      if (!equal) changed_cases++;
      if (on != off) differ_cases++;
      if (on < off) begin
        fell_cases++;
        if (off - on > worst_fall) worst_fall = off - on;
      end
      met &= equal && off == on && (taken > 0 || !second_slack);
      $display("RECLAIM_KILL_EXACT position=%0d subcore=%0d issued_off=%0d issued_on=%0d reclaimed_before=%0d trace=%s killing_off=%0d killing_on=%0d killed_retires_on=%0d result=%s",
               position, sc, off, on, taken, equal ? "same" : "differs", disabled_at[0] - killing_at[0],
               disabled_at[1] - killing_at[1], killed_retires[1],
               equal && off == on && (taken > 0 || !second_slack) ? "MET" : "MISSED");
    end
    for (int r = 0; r < Runs; r++)
      if (disabled_at[r] >= 0 && disabled_at[r] - killing_at[r] > longest_kill)
        longest_kill = disabled_at[r] - killing_at[r];
    if (!met) failed_positions.push_back(position);
  endtask

  virtual task run();
    string failed = "";
    env.start();
    fork
      watch_faults();
      record();
    join_none
    watch_part[0] = 1;
    watch_part[1] = 1;
    kernels[0] = part0_kernel();
    kernels[1] = part1_kernel();
    $display("[test] %s: partition 0 kernel:\n%s", name, kernels[0].listing());
    $display("[test] %s: partition 1 kernel:\n%s", name, kernels[1].listing());
    $display("[test] %s: %0d kill positions in window %0d, I-cache latency 3, memory latency 4", name,
             positions.size(), kill_window);
    foreach (positions[i]) begin
      position = positions[i];
      judge_position();
    end
    env.final_checks();
    foreach (failed_positions[i]) failed = {failed, $sformatf(" %0d", failed_positions[i])};
    $display("RECLAIM_KILL_EXACT_SUMMARY positions=%0d failed=%0d%s cases=%0d trace_changed=%0d issues_differ=%0d issues_fell=%0d worst_fall=%0d longest_killing=%0d limit=%0d",
             positions.size(), failed_positions.size(), failed_positions.size() > 0 ? {" at", failed} : "",
             positions.size() * TbSubCores, changed_cases, differ_cases, fell_cases, worst_fall, longest_kill,
             KillLimit);
  endtask
endclass

// A store whose R5 read meets a double-bit error while its R3 read waits behind partition 0
class ksc_fault_cause_store_test extends ksc_sched_test;
  localparam int Part = 1;
  localparam int Row = 41;
  localparam int Lane = 3;
  localparam int InjectAfter = 800;
  localparam int Part0Loops = 24;

  ksc_run_retire_t seen[$];
  int              watched = -1;
  word_t           store_pc;

  function new(ksc_env env);
    super.new("fault_cause_store", env);
    env.memory.latency_min = 4;
    env.memory.latency_max = 4;
    env.monitor.done_stall_percent = 0;
    expect_faults(Part);
  endfunction

  virtual task configure();
    env.apb.write(part_reg(2, PartBudget), 0);
    env.apb.write(part_reg(3, PartBudget), 0);
    env.apb.write(part_reg(1, PartBudget), 256);
    env.apb.write(part_reg(0, PartBudget), 768);
    env.apb.write(part_reg(0, PartCtrl), 3);
    env.apb.write(part_reg(1, PartCtrl), 0);
    env.set_region(Part, 20, 21);
    env.apb.write(RegScrubInterval, 0);
    env.enable(0);
    env.enable(Part);
    watch_part[0] = 1;
    $display("[test] %s: budgets 768 256 0 0, levels 3 0, partition 1 REGION blocks 20 to 21, scrubber stopped",
             name);
  endtask

  function ksc_kernel store_kernel();
    ksc_kernel k = new("p1_store_loop", 32'h0C20_0000);
    int top;
    void'(k.add(ksc_asm::s2r(0, SR_LANE)));
    void'(k.add(ksc_asm::shli(1, 0, 2)));
    void'(k.add(ksc_asm::iaddi(3, 1, 32'h3000)));
    void'(k.add(ksc_asm::mov(5, 7)));
    void'(k.add(ksc_asm::mov(6, 100000)));
    top = k.words.size();
    store_pc = k.here();
    void'(k.add(ksc_asm::stg(3, 0, 5)));
    void'(k.add(ksc_asm::iaddi(6, 6, 32'hFFFF_FFFF)));
    void'(k.add(ksc_asm::isetpi(0, 6, 0, CMP_GT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 0)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Give each warp slot mod 4 a loop of twelve FFMAs whose sources all lie in bank `bank`
  function ksc_kernel bank_kernel(int bank);
    ksc_kernel k = new("p0_bank_loops", 32'h0C30_0000);
    int branches[4];
    for (int i = 0; i < 4; i++) branches[i] = -1;
    void'(k.add(ksc_asm::s2r(0, sreg_e'(1))));
    void'(k.add(ksc_asm::ri(OP_LOP, 0, 0, 3, LOP_AND)));
    for (int kk = 0; kk < 3; kk++) begin
      void'(k.add(ksc_asm::isetpi(0, 0, kk, CMP_EQ)));
      branches[kk] = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    end
    branches[3] = k.add(ksc_asm::bra(0));
    for (int kk = 0; kk < 4; kk++) begin
      int c = (bank - kk + 4) % 4;
      int dests[$];
      int top;
      for (int r = 4; r < 16; r++) if (r % 4 != c) dests.push_back(r);
      dests.push_back(2);
      k.patch(branches[kk], k.here());
      void'(k.add(ksc_asm::mov(1, Part0Loops)));
      top = k.words.size();
      for (int j = 0; j < 12; j++)
        void'(k.add(ksc_asm::ffma(dests[j % dests.size()], 4 + c, 8 + c, 12 + c)));
      void'(k.add(ksc_asm::iaddi(1, 1, 32'hFFFF_FFFF)));
      void'(k.add(ksc_asm::isetpi(1, 1, 0, CMP_GT)));
      void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 1)));
      void'(k.add(ksc_asm::exit_warp()));
    end
    return k;
  endfunction

  task watch_retires();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && int'(env.vif.retire[sc][l].launch_id) == watched) begin
            ksc_run_retire_t e;
            e.at = ksc_clock::cycle;
            e.subcore = sc;
            e.lane = l;
            e.r = env.vif.retire[sc][l];
            seen.push_back(e);
          end
    end
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    ksc_warp_record rec;
    ksc_kernel      loops;
    int             slot;
    int             bank;
    int             waited;
    word_t          data;
    longint         queued;
    int             faulted = 0;
    int             killed = 0;
    int             store_fault = 0;

    fork
      watch_retires();
    join_none
    launch_warp(store_kernel(), Part, 8, '1, item);
    watched = item.launch.launch_id;
    rsb.lossy[watched] = 1;
    rec = rsb.records[watched];
    while (rec.retired < 8) wait_cycles(1);
    slot = rec.slot;

    // Point every source of partition 0 at the bank of the store's R3
    bank = (3 + slot) % NumBanks;
    loops = bank_kernel(bank);
    $display("[test] %s: store warp in sub-core %0d slot %0d, R3 in bank %0d; partition 0 reads only bank %0d",
             name, rec.subcore, slot, bank, bank);
    repeat (per_core(6)) launch_warp(loops, 0, 16, '1, item);
    queued = ksc_clock::cycle;
    while (ksc_clock::cycle < queued + InjectAfter) wait_cycles(1);

    // Flip bits 4 and 17 of lane 3 of R5, in bank (5 + slot) mod 4, row 41
    $display("[test] %s: injecting sub-core %0d bank %0d row %0d word %0d bits 4 and 17 without verify at cycle %0d, after %0d retires",
             name, rec.subcore, (5 + slot) % NumBanks, Row, Lane, ksc_clock::cycle, rec.retired);
    write_inject(inject_rf((5 + slot) % NumBanks, Row, Lane, 4, 17, 1, 0, rec.subcore));
    wait_state(Part, PART_HALTED, 20000, waited);
    env.apb.read(part_reg(Part, PartState), data);
    if (data[6:4] != FAULT_ECC_DOUBLE || env.vif.fault_status[Part].fault !== FAULT_ECC_DOUBLE)
      env.sb.fail($sformatf("partition %0d halted with STATE.fault_class %0d and fault_status_o class %s, expected ecc_double",
                            Part, data[6:4], env.vif.fault_status[Part].fault.name()));
    else
      $display("[test] %s: partition %0d halted with ecc_double", name, Part);
    while (!rec.done) wait_cycles(1);
    if (!(rsb.final_status[watched] == DONE_FAULTED ||
          (rsb.final_status[watched] == DONE_TRAP && rsb.fault_retired.exists(watched))))
      env.sb.fail($sformatf("launch %0d completed %s, expected FAULTED", watched, rsb.final_status[watched].name()));

    // Expect exactly one fault retire, a store, and every other flushed instruction killed
    foreach (seen[i]) begin
      if (seen[i].r.cause == TRAP_NONE) continue;
      $display("[test] %s: cycle %0d seq %0d pc %08h [%s] retired %s", name, seen[i].at, seen[i].r.seq,
               seen[i].r.pc, disasm(env.code.get(seen[i].r.pc)), seen[i].r.cause.name());
      if (seen[i].r.cause == TRAP_FAULT) begin
        faulted++;
        if (seen[i].r.pc == store_pc) store_fault++;
        else env.sb.fail($sformatf("seq %0d [%s] retired TRAP_FAULT, but only the store reads R5", seen[i].r.seq,
                                   disasm(env.code.get(seen[i].r.pc))));
      end else if (seen[i].r.cause == TRAP_KILLED) begin
        killed++;
      end else begin
        env.sb.fail($sformatf("seq %0d [%s] retired %s, expected TRAP_KILLED", seen[i].r.seq,
                              disasm(env.code.get(seen[i].r.pc)), seen[i].r.cause.name()));
      end
    end
    if (store_fault != 1 || faulted != 1)
      env.sb.fail($sformatf("%0d retires of partition %0d with cause fault (%0d of them the store), expected the one store that read R5",
                            faulted, Part, store_fault));
    $display("FAULT_CAUSE_STORE slot=%0d bank_r3=%0d store_fault=%0d fault=%0d killed=%0d result=%s", slot, bank,
             store_fault, faulted, killed, store_fault == 1 && faulted == 1 ? "MET" : "MISSED");

    // Leave the partition DISABLED
    env.apb.write(part_reg(Part, PartFault), FaultClearAll);
    wait_state(Part, PART_DISABLED, 200, waited);
  endtask
endclass

// Build a test of this file by name, or return null
function automatic ksc_test reclaim_test(string name, ksc_env env);
  case (name)
    "reclaim_exact_ffma", "reclaim_exact_iadd", "reclaim_exact_fadd", "reclaim_exact_mix", "reclaim_exact_ldg": begin
      automatic ksc_reclaim_exact_test t = new(env, name);
      return t;
    end
    "reclaim_kill_exact": begin
      automatic ksc_reclaim_kill_test t = new(env, name);
      return t;
    end
    "fault_cause_store": begin
      automatic ksc_fault_cause_store_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
