// Memory path tests

typedef enum {
  MEM_KERNEL_MIXED,
  MEM_KERNEL_LOADS,
  MEM_KERNEL_LOSSY,
  MEM_KERNEL_PROBE,
  MEM_KERNEL_RATE
} mem_kernel_e;

class ksc_mem_path_test extends ksc_sched_test;
  localparam int FirstLoadReg = 12;
  localparam int LoadRegs = 16;
  localparam int KernelRegs = 32;
  localparam int RateRegs = 16;
  localparam int RateLoadRegs = 8;

  int     iterations = 6;
  int     launched_mem[mem_kernel_e];
  bit     probe_pc[word_t];
  longint mem_retired[NumParts];
  longint killed_mem[NumParts];

  function new(string name, ksc_env env);
    super.new(name, env);
    env.memory.latency_min = 1;
    env.memory.latency_max = 4;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
  endfunction

  // Sixteen one-line memory instructions per pass: loads into their own registers, and stores or more
  // loads between them
  function ksc_kernel one_line_kernel(string name, mem_kernel_e kind);
    ksc_kernel k = start_kernel(name);
    int top;
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    for (int n = 0; n < 16; n++)
      if (kind == MEM_KERNEL_MIXED && n % 2 == 1)
        void'(k.add(ksc_asm::stg(RegOut, 32'h800 + 128 * n, RegAcc)));
      else void'(k.add(ksc_asm::ldg(FirstLoadReg + n % LoadRegs, RegOut, 128 * n)));
    loop_end(k, top, iterations);

    // Fold the loaded registers into the results, unless a kill may cut the warp
    if (kind != MEM_KERNEL_LOSSY) begin
      for (int n = 0; n < LoadRegs; n++) void'(k.add(ksc_asm::iadd(RegAcc, RegAcc, FirstLoadReg + n)));
      store_results(k);
    end
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Load registers of the rate kernel, R4 to R7 and R12 to R15, so a warp fits in 16 registers
  function int rate_load_reg(int n);
    return n < 4 ? 4 + n : 8 + n;
  endfunction

  // Sixteen one-line loads and sixteen one-line stores per pass, then every load register stored
  function ksc_kernel rate_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int top;
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    for (int n = 0; n < 16; n++) begin
      void'(k.add(ksc_asm::ldg(rate_load_reg(n % RateLoadRegs), RegOut, 128 * n)));
      void'(k.add(ksc_asm::stg(RegOut, 32'h800 + 128 * n, RegAcc)));
    end
    loop_end(k, top, iterations);
    for (int n = 0; n < RateLoadRegs; n++)
      void'(k.add(ksc_asm::stg(RegOut, 32'h1000 + 128 * n, rate_load_reg(n))));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // One load at a time, each waited for, so the time from its request to its retire is its latency
  function ksc_kernel probe_kernel(string name, int load_reg);
    ksc_kernel k = start_kernel(name);
    int top;
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    probe_pc[k.here()] = 1;
    void'(k.add(ksc_asm::ldg(load_reg, RegOut, 32'h400)));
    void'(k.add(ksc_asm::iadd(RegAcc, RegAcc, load_reg)));
    loop_end(k, top, 64);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Load the probe into R15, which lies in bank 2 for the slots 3 mod 4 of partition 0 in the bank test
  task launch_mem(int part, mem_kernel_e kind, output ksc_launch_item item, input int load_reg = 15);
    string label = $sformatf("p%0d_%s_%0d", part, kind.name(), launched_mem[kind]++);
    if (kind == MEM_KERNEL_PROBE) launch_warp(probe_kernel(label, load_reg), part, 16, '1, item);
    else if (kind == MEM_KERNEL_RATE) launch_warp(rate_kernel(label), part, RateRegs, '1, item);
    else launch_warp(one_line_kernel(label, kind), part, KernelRegs, '1, item);
    if (kind == MEM_KERNEL_LOSSY) rsb.lossy[item.launch.launch_id] = 1;
  endtask

  // Keep `count` warps of one kind resident in a partition until stop_feed is set
  task keep_mem(int part, mem_kernel_e kind, int count);
    int ids[$];
    ksc_launch_item item;
    while (!stop_feed) begin
      for (int i = ids.size() - 1; i >= 0; i--)
        if (rsb.records.exists(ids[i]) && rsb.records[ids[i]].done) ids.delete(i);
      if (ids.size() < count) begin
        launch_mem(part, kind, item);
        ids.push_back(item.launch.launch_id);
      end else wait_cycles(8);
    end
  endtask

  function bit is_memory_op(word_t pc);
    inst_word_t word = env.code.get(pc);
    return word[63:58] inside {OP_LDG, OP_STG, OP_LDS, OP_STS};
  endfunction

  // Count completed and killed memory instructions per partition from the retire trace
  task count_memory();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++) begin
          retire_t r = env.vif.retire[sc][l];
          if (r.valid !== 1'b1) continue;
          if (l == RetireMem && r.cause == TRAP_NONE) mem_retired[r.part]++;
          if (r.cause == TRAP_KILLED && is_memory_op(r.pc)) killed_mem[r.part]++;
        end
    end
  endtask

  // Wait for every launch of a partition to complete, and fail after `limit` cycles
  task wait_part_done(int part, int limit, string what);
    longint start = ksc_clock::cycle;
    while (rsb.done_by_part[part] < rsb.launched_by_part[part] && ksc_clock::cycle - start < limit)
      wait_cycles(8);
    if (rsb.done_by_part[part] < rsb.launched_by_part[part])
      env.sb.fail($sformatf("%s: %0d of %0d launches of partition %0d complete after %0d cycles", what,
                            rsb.done_by_part[part], rsb.launched_by_part[part], part, limit));
  endtask

  virtual task run();
    fork
      count_memory();
    join_none
    super.run();
  endtask
endclass

// Memory instructions per cycle with one-line loads and stores, one partition alone and then four
class ksc_mem_issue_rate_test extends ksc_mem_path_test;
  localparam int Span = 4096;
  localparam int Quarter = Span / 4;
  localparam real TargetAll = 0.45;
  localparam real TargetAlone = 0.25;
  localparam int Resident = 8 * TbSubCores;
  localparam int LaunchQueue = 2;
  real rate_all;
  real rate_alone;

  // Launch per partition, so a partition whose slots are all taken holds back no other partition
  function new(ksc_env env);
    super.new("mem_issue_rate", env);
    iterations = 8;
    env.launcher.spread = 1;
  endfunction

  // Start with partition 0 alone, the others DISABLED so they reserve no collector unit, and the whole
  // window as its budget
  virtual task configure();
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartBudget), 0);
    env.apb.write(part_reg(0, PartBudget), WindowSlots);
    env.enable(0);
  endtask

  // Count memory instructions that complete over the span, per partition and quarter of the span
  task measure_rate(bit [NumParts-1:0] parts, output real rate);
    longint start[NumParts];
    longint total = 0;
    for (int q = 0; q < 4; q++) begin
      string line = "";
      start = mem_retired;
      wait_cycles(Quarter);
      for (int p = 0; p < NumParts; p++) begin
        if (!parts[p]) continue;
        total += mem_retired[p] - start[p];
        line = {line, $sformatf(" p%0d=%0d", p, mem_retired[p] - start[p])};
        if (mem_retired[p] == start[p])
          env.sb.fail($sformatf("partition %0d completed no memory instruction in cycles %0d to %0d of the span",
                                p, q * Quarter, (q + 1) * Quarter));
      end
      $display("[test] %s: memory instructions in quarter %0d:%s", name, q, line);
    end
    rate = real'(total) / Span;
  endtask

  virtual task stimulus();
    fork
      keep_mem(0, MEM_KERNEL_RATE, Resident + LaunchQueue);
    join_none
    wait_cycles(2048);
    measure_rate(4'b0001, rate_alone);
    $display("[test] %s: partition 0 alone, %0.3f memory instructions per cycle over %0d cycles", name,
             rate_alone, Span);

    // Give every partition a budget of 256 and run all four
    stop_feed = 1;
    wait_part_done(0, 40000, "partition 0 alone");
    env.apb.write(part_reg(0, PartBudget), 256);
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartBudget), 256);
    for (int p = 1; p < NumParts; p++) env.enable(p);
    stop_feed = 0;
    for (int p = 0; p < NumParts; p++) begin
      automatic int part = p;
      fork
        keep_mem(part, MEM_KERNEL_RATE, Resident + LaunchQueue);
      join_none
    end
    wait_cycles(2048);
    measure_rate(4'b1111, rate_all);
    stop_feed = 1;
    $display("MEM_RATE instructions four=%0.3f target=%0.2f alone=%0.3f target=%0.2f cycles=%0d result=%s", rate_all,
             TargetAll, rate_alone, TargetAlone, Span,
             rate_all >= TargetAll && rate_alone >= TargetAlone ? "MET" : "MISSED");
    if (rate_all < TargetAll)
      env.sb.fail($sformatf("four partitions: %0.3f memory instructions per cycle, target %0.2f", rate_all,
                            TargetAll));
    if (rate_alone < TargetAlone)
      env.sb.fail($sformatf("partition 0 alone: %0.3f memory instructions per cycle, target %0.2f", rate_alone,
                            TargetAlone));
  endtask
endclass

// Back-to-back loads of several warps while the memory takes one request every few cycles
class ksc_mem_credit_b2b_test extends ksc_mem_path_test;
  int periods_run;

  function new(ksc_env env);
    super.new("mem_credit_b2b", env);
    iterations = 4;
  endfunction

  virtual task configure();
    env.enable(0);
    env.enable(1);
  endtask

  virtual task stimulus();
    fork
      keep_mem(0, MEM_KERNEL_LOADS, per_core(8));
      keep_mem(1, MEM_KERNEL_MIXED, per_core(2));
    join_none
    wait_cycles(500);

    // Free one place at a time, with the request port open once every 2 to 9 cycles, so the place
    // comes back at every position against the issue of the next load
    for (int round = 0; round < 2; round++)
      for (int period = 2; period <= 9; period++) begin
        longint earlier = mem_retired[0];
        env.memory.ready_period = period;
        wait_cycles(600 + $urandom_range(0, period - 1));
        periods_run++;
        $display("[test] %s: request port open every %0d cycles, %0d loads of partition 0 completed", name,
                 period, mem_retired[0] - earlier);
      end
    env.memory.ready_period = 0;
    stop_feed = 1;
    $display("[test] %s: %0d port periods, %0d memory instructions of partition 0 and %0d of partition 1 completed",
             name, periods_run, mem_retired[0], mem_retired[1]);
    if (mem_retired[0] == 0) env.sb.fail("partition 0 completed no load");
  endtask
endclass

// Kill and halt a partition with memory instructions queued, then run loads on it again
class ksc_kill_queued_test extends ksc_mem_path_test;
  localparam int Rounds = 4;
  localparam int Victim = 1;

  function new(ksc_env env);
    super.new("kill_queued", env);
    iterations = 20;
    expect_faults(Victim);
  endfunction

  virtual task configure();
    env.apb.write(part_reg(Victim, PartCtrl), CtrlIrqEnable);
    for (int p = 0; p < 3; p++) env.enable(p);
    watch_part[0] = 1;
    watch_part[2] = 1;
  endtask

  task stop_partition(int round);
    ksc_launch_item item;
    done_status_e   ended[$] = '{DONE_KILLED, DONE_FAULTED};
    longint         killed_before = killed_mem[Victim];
    int             started = rsb.started_in(Victim);
    int             waited;
    int             latency;
    bit             halt = round % 2 == 1;

    // Fill the victim's queue and collector units behind a closed request port, with as many warps as
    // its region holds in every sub-core
    for (int n = 0; n < per_core(4); n++) launch_mem(Victim, MEM_KERNEL_LOSSY, item);
    while (rsb.started_in(Victim) < started + per_core(4)) wait_cycles(4);
    env.memory.stall_percent = 100;
    wait_cycles(150 + 7 * round);
    $display("[test] %s: round %0d, %s partition %0d with its requests held, %0d memory requests pending",
             name, round, halt ? "halt" : "kill", Victim, env.memory.pending.size());
    if (halt) begin
      timed_fault_write(RegInjectRf, inject_rf(round % NumBanks, 40 + round, round, 3, 17, 1, 1), Victim,
                        FAULT_ECC_DOUBLE, latency);
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("injection shown after %0d cycles, limit %0d", latency, FaultLimit));
    end else begin
      env.apb.write(part_reg(Victim, PartCmd), CmdKill);
    end
    wait_cycles(40);
    env.memory.stall_percent = 0;
    if (halt) begin
      wait_state(Victim, PART_HALTED, 5000, waited);
      env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    end
    wait_state(Victim, PART_DISABLED, 5000, waited);
    wait_part_done(Victim, 2000, "stop");
    check_completions(Victim, ended, halt ? "halt" : "kill");
    $display("[test] %s: round %0d, %0d memory instructions of partition %0d retired KILLED", name, round,
             killed_mem[Victim] - killed_before, Victim);
    // Each sub-core has its own queue places for the partition, and one instruction is sent
    if (killed_mem[Victim] - killed_before < TbSubCores * MemCredits + 1)
      env.sb.fail($sformatf("round %0d: only %0d memory instructions retired KILLED, expected at least %0d queued or sent",
                            round, killed_mem[Victim] - killed_before, TbSubCores * MemCredits + 1));
  endtask

  // Run loads to completion on the partition after its enable
  task run_again(int round);
    ksc_launch_item items[$];
    ksc_launch_item item;
    env.enable(Victim);
    for (int n = 0; n < 8; n++) begin
      launch_mem(Victim, MEM_KERNEL_LOADS, item);
      items.push_back(item);
    end
    wait_part_done(Victim, 30000, $sformatf("round %0d after the enable", round));
    foreach (items[i]) check_status(items[i], DONE_OK);
  endtask

  virtual task stimulus();
    fork
      keep_mem(0, MEM_KERNEL_MIXED, per_core(3));
      keep_resident(0, '{KERNEL_COMPUTE}, per_core(2));
      keep_mem(2, MEM_KERNEL_LOADS, per_core(4));
    join_none
    wait_cycles(300);
    for (int round = 0; round < Rounds; round++) begin
      stop_partition(round);
      run_again(round);
    end
    stop_feed = 1;
    $display("[test] %s: %0d memory instructions retired KILLED in %0d rounds, partitions 0 and 2 completed %0d and %0d",
             name, killed_mem[Victim], Rounds, mem_retired[0], mem_retired[2]);
  endtask
endclass

// Partition 0 with slack reclaim against memory and one-bank floods that stay within their budgets
class ksc_isolation_reclaim_mem_test extends ksc_sched_test;
  int busy_seen[$];
  int none[$];

  function new(ksc_env env);
    super.new("isolation_reclaim_mem", env);

    // Allow the stream warps of partition 3 to finish: about 8,200 lines at 16 tags and 400 cycles
    // take some 212,000 cycles after the measured windows
    env.watchdog_cycles = 400_000;
    rsb.expect_no_reclaim = 0;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.monitor.done_stall_percent = 0;
  endfunction

  virtual task configure();
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    env.apb.write(part_reg(0, PartCtrl), 3 | CtrlSlack);
    for (int p = 0; p < NumParts; p++) env.enable(p);
    watch_part[0] = 1;
  endtask

  virtual task stimulus();
    fork
      keep_resident(0, '{KERNEL_CONTROL, KERNEL_COMPUTE}, per_core(4));
      keep_resident(1, '{KERNEL_FLOOD, KERNEL_CONFLICT}, per_core(4));
      keep_resident(2, '{KERNEL_FLOOD, KERNEL_CONFLICT}, per_core(4));
      keep_resident(3, '{KERNEL_CONFLICT}, per_core(4));

      // Keep the streams at four in all, since they share one memory, its tags and the watchdog time
      keep_resident(3, '{KERNEL_STREAM}, 4);
    join_none
    wait_cycles(3072);
    measure(8, 4'b1111, 1, "loaded", busy_seen);
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++) begin
      for (int p = 1; p < NumParts; p++) env.window.show(p, busy_seen[0], busy_seen[$], sc);
      void'(env.window.isolation_figure(0, none, busy_seen, "reclaim_mem", env.sb, 1, 250, 0.0, sc));
    end
  endtask
endclass

// Partition 0 beside partitions that keep bank 0 busy while partition 2's loads return to it
class ksc_isolation_bank_load_test extends ksc_mem_path_test;
  int     solo_seen[$];
  int     busy_seen[$];
  bit     loaded;
  longint request_at = -1;
  longint latency_sum[2];
  int     latency_count[2];
  int     latency_worst[2];

  function new(ksc_env env);
    super.new("isolation_bank_load", env);
    env.memory.latency_min = 20;
    env.memory.latency_max = 20;
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots];
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    env.apb.write(part_reg(0, PartCtrl), 3);

    // Give partition p the slots with slot mod 4 equal to p - 1, so partitions 1 to 3 aim at bank 0
    for (int s = 0; s < NumSlots; s++) owner[s] = 2'((s + 1) % 4);
    env.set_slot_owners(owner);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  function bit probe_retired();
    for (int sc = 0; sc < TbSubCores; sc++)
      if (env.vif.retire[sc][RetireMem].valid === 1'b1 && env.vif.retire[sc][RetireMem].part == 0 &&
          probe_pc.exists(env.vif.retire[sc][RetireMem].pc))
        return 1;
    return 0;
  endfunction

  // Time partition 0's probe loads from the request to the retire
  task time_probe();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1 && env.vif.mem_req.part == 0 &&
          !env.vif.mem_req.write)
        request_at = ksc_clock::cycle;
      if (probe_retired() && request_at >= 0) begin
        int latency = int'(ksc_clock::cycle - request_at);
        latency_sum[loaded] += latency;
        latency_count[loaded]++;
        if (latency > latency_worst[loaded]) latency_worst[loaded] = latency;
        request_at = -1;
      end
    end
  endtask

  virtual task stimulus();
    real mean[2];

    fork
      time_probe();
      keep_mem(0, MEM_KERNEL_PROBE, 1);
      keep_resident(0, '{KERNEL_COMPUTE}, per_core(6));
    join_none
    wait_cycles(2048);
    measure(4, 4'b0001, 0, "solo", solo_seen);

    loaded = 1;
    for (int p = 1; p < NumParts; p++) env.enable(p);
    fork
      keep_fed(1, SHAPE_BANK0_INT, 16, 240, per_core(6), SHAPE_BANK0_INT, 240, SHAPE_BANK0_INT, 0);
      keep_fed(2, SHAPE_BANK0_LOAD, 16, 240, per_core(6), SHAPE_BANK0_LOAD, 240, SHAPE_BANK0_LOAD, 0);
      keep_fed(3, SHAPE_BANK0_INT, 16, 240, per_core(6), SHAPE_BANK0_INT, 240, SHAPE_BANK0_INT, 0);
    join_none
    wait_cycles(2048);
    measure(8, 4'b0001, 0, "loaded", busy_seen);
    stop_feed = 1;
    for (int i = 0; i < 2; i++) mean[i] = latency_count[i] > 0 ? real'(latency_sum[i]) / latency_count[i] : 0.0;
    $display("ISOLATION load_latency solo=%0.1f worst=%0d loads=%0d loaded=%0.1f worst=%0d loads=%0d ratio=%0.3f memory=%0d",
             mean[0], latency_worst[0], latency_count[0], mean[1], latency_worst[1], latency_count[1],
             mean[0] > 0 ? mean[1] / mean[0] : 0.0, env.memory.latency_min);
    if (latency_count[0] == 0 || latency_count[1] == 0)
      env.sb.fail("the probe's load latency was not measured in both phases");
  endtask

  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++)
      void'(env.window.isolation_figure(0, solo_seen, busy_seen, "bank_load", env.sb, 1, 250, 0.98, sc));
  endtask
endclass

// Build a memory path test by name, or return null
function automatic ksc_test mem_test(string name, ksc_env env);
  case (name)
    "mem_issue_rate": begin
      automatic ksc_mem_issue_rate_test t = new(env);
      return t;
    end
    "mem_credit_b2b": begin
      automatic ksc_mem_credit_b2b_test t = new(env);
      return t;
    end
    "kill_queued": begin
      automatic ksc_kill_queued_test t = new(env);
      return t;
    end
    "isolation_reclaim_mem": begin
      automatic ksc_isolation_reclaim_mem_test t = new(env);
      return t;
    end
    "isolation_bank_load": begin
      automatic ksc_isolation_bank_load_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
