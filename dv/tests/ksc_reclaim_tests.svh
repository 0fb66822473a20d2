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
    end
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
    "fault_cause_store": begin
      automatic ksc_fault_cause_store_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
