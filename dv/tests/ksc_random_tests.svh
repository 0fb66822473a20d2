// Deep random tests

// Scoreboard that takes kills, halts and drains only inside their windows
class ksc_random_scoreboard extends ksc_review_scoreboard;
  longint      window_start[NumParts] = '{default: -1};
  bit          window_kill[NumParts];
  bit          maybe_reject[int];
  int unsigned drain_rejects;
  int unsigned killed_done;
  int unsigned faulted_done;
  int unsigned rejected_done;
  int unsigned bar_retires;
  int unsigned reclaimed_retires;
  int unsigned killed_memory[NumParts];
  int unsigned busy_bank_loads;

  // Last cycle and partition of an INT or FMA write to each bank of each sub-core, from the retire trace
  longint      bank_written[TbSubCores][NumBanks] = '{default: '{default: -10}};
  int          bank_writer[TbSubCores][NumBanks];

  function new(ksc_code_image code, ksc_memory model_mem);
    super.new(code, model_mem);
  endfunction

  // Open a kill or halt window, from which every unfinished warp of the partition may die
  function void open_window(int part, bit kill);
    window_start[part] = ksc_clock::cycle;
    window_kill[part] = kill;
    foreach (records[id])
      if (records[id].item.launch.part == part && !records[id].done) lossy[id] = 1;
  endfunction

  function void close_window(int part);
    window_start[part] = -1;
  endfunction

  // Let every unfinished launch of a draining partition end REJECTED
  function void allow_rejects(int part);
    foreach (records[id])
      if (records[id].item.launch.part == part && !records[id].done) maybe_reject[id] = 1;
  endfunction

  virtual function void handle(ksc_event ev);
    inst_word_t word;
    if (ev.kind == EVENT_DONE && records.exists(ev.done.launch_id)) begin
      int id = ev.done.launch_id;
      ksc_warp_record rec = records[id];
      if (ev.done.status == DONE_REJECTED) rejected_done++;
      if (ev.done.status == DONE_REJECTED && maybe_reject.exists(id) && !rec.item.expect_reject &&
          !rec.done && rec.model == null && ev.done.part == rec.item.launch.part) begin
        rec.done = 1;
        completed++;
        status_count[ev.done.status]++;
        done_by_part[ev.done.part]++;
        final_status[id] = ev.done.status;
        drain_rejects++;
        return;
      end
      if (ev.done.status inside {DONE_KILLED, DONE_FAULTED}) begin
        int part = rec.item.launch.part;
        if (ev.done.status == DONE_KILLED) killed_done++;
        else faulted_done++;
        if (window_start[part] < 0)
          fail($sformatf("launch %0d completed %s outside a kill or halt of partition %0d", id,
                         ev.done.status.name(), part));
        else if (window_kill[part] && ev.done.status == DONE_FAULTED)
          fail($sformatf("launch %0d completed FAULTED in a kill of partition %0d", id, part));
      end
    end
    if (ev.kind == EVENT_RETIRE) begin
      if (ev.retire.cause inside {TRAP_KILLED, TRAP_FAULT} && window_start[ev.retire.part] < 0)
        fail($sformatf("launch %0d seq %0d retired %s outside a kill or halt of partition %0d",
                       ev.retire.launch_id, ev.retire.seq, ev.retire.cause.name(), ev.retire.part));
      if (ev.retire.reclaimed) reclaimed_retires++;
      word = code.get(ev.retire.pc);
      if (ev.retire.cause == TRAP_NONE && ev.lane == RetireCtrl && word[63:58] == OP_BAR)
        bar_retires++;
      if (ev.retire.cause == TRAP_KILLED && word[63:58] inside {OP_LDG, OP_STG, OP_LDS, OP_STS})
        killed_memory[ev.retire.part]++;
      note_bank(ev);
    end
    super.handle(ev);
  endfunction

  // Count loads whose bank took a write of another partition in the same or the cycle before
  function void note_bank(ksc_event ev);
    ksc_inst inst = new(code.get(ev.retire.pc));
    int      bank;
    if (ev.retire.cause != TRAP_NONE || !inst.writes_reg()) return;
    bank = (int'(inst.rd) + int'(ev.retire.slot)) % NumBanks;
    if (ev.lane == RetireMem && ev.cycle - bank_written[ev.subcore][bank] <= 1 &&
        bank_writer[ev.subcore][bank] != ev.retire.part)
      busy_bank_loads++;
    if (ev.lane inside {RetireInt, RetireFma}) begin
      bank_written[ev.subcore][bank] = ev.cycle;
      bank_writer[ev.subcore][bank] = ev.retire.part;
    end
  endfunction

  virtual function void abandon_all();
    super.abandon_all();
    lossy.delete();
    lossy_seq.delete();
    fault_retired.delete();
    maybe_reject.delete();
    final_status.delete();
    window_start = '{default: -1};
  endfunction

  // Leave out of the memory compare the slices of warps whose stores a kill may have cut
  function int unsigned skip_dead_slices();
    int unsigned count = 0;
    foreach (final_status[id])
      if (final_status[id] inside {DONE_KILLED, DONE_FAULTED} && records.exists(id)) begin
        word_t base = records[id].item.launch.arg + (word_t'(id) << ksc_kernel_gen::RegionShift);
        skip_slice[base[31:16]] = 1;
        count++;
      end
    return count;
  endfunction
endclass

typedef enum {
  EV_KILL,
  EV_DRAIN,
  EV_SINGLE,
  EV_DOUBLE,
  EV_MASK,
  EV_PAIR,
  EV_RESET
} random_event_e;

// Four partitions under continuous launches, with kills, drains, injections and a core reset
class ksc_deep_random_test extends ksc_review_test;
  localparam int FullRetires = 100000;

  ksc_random_scoreboard xsb;
  ksc_deep_kernel_gen   dgen;
  longint               retire_target = 100_000;
  int unsigned          resident_min = 24;
  bit                   events_on = 1;
  bit                   reset_on;
  int unsigned          extra_events = 4;
  int unsigned          body_min = 120;
  int unsigned          body_max = 320;
  int                   level_all = -1;
  bit                   slack_all;
  bit                   slack[NumParts];

  // Partition set-up, drawn once per seed
  int unsigned          region_size[NumParts];
  int unsigned          region_base[NumParts];
  int unsigned          quota[NumParts];
  int unsigned          cu_min[NumParts];
  int unsigned          level[NumParts];
  int unsigned          budget[NumParts];
  int unsigned          scrub_interval;

  // Feeding state
  bit                   stop;
  bit                   feeding = 1;
  int                   allowance = -1;
  int unsigned          events_left;
  bit                   feed_paused[NumParts];
  bit                   fault_allowed[NumParts];
  int                   live_ids[NumParts][$];
  int                   cta_ids[NumParts][NumCtas][$];
  int                   group_next;
  int unsigned          kernels_made;
  int unsigned          wide_percent;
  int unsigned          mem_weight_max = 40;
  int unsigned          mem_wide_percent = 20;
  int unsigned          rejects_sent;
  bit                   rejects_due[NumParts];
  bit                   event_busy;
  bit                   draining[NumParts];
  int unsigned          drains_running;
  bit                   calm;
  string                missed[$];
  bit                   used_word[int];

  // Totals
  int unsigned          kills;
  int unsigned          drains;
  int unsigned          single_injections;
  int unsigned          double_injections;
  int unsigned          mask_injections;
  int unsigned          resets;
  int unsigned          pairs;
  int unsigned          stops_with_memory;
  int unsigned          worst_fault_latency;
  longint               phases;

  function new(ksc_env env, string name);
    super.new(name, env);
    xsb = new(env.code, env.model_mem);
    xsb.verbose = env.sb.verbose;
    xsb.trace = env.window;
    rsb = xsb;
    env.sb = xsb;
    dgen = new();
    void'($value$plusargs("RETIRES=%d", retire_target));
    void'($value$plusargs("RESIDENT_MIN=%d", resident_min));
    void'($value$plusargs("EVENTS=%d", events_on));
    void'($value$plusargs("CORE_RESET=%d", reset_on));
    void'($value$plusargs("EXTRA_EVENTS=%d", extra_events));
    void'($value$plusargs("BODY_MIN=%d", body_min));
    void'($value$plusargs("BODY_MAX=%d", body_max));
    void'($value$plusargs("LEVEL=%d", level_all));
    void'($value$plusargs("SLACK=%d", slack_all));
    xsb.expect_no_reclaim = 0;
    env.watchdog_cycles = 20 * retire_target + 200_000;
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));
    env.launcher.spread = 1;
    env.launcher.gap_max = 2;
    env.memory.keep_over_reset = reset_on;
    env.icache.keep_over_reset = reset_on;
    for (int p = 0; p < NumParts; p++) env.monitor.fault_reported[p] = 1;
  endfunction

  function longint retires();
    return xsb.checked_retires;
  endfunction

  // Draw regions, quotas, minimums and levels
  function void draw_setup();
    int scrubs[$] = '{0, 16, 64, 256, 256};
    int total;
    int spare = 48;
    do begin
      total = 0;
      for (int p = 0; p < NumParts; p++) begin
        region_size[p] = $urandom_range(12, 20);
        total += region_size[p];
      end
    end while (total > NumBlocks);
    total = 0;
    for (int p = 0; p < NumParts; p++) begin
      region_base[p] = total;
      total += region_size[p];
    end
    quota = '{4, 4, 4, 4};
    while (spare > 0) begin
      quota[$urandom_range(0, NumParts - 1)] += 4;
      spare -= 4;
    end
    for (int p = 0; p < NumParts; p++) begin
      cu_min[p] = $urandom_range(0, 2);
      level[p] = $urandom_range(0, 3);
    end

    // Override the drawn levels after the draw, so the rest of the seed stays the same
    if (level_all >= 0) level = '{default: level_all};
    do begin
      total = 0;
      for (int p = 0; p < NumParts; p++) begin
        budget[p] = $urandom_range(192, 320);
        total += budget[p];
      end
    end while (total > WindowCycles);
    scrub_interval = scrubs[$urandom_range(0, scrubs.size() - 1)];

    // Turn slack reclaim on in two partitions, drawn last so the rest of the seed stays the same
    slack = '{default: slack_all};
    for (int n = 0; n < 2; n++) slack[$urandom_range(0, NumParts - 1)] = 1;
    $display("[test] %s: regions %0d/%0d/%0d/%0d blocks, quotas %0d/%0d/%0d/%0d, CU_MIN %0d/%0d/%0d/%0d, levels %0d/%0d/%0d/%0d, budgets %0d/%0d/%0d/%0d, scrub interval %0d, slack reclaim %0d/%0d/%0d/%0d",
             name, region_size[0], region_size[1], region_size[2], region_size[3], quota[0],
             quota[1], quota[2], quota[3], cu_min[0], cu_min[1], cu_min[2], cu_min[3], level[0],
             level[1], level[2], level[3], budget[0], budget[1], budget[2], budget[3],
             scrub_interval, slack[0], slack[1], slack[2], slack[3]);
  endfunction

  // Write the set-up of every partition while all are DISABLED, then enable them
  task apply_setup();
    // Lower every region, quota and minimum first, so no sum passes its limit on the way
    for (int p = 0; p < NumParts; p++) begin
      env.apb.write(part_reg(p, PartRegion), 32'h0);
      env.apb.write(part_reg(p, PartTagQuota), 4);
      env.apb.write(part_reg(p, PartCuMin), 0);
      env.apb.write(part_reg(p, PartBudget), 0);
    end
    env.apb.write(RegScrubInterval, scrub_interval);
    for (int p = 0; p < NumParts; p++) begin
      env.set_region(p, region_base[p], region_base[p] + region_size[p]);
      env.apb.write(part_reg(p, PartTagQuota), quota[p]);
      env.apb.write(part_reg(p, PartCuMin), cu_min[p]);
      env.apb.write(part_reg(p, PartBudget), budget[p]);
      env.apb.write(part_reg(p, PartCtrl), word_t'(level[p]) | (p > 0 ? CtrlIrqEnable : 0) |
                                           (slack[p] ? CtrlSlack : 0));
    end
    for (int p = 0; p < NumParts; p++) env.enable(p);
  endtask

  virtual task configure();
    draw_setup();
    apply_setup();
  endtask

  // Fail on any fault shown by a partition outside an injection of its own
  task watch_random_faults();
    bit shown[NumParts];
    part_state_e last[NumParts] = '{default: PART_DISABLED};
    forever begin
      @(posedge env.vif.clk);
      if (!env.vif.rst_n) continue;
      for (int p = 0; p < NumParts; p++) begin
        bit now = env.vif.irq[p] !== 1'b0 || env.vif.fault_status[p].fault !== FAULT_NONE ||
                  env.vif.fault_status[p].halted !== 1'b0;
        if (env.vif.fault_status[p].state !== last[p]) begin
          $display("[test] %s: partition %0d %s to %s at cycle %0d", name, p, last[p].name(),
                   env.vif.fault_status[p].state.name(), ksc_clock::cycle);
          last[p] = env.vif.fault_status[p].state;
        end
        if (now && !fault_allowed[p] && !shown[p])
          env.sb.fail($sformatf("partition %0d shows a fault at cycle %0d: state %0d class %0d irq %b",
                                p, ksc_clock::cycle, env.vif.fault_status[p].state,
                                env.vif.fault_status[p].fault, env.vif.irq[p]));
        shown[p] = now && !fault_allowed[p];
      end
    end
  endtask

  // Change latencies, stalls and the launch mix every few thousand cycles
  task weather();
    int turn = 0;
    int lat_min[$] = '{1, 1, 1, 1, 100, 300, 380};
    int lat_max[$] = '{1, 8, 40, 400, 200, 400, 400};
    int stalls[$] = '{0, 0, 5, 10, 30, 60};
    int gaps[$] = '{0, 0, 10, 30, 60};
    int ic_max[$] = '{2, 12, 60, 200};
    int done_stalls[$] = '{0, 10, 30, 70};
    bit flood = 1;
    while (!stop && !calm) begin
      int pick = $urandom_range(0, lat_min.size() - 1);
      phases++;

      // Start with a flood phase, so every partition meets its quota early
      if (flood) begin
        env.memory.latency_min = 380;
        env.memory.latency_max = 400;
        env.memory.stall_percent = 0;
        env.memory.rsp_stall_percent = 0;
        mem_weight_max = 40;
        mem_wide_percent = 30;
        wide_percent = 0;
      end else begin
        mem_wide_percent = $urandom_range(5, 20);
        env.memory.latency_min = lat_min[pick];
        env.memory.latency_max = lat_max[pick];
        env.memory.stall_percent = stalls[$urandom_range(0, stalls.size() - 1)];
        env.memory.rsp_stall_percent = gaps[$urandom_range(0, gaps.size() - 1)];
        mem_weight_max = $urandom_range(15, 30);
        wide_percent = $urandom_range(0, 2) == 0 ? 35 : 0;
        if ($urandom_range(0, 3) == 0) env.memory.hold_cycles = $urandom_range(20, 300);
      end
      env.icache.latency_max = ic_max[$urandom_range(0, ic_max.size() - 1)];
      env.icache.stall_percent = stalls[$urandom_range(0, stalls.size() - 1)];
      env.icache.rsp_stall_percent = gaps[$urandom_range(0, gaps.size() - 1)];
      if ($urandom_range(0, 3) == 0) env.icache.hold_cycles = $urandom_range(10, 100);
      env.monitor.done_stall_percent = done_stalls[$urandom_range(0, done_stalls.size() - 1)];

      // Hold every memory response now and then in a flood, so the tags pile up in every partition
      if (flood) begin
        for (int n = 0; n < 4 && !calm; n++) begin
          wait_cycles(500);
          if (calm) break;
          env.memory.rsp_stall_percent = 100;
          wait_cycles(500);
          if (!calm) env.memory.rsp_stall_percent = 0;
        end
      end
      if (calm) break;
      if ($urandom_range(0, 1) == 0) env.monitor.hold_on_offer = $urandom_range(101, 300);
      env.launcher.gap_max = $urandom_range(0, 1) ? 0 : 6;
      wait_cycles(flood ? 1000 : $urandom_range(1500, 5000));
      turn++;
      flood = turn % 6 == 0;
    end
  endtask

  // Answer every port at once after the last launch, so the warps left finish in a few thousand
  // cycles instead of crawling through slow phases for tens of thousands
  function void calm_ports();
    calm = 1;
    env.memory.latency_min = 1;
    env.memory.latency_max = 1;
    env.memory.stall_percent = 0;
    env.memory.rsp_stall_percent = 0;
    env.memory.hold_cycles = 0;
    env.icache.latency_max = 2;
    env.icache.stall_percent = 0;
    env.icache.rsp_stall_percent = 0;
    env.icache.hold_cycles = 0;
    env.monitor.done_stall_percent = 0;
    env.monitor.hold_on_offer = 0;
  endfunction

  function bit is_live(int id);
    return rsb.records.exists(id) && !rsb.records[id].done;
  endfunction

  function int unsigned live_count(int part);
    for (int i = live_ids[part].size() - 1; i >= 0; i--)
      if (!is_live(live_ids[part][i])) live_ids[part].delete(i);
    return live_ids[part].size();
  endfunction

  // Give a CTA index whose earlier warps in the partition have all completed, or -1
  function int free_cta(int part);
    int free[$];
    for (int c = 0; c < NumCtas; c++) begin
      bit busy = 0;
      foreach (cta_ids[part][c][i]) if (is_live(cta_ids[part][c][i])) busy = 1;
      if (!busy) free.push_back(c);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(0, free.size() - 1)];
  endfunction

  // Queue one CTA of 1 to 8 warps that share a kernel, or a launch that must be rejected
  task feed_cta(int part);
    int slots = 8;
    int regs;
    int blocks;
    int warps;
    int cta;
    ksc_kernel kernel;
    mask_t mask;
    int steps[$] = '{1, 2, 4, 8, 16, 33};

    if (rejects_due[part] || $urandom_range(0, 99) < 3) begin
      ksc_launch_item item = env.make_launch(null, part, 8);
      case (rejects_sent % 4)
        0: item.launch.reg_count = 0;
        1: item.launch.reg_count = 65 + $urandom_range(0, 62);
        2: item.launch.mask = '0;
        default: item.launch.cta_warps = 0;
      endcase
      rejects_sent++;
      rejects_due[part] = 0;
      env.launch(item);
      live_ids[part].push_back(item.launch.launch_id);
      return;
    end

    cta = free_cta(part);
    if (cta < 0) return;
    regs = $urandom_range(0, 99) < wide_percent ? $urandom_range(17, 64) : $urandom_range(12, 16);
    if (regs > 8 * region_size[part]) regs = 8 * region_size[part];
    blocks = (regs + BlockRegs - 1) / BlockRegs;
    warps = $urandom_range(1, slots);
    while (warps > 1 && warps * blocks > region_size[part]) warps--;

    // Shape the kernel
    dgen.body_length = $urandom_range(body_min, body_max);
    dgen.weight_int = $urandom_range(20, 45);
    dgen.weight_fp = $urandom_range(15, 35);
    dgen.weight_mem = $urandom_range(10, mem_weight_max);
    dgen.weight_const = 8;
    dgen.guard_percent = $urandom_range(5, 25);
    dgen.wide_percent = mem_wide_percent;
    dgen.spread_step = steps[$urandom_range(0, steps.size() - 1)];
    dgen.barriers = warps > 1 || $urandom_range(0, 3) == 0;
    kernel = dgen.generate_deep($sformatf("deep_%0d", kernels_made),
                                32'h0001_0000 * (kernels_made + 1), regs);
    kernels_made++;
    if ($test$plusargs("LIST_KERNELS")) $display("[test] kernel %s:\n%s", kernel.name, kernel.listing());
    mask = $urandom_range(0, 99) < 80 ? '1 : mask_t'($urandom());
    if (mask == '0) mask = 32'h8000_0000;
    cta_ids[part][cta].delete();
    for (int w = 0; w < warps; w++) begin
      ksc_launch_item item = env.make_launch(kernel, part, regs, mask);
      item.launch.cta = cta;
      item.launch.cta_warps = warps;
      item.group = group_next;
      env.launch(item);
      live_ids[part].push_back(item.launch.launch_id);
      cta_ids[part][cta].push_back(item.launch.launch_id);
    end
    group_next++;
  endtask

  // Keep a partition's slots and queue full until the retire target is reached
  task feed(int part);
    rejects_due[part] = 1;
    while (!stop) begin
      if (feeding && allowance != 0 && !feed_paused[part] && live_count(part) < 12) begin
        if (allowance > 0) allowance--;
        feed_cta(part);
      end
      else wait_cycles(8);
    end
  endtask

  // Take back a partition's queued launches and forget their records
  task withdraw(int part, bit keep_started);
    ksc_launch_item removed[$];
    env.launcher.paused[part] = 1;
    wait_cycles(2);
    env.launcher.withdraw(part, keep_started, removed);
    foreach (removed[i]) begin
      int id = removed[i].launch.launch_id;
      env.sb.cta_withdraw(part, removed[i].launch.cta);
      rsb.records.delete(id);
      xsb.maybe_reject.delete(id);
      rsb.lossy.delete(id);
      env.sb.expected--;
    end
    if (removed.size() > 0)
      $display("[test] %s: took back %0d queued launches of partition %0d", name, removed.size(), part);
  endtask

  // Check every launch of a partition that the core accepted has completed
  task wait_part_complete(int part, string what);
    longint start = ksc_clock::cycle;
    bit open;
    do begin
      open = 0;
      foreach (rsb.records[id])
        if (rsb.records[id].item.launch.part == part && rsb.records[id].item.accepted &&
            !rsb.records[id].done)
          open = 1;
      if (open) wait_cycles(4);
    end while (open && ksc_clock::cycle - start < 2000);
    if (open) env.sb.fail($sformatf("%s: partition %0d still has accepted launches without completion",
                                    what, part));
  endtask

  task resume(int part);
    env.enable(part);
    env.launcher.paused[part] = 0;
    feed_paused[part] = 0;
  endtask

  task kill_event(int part);
    int          waited;
    int unsigned killed_before = xsb.killed_memory[part];
    feed_paused[part] = 1;
    withdraw(part, 0);
    xsb.open_window(part, 1);

    // Close the request port for a while in half the kills, and in every kill until one has met
    // memory instructions, so memory instructions queue up
    if ($urandom_range(0, 1) || (stops_with_memory == 0)) begin
      env.memory.hold_cycles = $urandom_range(40, 200);
      wait_cycles($urandom_range(20, 40));
    end
    $display("[test] %s: kill partition %0d at cycle %0d with %0d resident", name, part,
             ksc_clock::cycle, live_count(part));
    env.apb.write(part_reg(part, PartCmd), CmdKill);
    wait_state(part, PART_DISABLED, 20000, waited);
    wait_part_complete(part, "kill");
    xsb.close_window(part);
    if (xsb.killed_memory[part] > killed_before) stops_with_memory++;
    kills++;
    resume(part);
  endtask

  task drain_event(int part);
    int waited;
    ksc_launch_item removed[$];
    feed_paused[part] = 1;
    withdraw(part, 1);
    env.launcher.paused[part] = 0;
    xsb.allow_rejects(part);
    $display("[test] %s: drain partition %0d at cycle %0d with %0d live launches", name, part,
             ksc_clock::cycle, live_count(part));
    env.apb.write(part_reg(part, PartCmd), CmdDrain);
    wait_state(part, PART_DISABLED, 400000, waited);
    withdraw(part, 0);
    wait_part_complete(part, "drain");
    drains++;
    resume(part);
  endtask

  // Write an injection that halts a partition, and time it to the ports
  task halting_injection(int part, bit [11:0] addr, word_t value, fault_class_e cls);
    int edge_count = 0;
    int access = -1;
    int seen = -1;
    int waited;
    bit refused;
    word_t data;
    int unsigned killed_before = xsb.killed_memory[part];
    feed_paused[part] = 1;
    withdraw(part, 0);

    // Wait for the region clear of a recent enable, during which the error would be reported unowned
    for (int n = 0; n < 2000 && env.vif.launch_ready[part] !== 1'b1; n++) wait_cycles(1);
    fault_allowed[part] = 1;
    xsb.open_window(part, 0);
    $display("[test] %s: %s injection %03h = %08h into partition %0d at cycle %0d", name, cls.name(),
             addr, value, part, ksc_clock::cycle);
    fork
      begin
        do env.apb.access(1, addr, value, 4'hF, 3'b001, data, refused); while (refused);
      end
      begin
        while (seen < 0 && edge_count < 2000) begin
          @(posedge env.vif.clk);
          edge_count++;
          if (env.vif.psel && env.vif.penable && env.vif.pwrite && env.vif.paddr == addr)
            access = edge_count;
          if (access >= 0 && env.vif.irq[part] === 1'b1 && env.vif.fault_status[part].fault === cls)
            seen = edge_count;
        end
      end
    join
    if (seen < 0 || seen - access > FaultLimit)
      env.sb.fail($sformatf("%s injection into partition %0d shown after %0d cycles, limit %0d",
                            cls.name(), part, seen < 0 ? -1 : seen - access, FaultLimit));
    else if (seen - access > worst_fault_latency)
      worst_fault_latency = seen - access;
    wait_state(part, PART_HALTED, 20000, waited);
    if (xsb.killed_memory[part] > killed_before) stops_with_memory++;
    env.apb.read(part_reg(part, PartState), data);
    if (data[6:4] != cls)
      env.sb.fail($sformatf("partition %0d STATE.fault_class %0d, expected %s", part, data[6:4],
                            cls.name()));
    if (data[7] != (addr == RegInjectRf ? value[28] : value[10]))
      env.sb.fail($sformatf("partition %0d STATE.fault_subcore %0d, injected into sub-core %0d", part, data[7],
                            addr == RegInjectRf ? value[28] : value[10]));
    wait_part_complete(part, "halt");
    xsb.close_window(part);
    env.apb.write(part_reg(part, PartFault), FaultClearAll);
    wait_state(part, PART_DISABLED, 200, waited);

    // Clear a flag that the scrubber may set again before the region clear removes the error
    resume(part);
    for (int n = 0; n < 1000 && !env.vif.launch_ready[part]; n++) wait_cycles(1);
    if (env.vif.launch_ready[part] !== 1'b1)
      env.sb.fail($sformatf("partition %0d not ready for launches 1,000 cycles after its enable, state %s class %s",
                            part, env.vif.fault_status[part].state.name(),
                            env.vif.fault_status[part].fault.name()));
    env.apb.write(part_reg(part, PartFault), FaultClearAll);
    wait_cycles(4);
    fault_allowed[part] = 0;
  endtask

  // Pick a register-file word not injected before, and with two sub-cores its register file
  function int fresh_word(int row_lo, int row_hi, output int bank, output int row,
                          output int word, output int subcore);
    int key;
    do begin
      bank = $urandom_range(0, NumBanks - 1);
      row = $urandom_range(row_lo, row_hi);
      word = $urandom_range(0, WarpSize - 1);
      subcore = TbSubCores > 1 ? $urandom_range(0, TbSubCores - 1) : 0;
      key = ((subcore * NumBanks + bank) * BankRows + row) * WarpSize + word;
    end while (used_word.exists(key));
    used_word[key] = 1;
    return key;
  endfunction

  task single_event();
    int bank;
    int row;
    int word;
    int subcore;
    int bit0 = $urandom_range(0, EccW - 1);
    bit verify = $urandom_range(0, 1);
    void'(fresh_word(0, BankRows - 1, bank, row, word, subcore));
    $display("[test] %s: single-bit injection sub-core %0d bank %0d row %0d word %0d bit %0d at cycle %0d",
             name, subcore, bank, row, word, bit0, ksc_clock::cycle);
    write_inject(inject_rf(bank, row, word, bit0, 0, 0, verify, subcore));
    single_injections++;
  endtask

  task double_event(int part);
    int bank;
    int row;
    int word;
    int subcore;
    int bit0 = $urandom_range(0, EccW - 1);
    int bit1;
    do bit1 = $urandom_range(0, EccW - 1); while (bit1 == bit0);
    void'(fresh_word(2 * region_base[part], 2 * (region_base[part] + region_size[part]) - 1, bank,
                     row, word, subcore));
    halting_injection(part, RegInjectRf, inject_rf(bank, row, word, bit0, bit1, 1, 1, subcore),
                      FAULT_ECC_DOUBLE);
    double_injections++;
  endtask

  // Flip the active-mask parity of a warp that has far to go
  task mask_event(int part);
    int slot = -1;
    int resident = 0;
    for (int tries = 0; tries < 400 && slot < 0; tries++) begin
      real youngest = 2.0;
      int pick = -1;
      resident = 0;
      foreach (rsb.records[id]) begin
        ksc_warp_record rec = rsb.records[id];
        real age;
        if (rec.model == null || rec.done || rec.item.launch.part != part) continue;
        resident++;
        age = real'(rec.retired) / real'(rec.item.kernel.words.size());
        if (pick < 0 || age < youngest) begin
          youngest = age;
          pick = inject_mask(rec.model.slot, rec.subcore);
        end
      end

      // Take the youngest warp, and after 10,000 cycles without a young one any resident warp
      if (pick >= 0 && (youngest < 0.34 || tries >= 200)) slot = pick;
      if (slot < 0) wait_cycles(50);
    end
    if (slot < 0) begin
      env.sb.fail($sformatf("no young warp in partition %0d for a mask injection, %0d resident", part,
                            resident));
      return;
    end
    halting_injection(part, RegInjectMask, word_t'(slot), FAULT_MASK_PARITY);
    mask_injections++;
  endtask

  task reset_event();
    for (int p = 0; p < NumParts; p++) begin
      feed_paused[p] = 1;
      withdraw(p, 0);
    end
    $display("[test] %s: core reset at cycle %0d with %0d memory and %0d fetch requests outstanding",
             name, ksc_clock::cycle, env.memory.pending.size(), env.icache.pending_count());
    #3 env.vif.rst_n = 0;
    wait_cycles(3);
    env.sb.abandon_all();
    env.model_mem.copy_from(env.mem);
    for (int p = 0; p < NumParts; p++) live_ids[p].delete();
    foreach (cta_ids[p, c]) cta_ids[p][c].delete();
    env.reset($urandom_range(2, 20));
    env.wait_init();
    apply_setup();
    resets++;
    for (int p = 0; p < NumParts; p++) begin
      env.launcher.paused[p] = 0;
      feed_paused[p] = 0;
    end
  endtask

  // Halt one partition by an injection while another is killed or drained
  task pair_event(int part);
    int other = part % (NumParts - 1) + 1;
    bit halt_by_mask = $urandom_range(0, 1);
    bit drain = $urandom_range(0, 1);
    $display("[test] %s: %s halt of partition %0d beside a %s of partition %0d at cycle %0d", name,
             halt_by_mask ? "mask-parity" : "double-bit", part, drain ? "drain" : "kill", other,
             ksc_clock::cycle);
    fork
      if (halt_by_mask) mask_event(part);
      else double_event(part);
      begin
        wait_cycles($urandom_range(0, 40));
        if (drain) drain_event(other);
        else kill_event(other);
      end
    join
    pairs++;
  endtask

  // Tell whether an event can run on a partition beside the drains under way
  function bit part_free(random_event_e kind, int part);
    if (kind == EV_RESET) return drains_running == 0;
    if (kind == EV_SINGLE) return 1;
    if (draining[part]) return 0;
    return kind != EV_PAIR || !draining[part % (NumParts - 1) + 1];
  endfunction

  // Run a drain beside the events that follow, because a drain waits for every live warp of its
  // partition and can take tens of thousands of cycles
  task start_drain(int part);
    draining[part] = 1;
    drains_running++;
    fork
      begin
        drain_event(part);
        draining[part] = 0;
        drains_running--;
        events_left--;
      end
    join_none
  endtask

  // Spread the planned events over the run, each kind at least once
  task events();
    random_event_e plan[$];
    int planned;
    if (events_on) begin
      plan = '{EV_KILL, EV_DRAIN, EV_SINGLE, EV_DOUBLE, EV_MASK, EV_PAIR};
      repeat (extra_events) plan.push_back(random_event_e'($urandom_range(0, 4)));
    end
    if (reset_on) plan.push_back(EV_RESET);
    plan.shuffle();
    planned = plan.size();
    events_left = planned;
    for (int n = 0; plan.size() > 0; n++) begin
      longint due = retire_target / 10 + (retire_target * 3 / 10) * n / planned;
      int part = $urandom_range(1, NumParts - 1);
      int pick = -1;
      random_event_e kind;
      while (retires() < due) wait_cycles(32);

      // Take the first planned event that can run beside the drains under way, on the drawn partition
      // or else on a free one
      while (pick < 0) begin
        foreach (plan[i]) begin
          int free[$];
          for (int p = 1; p < NumParts; p++) if (part_free(plan[i], p)) free.push_back(p);
          if (part_free(plan[i], part) || free.size() > 0) begin
            if (!part_free(plan[i], part)) part = free[$urandom_range(0, free.size() - 1)];
            pick = i;
            break;
          end
        end
        if (pick < 0) wait_cycles(32);
      end
      kind = plan[pick];
      plan.delete(pick);
      event_busy = 1;
      case (kind)
        EV_KILL: kill_event(part);
        EV_DRAIN: start_drain(part);
        EV_SINGLE: repeat ($urandom_range(1, 8)) single_event();
        EV_DOUBLE: double_event(part);
        EV_MASK: mask_event(part);
        EV_PAIR: pair_event(part);
        default: reset_event();
      endcase
      event_busy = 0;
      if (kind != EV_DRAIN) events_left--;
    end
  endtask

  // Estimate the retires still to come from launches already queued or running. Loops make a warp
  // retire more than its kernel's length, so scale the length by what the warps that ended OK retired.
  function longint retires_ahead();
    longint ahead = 0;
    longint ended_retires = 0;
    longint ended_words = 0;
    real    scale = 1.5;
    foreach (rsb.records[id]) begin
      ksc_warp_record rec = rsb.records[id];
      if (rec.done && rec.item.kernel != null && xsb.final_status.exists(id) &&
          xsb.final_status[id] == DONE_OK) begin
        ended_retires += rec.retired;
        ended_words += rec.item.kernel.words.size();
      end
    end
    if (ended_words > 0) scale = real'(ended_retires) / real'(ended_words);
    foreach (rsb.records[id]) begin
      ksc_warp_record rec = rsb.records[id];
      longint length;
      if (rec.done || rec.item.kernel == null) continue;
      length = longint'(scale * rec.item.kernel.words.size());
      if (rec.retired < length) ahead += length - rec.retired;
    end
    return ahead;
  endfunction

  function bit all_complete();
    return env.sb.completed >= env.sb.expected && env.launcher.todo.num() == 0 && !env.launcher.busy;
  endfunction

  virtual task run();
    int unsigned skipped;
    bit told;
    env.start();
    fork
      watch_random_faults();
    join_none
    env.reset(10);
    $display("[test] %s: reset released at cycle %0d", name, ksc_clock::cycle);
    env.apb.check(RegId, IdValue);
    env.wait_init();
    configure();
    $display("[test] %s: configured at cycle %0d", name, ksc_clock::cycle);
    fork
      keep_published();
      weather();
      feed(0);
      feed(1);
      feed(2);
      feed(3);
    join_none
    if (events_on || reset_on) begin
      fork
        events();
      join_none
    end

    // Stop launching once the launches in flight will reach the target and every event and range is
    // done, and go on if they fell short
    forever begin
      do begin
        wait_cycles(64);

        // Say once which ranges keep the launches going past the target and the events
        if (!told && retires() + retires_ahead() >= retire_target && !event_busy && events_left == 0 &&
            !ranges_reached()) begin
          string list = missed[0];
          for (int i = 1; i < missed.size(); i++) list = {list, ", ", missed[i]};
          $display("[test] %s: launches go on at cycle %0d for ranges not yet reached: %s", name,
                   ksc_clock::cycle, list);
          told = 1;
        end
      end while ((retires() + retires_ahead() < retire_target && !(allowance == 0 && all_complete())) ||
                 event_busy || events_left > 0 || !ranges_reached());
      feeding = 0;
      $display("[test] %s: %0d retires checked at cycle %0d, about %0d to come by the scaled kernel lengths, launches paused",
               name, retires(), ksc_clock::cycle, retires_ahead());
      if (!calm) calm_ports();
      while (!all_complete() && retires() < retire_target) wait_cycles(64);
      if (retires() >= retire_target) break;

      // Top up with one CTA at a time, so a small shortfall costs a short tail
      allowance = 1;
      feeding = 1;
    end
    stop = 1;
    env.wait_done();
    $display("[test] %s: all launches completed at cycle %0d", name, ksc_clock::cycle);
    env.wait_ports_idle();
    skipped = xsb.skip_dead_slices();
    $display("[test] %s: memory of %0d killed or faulted warps left out of the compare", name, skipped);
    env.final_checks();
    check_ranges();
  endtask

  // Publish the totals on the interface, where the cover points read them
  function void publish();
    for (int p = 0; p < NumParts; p++) env.vif.stat_quota[p] = quota[p];
    env.vif.stat_depth = xsb.deepest_stack;
    env.vif.stat_resident = xsb.max_resident;
    env.vif.stat_lines_one = xsb.lines_count.exists(1) ? xsb.lines_count[1] : 0;
    env.vif.stat_lines_warp = xsb.lines_count.exists(WarpSize) ? xsb.lines_count[WarpSize] : 0;
    env.vif.stat_kills = kills;
    env.vif.stat_drains = drains;
    env.vif.stat_single = single_injections;
    env.vif.stat_double = double_injections;
    env.vif.stat_mask = mask_injections;
    env.vif.stat_resets = resets;
    env.vif.stat_icache_gaps = env.icache.rsp_gaps;
  endfunction

  task keep_published();
    forever begin
      wait_cycles(64);
      publish();
    end
  endtask

  function void need(bit reached, string what);
    if (!reached) missed.push_back(what);
  endfunction

  // Tell whether every range that more launches can still reach is reached, which launches go on for
  function bit ranges_reached();
    missed.delete();
    list_missed(0);
    return missed.size() == 0;
  endfunction

  // Print the totals and fail where a range this test was built to reach was missed
  function void check_ranges();
    int unsigned one_line = xsb.lines_count.exists(1) ? xsb.lines_count[1] : 0;
    int unsigned full_lines = xsb.lines_count.exists(32) ? xsb.lines_count[32] : 0;
    int unsigned quota_hits = 0;
    int unsigned widest = 0;
    foreach (xsb.lines_count[n]) if (n > widest) widest = n;
    for (int p = 0; p < NumParts; p++)
      if (env.memory.max_part_outstanding[p] >= quota[p]) quota_hits++;
    $display("RANDOM %s retires=%0d cycles=%0d launches=%0d divergent=%0d depth=%0d tags=%0d quota_hits=%0d resident=%0d lines=1:%0d,32:%0d,widest:%0d kills=%0d drains=%0d injections=%0d/%0d/%0d pairs=%0d resets=%0d rejected=%0d drain_rejected=%0d killed=%0d faulted=%0d bar=%0d exits_partial=%0d reclaimed=%0d stops_mem=%0d busy_bank_loads=%0d",
             name, retires(), ksc_clock::cycle, group_next, xsb.divergent_branches,
             xsb.deepest_stack, env.memory.max_outstanding, quota_hits, xsb.max_resident, one_line,
             full_lines, widest, kills, drains, single_injections, double_injections,
             mask_injections, pairs, resets, xsb.rejected_done, xsb.drain_rejects, xsb.killed_done,
             xsb.faulted_done, xsb.bar_retires, xsb.exits_partial, xsb.reclaimed_retires,
             stops_with_memory, xsb.busy_bank_loads);
    $display("[test] %s: tags held per partition %0d/%0d/%0d/%0d of quotas %0d/%0d/%0d/%0d, %0d cycles with 64 held, %0d responses out of order",
             name, env.memory.max_part_outstanding[0], env.memory.max_part_outstanding[1],
             env.memory.max_part_outstanding[2], env.memory.max_part_outstanding[3], quota[0],
             quota[1], quota[2], quota[3], env.memory.full_cycles, env.memory.out_of_order);
    $display("[test] %s: stalls icache req %0d rsp-gap %0d, memory req %0d rsp-gap %0d rsp-not-ready %0d, done %0d (longest %0d), launch refused %0d",
             name, env.icache.req_stalled, env.icache.rsp_gaps, env.memory.req_stalled,
             env.memory.rsp_gaps, env.memory.rsp_stalled, env.monitor.done_stalled,
             env.monitor.longest_done_stall, env.launcher.refused_cycles);
    $display("[test] %s: guarded retires INT %0d FMA %0d memory %0d control %0d, worst fault latency %0d, %0d reclaimed retires",
             name, xsb.guarded_by_lane[RetireInt], xsb.guarded_by_lane[RetireFma],
             xsb.guarded_by_lane[RetireMem], xsb.guarded_by_lane[RetireCtrl], worst_fault_latency,
             xsb.reclaimed_retires);
    $display("[test] %s: memory path: %0d kills and halts met memory instructions in flight (%0d/%0d/%0d/%0d retired KILLED), %0d loads into a bank just written by another partition, longest issue-to-retire lag %0d windows",
             name, stops_with_memory, xsb.killed_memory[0], xsb.killed_memory[1], xsb.killed_memory[2],
             xsb.killed_memory[3], xsb.busy_bank_loads, xsb.longest_window_lag);
    missed.delete();
    list_missed(1);
    foreach (missed[i]) env.sb.fail($sformatf("range not reached: %s", missed[i]));
  endfunction

  // List every range this test was built to reach that the run has missed so far, at the end with
  // the retire count and the ranges that only the events reach
  function void list_missed(bit final_check);
    int unsigned one_line = xsb.lines_count.exists(1) ? xsb.lines_count[1] : 0;
    int unsigned full_lines = xsb.lines_count.exists(32) ? xsb.lines_count[32] : 0;
    int unsigned quota_hits = 0;
    for (int p = 0; p < NumParts; p++)
      if (env.memory.max_part_outstanding[p] >= quota[p]) quota_hits++;
    if (final_check)
      need(retires() >= retire_target, $sformatf("retires %0d of %0d", retires(), retire_target));
    need(xsb.max_resident >= resident_min, $sformatf("resident warps %0d of %0d", xsb.max_resident,
                                                     resident_min));
    // Require the full stack of every seed only at the full retire count. A shorter CI seed can stop
    // one nest short, so make test-top checks the deepest stack across its seeds instead.
    if (retire_target >= FullRetires)
      need(xsb.deepest_stack == StackDepth, $sformatf("deepest stack %0d", xsb.deepest_stack));
    need(xsb.divergent_branches > 0, "divergent branches");
    need(env.memory.max_outstanding == NumMemTags, $sformatf("most tags held %0d",
                                                             env.memory.max_outstanding));
    need(quota_hits == NumParts, $sformatf("quota reached in %0d partitions", quota_hits));
    need(one_line > 0 && full_lines > 0, "memory instructions of 1 and 32 lines");
    need(env.memory.out_of_order > 0, "memory responses out of order");
    need(env.icache.req_stalled > 0 && env.icache.rsp_gaps > 0 && env.memory.req_stalled > 0 &&
         env.memory.rsp_gaps > 0 && env.monitor.longest_done_stall > 100, "backpressure on every port");
    need(xsb.bar_retires > 0 && xsb.exits_partial > 0, "BAR and partial EXIT");
    for (int l = 0; l < NumRetire; l++)
      need(xsb.guarded_by_lane[l] > 0, $sformatf("guarded instructions on lane %0d", l));
    need(xsb.rejected_done - xsb.drain_rejects >= NumParts, "a rejected launch in every partition");
    if (events_on && final_check) begin
      need(kills > 0 && drains > 0 && pairs > 0, "kill, drain and a halt beside a kill or drain");
      need(single_injections > 0 && double_injections > 0 && mask_injections > 0,
           "single-bit, double-bit and mask-parity injections");
    end
    if (reset_on && final_check) need(resets > 0, "core reset");
    need(xsb.reclaimed_retires > 0, "reclaimed issues");
    need(xsb.busy_bank_loads > 0, "loads into a bank busy with another partition's writes");
    // A short CI seed may meet no memory instruction at its kills, so make test-top checks this
    // across its seeds, as it does the deepest stack
    if (events_on && final_check && retire_target >= FullRetires)
      need(stops_with_memory > 0, "a kill or halt with memory instructions in flight");
  endfunction
endclass

// Build a deep random test by name, or return null
function automatic ksc_test random_test(string name, ksc_env env);
  if (name == "deep_random") begin
    automatic ksc_deep_random_test t = new(env, name);
    return t;
  end
  return null;
endfunction
