// Two-sub-core tests

localparam int    ScCount = 2;
localparam word_t ScStatusSubcore1 = 32'h2;
localparam int    ScInjectRfSubcore = 28;
localparam int    ScInjectMaskSubcore = 10;
localparam int    ScStateFaultSubcore = 7;
localparam real   ScShareMin = 0.25;

// Counts per sub-core and partition from the retire trace and the completion port
class ksc_subcore_meter;
  ksc_vif_t      vif;
  ksc_code_image code;
  longint        part_retires[MaxSubCores][NumParts];
  longint        mem_retired[MaxSubCores][NumParts];
  longint        killed_mem[MaxSubCores][NumParts];
  longint        last_retire[MaxSubCores][NumParts];
  done_t         done_of[int];
  longint        done_cycle[int];

  function new(ksc_vif_t vif, ksc_code_image code);
    this.vif = vif;
    this.code = code;
    foreach (last_retire[s, p]) last_retire[s][p] = -1;
  endfunction

  function bit is_memory_op(word_t pc);
    inst_word_t word = code.get(pc);
    return word[63:58] inside {OP_LDG, OP_STG, OP_LDS, OP_STS};
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      for (int s = 0; s < TbSubCores; s++)
        for (int l = 0; l < NumRetire; l++) begin
          retire_t r = vif.retire[s][l];
          if (r.valid !== 1'b1) continue;
          part_retires[s][r.part]++;
          last_retire[s][r.part] = ksc_clock::cycle;
          if (l == RetireMem && r.cause == TRAP_NONE) mem_retired[s][r.part]++;
          if (r.cause == TRAP_KILLED && is_memory_op(r.pc)) killed_mem[s][r.part]++;
        end
      if (vif.done_valid === 1'b1 && vif.done_ready === 1'b1) begin
        done_of[vif.done.launch_id] = vif.done;
        done_cycle[vif.done.launch_id] = ksc_clock::cycle;
      end
    end
  endtask

  function longint retires_of(int s);
    longint total = 0;
    for (int p = 0; p < NumParts; p++) total += part_retires[s][p];
    return total;
  endfunction
endclass

// Checks shared by the tests that extend the existing single-sub-core tests
class ksc_subcore_util;
  // Fail unless the core under test has two sub-cores, by the build and by STATUS.subcore1
  static task require_two(ksc_env env);
    word_t status;
    if (TbSubCores != ScCount)
      env.sb.fail($sformatf("this test needs a core with %0d sub-cores, the testbench was built for %0d",
                            ScCount, TbSubCores));
    env.apb.read(RegStatus, status);
    if ((status & ScStatusSubcore1) == 0)
      env.sb.fail($sformatf("STATUS %08h does not show a second sub-core", status));
  endtask

  // Give the sub-core in which every launch of a group ran, or -1 with a failure when they split
  static function int group_subcore(ksc_env env, ksc_launch_item items[$], string what);
    int first = -1;
    foreach (items[i]) begin
      int s = env.sb.subcore_of(items[i].launch.launch_id);
      if (s < 0) begin
        env.sb.fail($sformatf("%s: launch %0d ran in no sub-core", what, items[i].launch.launch_id));
        return -1;
      end
      if (first < 0) first = s;
      else if (s != first) begin
        env.sb.fail($sformatf("%s: launch %0d ran in sub-core %0d, launch %0d in sub-core %0d", what,
                              items[0].launch.launch_id, first, items[i].launch.launch_id, s));
        return -1;
      end
    end
    return first;
  endfunction

  // Give the first retire of a group and the last completion, from the scoreboard and the meter
  static function void group_span(ksc_env env, ksc_subcore_meter meter, ksc_launch_item items[$],
                                   output longint first, output longint last);
    first = -1;
    last = -1;
    foreach (items[i]) begin
      int id = items[i].launch.launch_id;
      if (env.sb.records.exists(id) && env.sb.records[id].model != null &&
          (first < 0 || env.sb.records[id].first_retire_cycle < first))
        first = env.sb.records[id].first_retire_cycle;
      if (meter.done_cycle.exists(id) && meter.done_cycle[id] > last) last = meter.done_cycle[id];
    end
  endfunction

  // Check two groups ran in different sub-cores and overlapped in time
  static function void check_both(ksc_env env, ksc_subcore_meter meter, ksc_launch_item a[$],
                                  ksc_launch_item b[$], string what);
    int     sa = group_subcore(env, a, what);
    int     sb = group_subcore(env, b, what);
    longint first[2];
    longint last[2];
    group_span(env, meter, a, first[0], last[0]);
    group_span(env, meter, b, first[1], last[1]);
    $display("[test] %s: first group in sub-core %0d, cycles %0d to %0d; second group in sub-core %0d, cycles %0d to %0d",
             what, sa, first[0], last[0], sb, first[1], last[1]);
    if (sa < 0 || sb < 0) return;
    if (sa == sb)
      env.sb.fail($sformatf("%s: both groups ran in sub-core %0d, so the case was not reached in both",
                            what, sa));
    if (first[0] < 0 || first[1] < 0 || first[0] > last[1] || first[1] > last[0])
      env.sb.fail($sformatf("%s: the two sub-cores did not run the case at the same time", what));
  endfunction
endclass

// Base of the two-sub-core tests, with every kernel of the scheduler and memory path tests
class ksc_subcore_test extends ksc_mem_path_test;
  ksc_subcore_meter meter;
  int               arg_count = 2048;

  function new(string name, ksc_env env);
    super.new(name, env);
    meter = new(env.vif, env.code);
    env.memory.latency_min = 1;
    env.memory.latency_max = 40;
    env.memory.stall_percent = 10;
    env.monitor.done_stall_percent = 10;
  endfunction

  virtual task configure();
    ksc_subcore_util::require_two(env);
  endtask

  virtual task run();
    fork
      meter.run();
    join_none
    super.run();
  endtask

  function int subcore_of(ksc_launch_item item);
    return env.sb.subcore_of(item.launch.launch_id);
  endfunction

  // Count the warps of a partition that have started and not completed in one sub-core
  function int resident_in(int part, int s);
    int count = 0;
    foreach (rsb.records[id])
      if (rsb.records[id].model != null && !rsb.records[id].done && rsb.records[id].item.launch.part == part &&
          rsb.records[id].subcore == s) count++;
    return count;
  endfunction

  function int started_of(ksc_launch_item items[$]);
    int count = 0;
    foreach (items[i]) if (rsb.records[items[i].launch.launch_id].model != null) count++;
    return count;
  endfunction

  function int done_of(ksc_launch_item items[$]);
    int count = 0;
    foreach (items[i]) if (rsb.records[items[i].launch.launch_id].done) count++;
    return count;
  endfunction

  task wait_started(ksc_launch_item items[$], int limit, string what);
    longint start = ksc_clock::cycle;
    while (started_of(items) < items.size() && ksc_clock::cycle - start < limit) wait_cycles(4);
    if (started_of(items) < items.size())
      env.sb.fail($sformatf("%s: %0d of %0d warps started within %0d cycles", what, started_of(items),
                            items.size(), limit));
  endtask

  task wait_group_done(ksc_launch_item items[$], int limit, string what);
    longint start = ksc_clock::cycle;
    while (done_of(items) < items.size() && ksc_clock::cycle - start < limit) wait_cycles(4);
    if (done_of(items) < items.size())
      env.sb.fail($sformatf("%s: %0d of %0d warps completed within %0d cycles", what, done_of(items),
                            items.size(), limit));
  endtask

  // Give each launch of start_kernel code its own output slice, above those of launch_warp
  function word_t next_arg();
    return OutBase + 32'h0001_0000 * arg_count++;
  endfunction

  // Launch one CTA whose warps run their own kernels, with the given arguments
  task launch_cta_args(ksc_kernel kernels[$], word_t args[$], int part, int regs, int cta,
                       output ksc_launch_item items[$], input mask_t mask = '1, input int cta_warps = -1,
                       input bit may_die = 0);
    items.delete();
    foreach (kernels[i]) begin
      ksc_launch_item item = env.make_launch(kernels[i], part, regs, mask, args[i]);
      item.launch.cta = cta;
      item.launch.cta_warps = cta_warps < 0 ? kernels.size() : cta_warps;
      if (may_die) rsb.lossy[item.launch.launch_id] = 1;
      rsb.launched_by_part[part]++;
      env.launch(item);
      items.push_back(item);
      $display("[test] %s: %s, kernel %s of %0d instructions", name, item.describe(), kernels[i].name,
               kernels[i].words.size());
    end
  endtask

  task launch_cta(ksc_kernel kernels[$], int part, int regs, int cta, output ksc_launch_item items[$],
                  input mask_t mask = '1, input int cta_warps = -1, input bit may_die = 0);
    word_t args[$];
    foreach (kernels[i]) args.push_back(next_arg());
    launch_cta_args(kernels, args, part, regs, cta, items, mask, cta_warps, may_die);
  endtask

  // Launch a review-shape kernel as a warp of a given CTA
  task launch_shape_cta(int part, review_shape_e shape, int regs, int length, int cta, int cta_warps,
                        output ksc_launch_item item, input bit may_die = 0);
    ksc_kernel k = build($sformatf("p%0d_%s_%0d", part, shape.name(), rsb.launched_by_part[part]), shape,
                         regs, length, !may_die, part);
    item = env.make_launch(k, part, regs);
    item.launch.cta = cta;
    item.launch.cta_warps = cta_warps;
    if (may_die) rsb.lossy[item.launch.launch_id] = 1;
    rsb.launched_by_part[part]++;
    env.launch(item);
  endtask

  // Check a group of launches ran in the sub-core expected by the placement rule
  function void expect_group(ksc_launch_item items[$], int want, string what);
    int s = ksc_subcore_util::group_subcore(env, items, what);
    if (s >= 0 && s != want)
      env.sb.fail($sformatf("%s: ran in sub-core %0d, the placement rule gives sub-core %0d", what, s, want));
    else if (s >= 0)
      $display("[test] %s: %s, %0d warps in sub-core %0d as the placement rule gives", name, what,
               items.size(), s);
  endfunction

  function word_t with_subcore(word_t value, int bit_index, int s);
    value[bit_index] = s[0];
    return value;
  endfunction

  // Read ISSUED of the given partitions once for each complete window, both sub-cores
  task measure_both(int windows, bit [NumParts-1:0] parts, string phase, output int seen[$]);
    word_t position;
    word_t data;
    seen.delete();
    for (int w = 0; w < windows; w++) begin
      string line;
      env.apb.read(RegWindow, position);
      wait_cycles(1024 - position[9:0] + 16);
      seen.push_back(env.window.current_window() - 1);
      line = $sformatf("[test] %s: %s window %0d,", name, phase, seen[w]);
      for (int p = 0; p < NumParts; p++) begin
        if (!parts[p]) continue;
        env.apb.read(part_reg(p, PartIssued), data);
        line = {line, $sformatf(" ISSUED[%0d] %0d/%0d", p, data[10:0], data[26:16])};
      end
      $display("%s", line);
    end
  endtask
endclass

// ---------------------------------------------------------------------------------------------------------
// Corner cases in both sub-cores at once
// ---------------------------------------------------------------------------------------------------------

// Sixteen-deep nests with single-thread masks, one copy of each kernel in each sub-core
class ksc_sc_nest16_test extends ksc_nest16_test;
  ksc_subcore_meter meter;

  function new(ksc_env env);
    super.new(env);
    name = "sc_nest16";
    meter = new(env.vif, env.code);
  endfunction

  virtual task configure();
    ksc_subcore_util::require_two(env);
    super.configure();
  endtask

  // Launch the nest16 kernels as one CTA per sub-core: the first goes to sub-core 0 on the tie, the second
  // to sub-core 1, which then has more free slots
  virtual task stimulus();
    ksc_launch_item items[ScCount][$];
    ksc_launch_item item;
    for (int c = 0; c < ScCount; c++) begin
      string tag = $sformatf("_c%0d", c);
      launch_warp(tree_kernel({"tree16", tag}, 6), 0, 16, '1, item, 1 + c, 6);
      items[c].push_back(item);
      launch_warp(tree_kernel({"tree16_partial", tag}, 6), 0, 16, 32'hB6D3_5A4F, item, 1 + c, 6);
      items[c].push_back(item);
      launch_warp(peel_kernel({"peel16", tag}, 15, 14, 0), 0, 16, '1, item, 1 + c, 6);
      items[c].push_back(item);
      launch_warp(tree_kernel({"tree_single", tag}, 6), 0, 16, mask_t'(1) << (7 + 13 * c), item, 1 + c, 6);
      items[c].push_back(item);
      launch_warp(tree_kernel({"tree_overflow", tag}, 7), 0, 16, '1, item, 1 + c, 6);
      items[c].push_back(item);
      launch_warp(peel_kernel({"peel_overflow", tag}, 16, 14, 1), 0, 16, '1, item, 1 + c, 6);
      items[c].push_back(item);
    end
    env.wait_done();

    for (int c = 0; c < ScCount; c++) begin
      check_status(items[c][0], DONE_OK);
      check_status(items[c][1], DONE_OK);
      check_status(items[c][2], DONE_OK);
      check_status(items[c][3], DONE_OK);
      check_status(items[c][4], DONE_TRAP, TRAP_STACK_OVF);
      check_status(items[c][5], DONE_TRAP, TRAP_STACK_OVF);
      expect_divergent(items[c][0], 31);
      expect_divergent(items[c][2], 15);
    end
    ksc_subcore_util::check_both(env, meter, items[0], items[1], name);
    $display("SUBCORE %s stack=%0d overflow_traps=%0d subcores=%0d,%0d", name, rsb.deepest_stack,
             rsb.cause_count.exists(TRAP_STACK_OVF) ? rsb.cause_count[TRAP_STACK_OVF] : 0,
             env.sb.subcore_of(items[0][0].launch.launch_id), env.sb.subcore_of(items[1][0].launch.launch_id));
    if (rsb.deepest_stack != StackDepth)
      env.sb.fail($sformatf("deepest stack %0d, expected %0d", rsb.deepest_stack, StackDepth));
  endtask

  virtual task run();
    fork
      meter.run();
    join_none
    super.run();
  endtask
endclass

// Thirty-two threads exiting on thirty-two paths, one copy of each kernel in each sub-core
class ksc_sc_exit32_test extends ksc_exit32_test;
  ksc_subcore_meter meter;

  function new(ksc_env env);
    super.new(env);
    name = "sc_exit32";
    meter = new(env.vif, env.code);
  endfunction

  virtual task configure();
    ksc_subcore_util::require_two(env);
    super.configure();
  endtask

  virtual task stimulus();
    ksc_launch_item items[ScCount][$];
    ksc_launch_item item;
    for (int c = 0; c < ScCount; c++) begin
      string tag = $sformatf("_c%0d", c);
      launch_warp(tree_kernel({"exit_tree", tag}), 0, 16, '1, item, 3 + c, 6);
      items[c].push_back(item);
      launch_warp(peel_kernel({"exit_peel", tag}), 0, 16, '1, item, 3 + c, 6);
      items[c].push_back(item);
      launch_warp(loop_kernel({"exit_loop", tag}, 0), 0, 16, '1, item, 3 + c, 6);
      items[c].push_back(item);
      launch_warp(loop_kernel({"exit_loop_reverse", tag}, 1), 0, 16, '1, item, 3 + c, 6);
      items[c].push_back(item);
      launch_warp(loop_kernel({"exit_loop_partial", tag}, 0), 0, 16, 32'h5A5A_F00E, item, 3 + c, 6);
      items[c].push_back(item);
      launch_warp(loop_kernel({"exit_loop_reverse_partial", tag}, 1), 0, 16, 32'h0F0F_3C01, item, 3 + c, 6);
      items[c].push_back(item);
    end
    env.wait_done();
    for (int c = 0; c < ScCount; c++)
      foreach (items[c][i]) begin
        ksc_warp_record rec = rsb.records[items[c][i].launch.launch_id];
        check_status(items[c][i], DONE_OK);
        if (rec.model != null && rec.model.exited != items[c][i].launch.mask)
          env.sb.fail($sformatf("%s: model exited mask %08h, launch mask %08h", items[c][i].kernel.name,
                                rec.model.exited, items[c][i].launch.mask));
      end
    ksc_subcore_util::check_both(env, meter, items[0], items[1], name);
    $display("SUBCORE %s warps=%0d subcores=%0d,%0d", name, items[0].size() + items[1].size(),
             env.sb.subcore_of(items[0][0].launch.launch_id), env.sb.subcore_of(items[1][0].launch.launch_id));
  endtask

  virtual task run();
    fork
      meter.run();
    join_none
    super.run();
  endtask
endclass

// A budget that runs out on the last cycle of a window, in both sub-cores at once
class ksc_sc_budget_rollover_test extends ksc_subcore_test;
  localparam int    Budget = 96;
  localparam int    Warps = 8;
  localparam int    Burst = 16;
  localparam int    Fixed = 2;
  localparam int    Bisect = 10;
  localparam int    Confirm = 4;
  localparam int    Trials = Fixed + Bisect + Confirm;
  localparam int    Spacing = 4;
  localparam word_t GateLine = 32'h0100_0000;

  longint window_start;
  int     issued[MaxSubCores][int];
  longint retire_cycles[MaxSubCores][$];
  word_t  line_of_tag[int];
  int     cta_subcore[ScCount];
  int     low[MaxSubCores];
  int     high[MaxSubCores];
  int     gate_position[MaxSubCores][Trials];
  longint gate_cycle[MaxSubCores][Trials];
  int     spent[MaxSubCores][Trials];
  int     trial_window[Trials];
  int     first_window;
  bit     monitoring = 1;
  longint budget_written;

  function new(ksc_env env);
    super.new("sc_budget_rollover", env);
    env.memory.latency_min = 1_000_000;
    env.memory.latency_max = 1_000_000;
    env.memory.stall_percent = 0;
    env.icache.latency_min = 2;
    env.icache.latency_max = 2;
    env.icache.stall_percent = 0;
    env.watchdog_cycles = 150_000;
  endfunction

  virtual task configure();
    super.configure();
    env.apb.write(part_reg(0, PartBudget), Budget);
    budget_written = ksc_clock::cycle;
    env.apb.check(part_reg(0, PartBudget), Budget, 32'h7FF);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // The gate warp of a CTA loads its own gate line, the other warps wait at the barrier, then all burst
  function ksc_kernel gated_kernel(string name, word_t gate_arg, word_t gate_line);
    ksc_kernel k = start_kernel(name);
    int top;
    int skip;
    void'(k.add(ksc_asm::s2r(12, SR_ARG)));
    void'(k.add(ksc_asm::isetpi(1, 12, gate_arg, CMP_EQ)));
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::mov(r, 32'(r))));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    top = k.words.size();
    skip = k.add(ksc_asm::guard(ksc_asm::bra(0), 1, 1));
    void'(k.add(ksc_asm::ldg(RegTemp, 0, gate_line)));
    void'(k.add(ksc_asm::iadd(RegAcc, RegAcc, RegTemp)));
    k.patch(skip, k.here());
    void'(k.add(ksc_asm::bar()));
    for (int n = 0; n < Burst; n++)
      if (n % 2 == 0) void'(k.add(ksc_asm::iaddi(4 + (n / 2) % 4, 4 + (n / 2) % 4, n + 1)));
      else void'(k.add(ksc_asm::fadd(12 + (n / 2) % 4, 12 + (n / 2) % 4, RegOne)));
    void'(k.add(ksc_asm::iaddi(RegStep, RegStep, 1)));
    void'(k.add(ksc_asm::isetpi(2, RegStep, Trials, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));
    store_results(k);
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function int window_of(longint cycle);
    return int'((cycle - window_start) / 1024);
  endfunction

  // Read ISSUED for every window, 200 cycles into the next one, both sub-cores
  task read_issued();
    word_t data;
    int limit;
    int w = window_of(ksc_clock::cycle);
    first_window = w;
    while (monitoring) begin
      while (ksc_clock::cycle < window_start + 1024 * (w + 1) + 200) @(posedge env.vif.clk);
      env.apb.read(part_reg(0, PartIssued), data);
      issued[0][w] = data[10:0];
      issued[1][w] = data[26:16];
      limit = w > window_of(budget_written) ? Budget : 256;
      for (int s = 0; s < ScCount; s++)
        if (issued[s][w] > limit)
          env.sb.fail($sformatf("window %0d: ISSUED of sub-core %0d %0d above the budget %0d", w, s,
                                issued[s][w], limit));
      w++;
    end
  endtask

  // Note the line of every memory tag, and the retires of partition 0 in each sub-core
  task watch_ports();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1)
        line_of_tag[env.vif.mem_req.tag] = {env.vif.mem_req.line, 7'h0};
      for (int s = 0; s < TbSubCores; s++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[s][l].valid === 1'b1 && env.vif.retire[s][l].part == 0)
            retire_cycles[s].push_back(ksc_clock::cycle);
    end
  endtask

  function int retires_between(int s, longint first, longint last);
    int count = 0;
    foreach (retire_cycles[s][i]) if (retire_cycles[s][i] > first && retire_cycles[s][i] <= last) count++;
    return count;
  endfunction

  function word_t gate_line_of(int c);
    return GateLine + 128 * c;
  endfunction

  // Release the held gate load of one CTA so its response is presented at the given position
  task open_gate(int c, int trial, int window, int position);
    longint at = window_start + 1024 * window + position;
    int found = 0;
    int s = cta_subcore[c];
    while (ksc_clock::cycle < at - 1) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    foreach (env.memory.pending[i]) begin
      int tag = env.memory.pending[i].rsp.tag;
      if (line_of_tag.exists(tag) && line_of_tag[tag] == gate_line_of(c)) begin
        env.memory.pending[i].due = ksc_clock::cycle;
        found++;
      end
    end
    if (found != 1)
      env.sb.fail($sformatf("trial %0d: %0d gate loads of CTA %0d held, expected 1", trial, found, c));
    gate_cycle[s][trial] = at;
    gate_position[s][trial] = position;
  endtask

  task issued_of(int s, int window, output int count);
    while (!issued[s].exists(window)) @(posedge env.vif.clk);
    count = issued[s][window];
  endtask

  // Choose each sub-core's gate position for a trial, never the same cycle for both, because the
  // memory port returns one response per cycle
  function void pick(int t, output int p[ScCount]);
    for (int s = 0; s < ScCount; s++) begin
      if (t < Fixed) p[s] = t == 0 ? 500 : 300;
      else if (t < Fixed + Bisect) p[s] = high[s] - low[s] > 1 ? (low[s] + high[s]) / 2 : (t % 2 ? high[s] : low[s]);
      else p[s] = (t - Fixed - Bisect + s) % 2 == 0 ? low[s] : high[s];
    end
    if (p[0] == p[1]) begin
      if (t < Fixed) p[1]++;
      else if (t >= Fixed + Bisect || high[1] - low[1] <= 1) p[1] = p[1] == low[1] ? high[1] : low[1];
      else p[1] = p[1] + 1 < high[1] ? p[1] + 1 : p[1] - 1;
    end
  endfunction

  virtual task stimulus();
    word_t position;
    ksc_launch_item items[ScCount][$];
    int window;
    int count;
    int p[ScCount];

    env.apb.read(RegWindow, position);
    window_start = ksc_clock::cycle - position[9:0];
    fork
      read_issued();
      watch_ports();
    join_none

    // One CTA of eight gated warps per sub-core, the first warp of each holding the gate
    for (int c = 0; c < ScCount; c++) begin
      ksc_kernel kernels[$];
      word_t args[$];
      for (int w = 0; w < Warps; w++) args.push_back(next_arg());
      for (int w = 0; w < Warps; w++)
        kernels.push_back(gated_kernel($sformatf("gated_c%0d_%0d", c, w), args[0], gate_line_of(c)));
      launch_cta_args(kernels, args, 0, 16, 3 + c, items[c]);
    end
    wait_started(items[0], 5000, "CTA 3");
    wait_started(items[1], 5000, "CTA 4");
    for (int c = 0; c < ScCount; c++) cta_subcore[c] = ksc_subcore_util::group_subcore(env, items[c], "gated CTA");
    if (cta_subcore[0] == cta_subcore[1] || cta_subcore[0] < 0 || cta_subcore[1] < 0) begin
      env.sb.fail($sformatf("the gated CTAs ran in sub-cores %0d and %0d, not one in each", cta_subcore[0],
                            cta_subcore[1]));
      monitoring = 0;
      return;
    end
    window = window_of(ksc_clock::cycle) + 3;
    low = '{600, 600};
    high = '{1016, 1016};

    for (int t = 0; t < Trials; t++) begin
      int order[ScCount];
      pick(t, p);
      order = p[0] <= p[1] ? '{0, 1} : '{1, 0};
      foreach (order[i]) begin
        int s = order[i];
        int c = cta_subcore[0] == s ? 0 : 1;
        open_gate(c, t, window, p[s]);
      end
      trial_window[t] = window;
      for (int s = 0; s < ScCount; s++) begin
        issued_of(s, window, count);
        spent[s][t] = count;
        if (t >= Fixed && t < Fixed + Bisect && high[s] - low[s] > 1) begin
          if (count == Budget) low[s] = p[s];
          else high[s] = p[s];
        end
        if (t == 1 && count != Budget)
          env.sb.fail($sformatf("sub-core %0d: gate at position %0d issued %0d in its window, expected the budget %0d",
                                s, p[s], count, Budget));
      end
      $display("[test] %s: trial %0d window %0d, sub-core 0 gate at %0d ISSUED %0d, sub-core 1 gate at %0d ISSUED %0d",
               name, t, window, p[0], spent[0][t], p[1], spent[1][t]);
      window += Spacing;
    end

    // Let the final stores answer
    env.memory.latency_min = 20;
    env.memory.latency_max = 20;
    @(negedge env.vif.clk);
    foreach (env.memory.pending[i]) env.memory.pending[i].due = ksc_clock::cycle + 20;
    env.wait_done();
    repeat (2048) @(posedge env.vif.clk);
    monitoring = 0;
    check_trials();
  endtask

  function void check_trials();
    int last_window = first_window;
    bit both_at_boundary = 0;
    foreach (issued[0][w]) if (w > last_window) last_window = w;

    for (int s = 0; s < ScCount; s++) begin
      int low_seen = 0;
      int high_seen = 0;
      int low_confirm = 0;
      int high_confirm = 0;
      int total = 0;

      // Check each trial's issues against its retires, and that the next window issued again
      for (int t = 0; t < Trials - 1; t++) begin
        int w = window_of(gate_cycle[s][t]);
        int sum = issued[s][w] + issued[s][w + 1] + issued[s][w + 2];
        int retired = retires_between(s, gate_cycle[s][t] - 16, gate_cycle[s][t + 1] - 16);
        if (sum != retired)
          env.sb.fail($sformatf("sub-core %0d trial %0d: ISSUED adds up to %0d over its windows, %0d retired", s,
                                t, sum, retired));
        if (issued[s][w] == Budget && issued[s][w + 1] == 0)
          env.sb.fail($sformatf("sub-core %0d trial %0d: the window after the spent budget issued nothing", s, t));
        if (t > 0 && issued[s][w - 1] != 0)
          env.sb.fail($sformatf("sub-core %0d trial %0d: %0d issues in the window before the gate", s, t,
                                issued[s][w - 1]));
      end

      // Check the counters add up to the retires over the whole run
      for (int w = first_window; w <= last_window; w++) begin
        if (!issued[s].exists(w)) begin
          env.sb.fail($sformatf("ISSUED of window %0d was not read", w));
          continue;
        end
        total += issued[s][w];
      end
      if (total != retire_cycles[s].size())
        env.sb.fail($sformatf("sub-core %0d: ISSUED adds up to %0d, partition 0 retired %0d", s, total,
                              retire_cycles[s].size()));

      // Check the corner: at the last spending position the budget ends in the window, one cycle later not
      for (int t = Fixed; t < Trials; t++) begin
        if (gate_position[s][t] == low[s]) begin
          low_seen++;
          if (t >= Fixed + Bisect) low_confirm++;
          if (spent[s][t] != Budget)
            env.sb.fail($sformatf("sub-core %0d trial %0d: gate at %0d spent %0d, expected %0d", s, t, low[s],
                                  spent[s][t], Budget));
        end
        if (gate_position[s][t] == high[s]) begin
          high_seen++;
          if (t >= Fixed + Bisect) high_confirm++;
          if (spent[s][t] != Budget - 1)
            env.sb.fail($sformatf("sub-core %0d trial %0d: gate at %0d spent %0d, expected %0d", s, t, high[s],
                                  spent[s][t], Budget - 1));
        end
      end
      if (high[s] != low[s] + 1)
        env.sb.fail($sformatf("sub-core %0d: bisection ended with gate positions %0d and %0d", s, low[s], high[s]));
      if (low_confirm == 0 || high_confirm == 0)
        env.sb.fail($sformatf("sub-core %0d: the boundary was confirmed %0d times below and %0d above", s,
                              low_confirm, high_confirm));
      $display("BUDGET_ROLLOVER subcore=%0d budget=%0d last_spending_gate=%0d seen=%0d next_gate=%0d seen=%0d issued_total=%0d retired=%0d",
               s, Budget, low[s], low_seen, high[s], high_seen, total, retire_cycles[s].size());
    end

    // Check some window had both sub-cores' gates at their boundaries
    for (int t = Fixed + Bisect; t < Trials; t++)
      if (gate_position[0][t] inside {low[0], high[0]} && gate_position[1][t] inside {low[1], high[1]})
        both_at_boundary = 1;
    if (!both_at_boundary) env.sb.fail("no window had both sub-cores' budgets end at the window boundary");
  endfunction
endclass

// Kill of a partition holding collector units in both sub-cores and memory tags
class ksc_sc_kill_holding_test extends ksc_subcore_test;
  localparam int Rounds = 3;
  localparam int KillWarps = 2 * 8 + 2;

  // Offer launches per partition, so partition 0's work never waits behind partition 1's launches
  function new(ksc_env env);
    super.new("sc_kill_holding", env);
    env.launcher.spread = 1;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.memory.stall_percent = 0;
  endfunction

  virtual task configure();
    super.configure();
    env.enable(0);
    env.enable(1);
    watch_part[0] = 1;
    watch_part[1] = 1;
  endtask

  // Load 32 lines per instruction and read three registers of one bank
  function ksc_kernel holding_kernel(string name);
    ksc_kernel k = build(name, SHAPE_LOSSY, 16, 0, 0, 1);
    void'(k.words.pop_back());
    for (int n = 0; n < 30; n++) begin
      void'(k.add(ksc_asm::ldg(6 + n % 6, ksc_kernel_gen::RegStrided, 4 * (n % 64))));
      void'(k.add(same_bank_op(body_gen, 16)));
      void'(k.add(same_bank_op(body_gen, 16)));
      void'(k.add(ksc_asm::iadd(12 + n % 4, 6 + (n + 3) % 6, 13)));
    end
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  task read_reg(int part, bit [11:0] offset, output int value);
    word_t data;
    env.apb.read(part_reg(part, offset), data);
    value = data;
  endtask

  task kill_round(int round);
    ksc_launch_item items[$];
    ksc_launch_item item;
    int earlier = accepted_by_part[1];
    int started = rsb.started_in(1);
    int tags;
    int state;
    int waited = 0;
    int killing_reads = 0;
    int resident[ScCount];
    longint killed_before[ScCount];
    longint p0_before[ScCount];
    longint kill_cycle;
    done_status_e killed[$] = '{DONE_KILLED};

    for (int n = 0; n < KillWarps; n++) begin
      launch_kernel(holding_kernel($sformatf("hold_r%0d_%0d", round, n)), 1, 16, 1, item);
      items.push_back(item);
    end
    while (accepted_by_part[1] < earlier + KillWarps && waited < 20000) begin
      wait_cycles(2);
      waited += 2;
    end
    while (rsb.started_in(1) < started + 2 * 8 && waited < 20000) begin
      wait_cycles(2);
      waited += 2;
    end
    if (accepted_by_part[1] < earlier + KillWarps)
      env.sb.fail($sformatf("round %0d: %0d of %0d launches taken before the kill", round,
                            accepted_by_part[1] - earlier, KillWarps));

    // Kill at the quota, on the first tags, or with responses returning
    waited = 0;
    case (round)
      0: do begin
        read_reg(1, PartTags, tags);
        waited += 3;
      end while (tags < 16 && waited < 2000);
      1: do begin
        read_reg(1, PartTags, tags);
        waited += 3;
      end while (tags == 0 && waited < 2000);
      default: wait_cycles(420);
    endcase
    read_reg(1, PartTags, tags);
    for (int s = 0; s < ScCount; s++) begin
      resident[s] = resident_in(1, s);
      killed_before[s] = meter.killed_mem[s][1];
      p0_before[s] = meter.part_retires[s][0];
    end
    kill_cycle = ksc_clock::cycle;
    $display("[test] %s: round %0d, kill partition 1 at cycle %0d holding %0d tags, %0d and %0d warps resident, last retires at %0d and %0d",
             name, round, kill_cycle, tags, resident[0], resident[1], meter.last_retire[0][1],
             meter.last_retire[1][1]);
    if (tags == 0) env.sb.fail($sformatf("round %0d: partition 1 held no memory tag at the kill", round));
    for (int s = 0; s < ScCount; s++)
      if (resident[s] == 0)
        env.sb.fail($sformatf("round %0d: partition 1 had no warp in sub-core %0d at the kill", round, s));
    env.apb.write(part_reg(1, PartCmd), CmdKill);
    env.sb.cta_end(1);

    do begin
      read_reg(1, PartState, state);
      read_reg(1, PartTags, tags);
      if (state[2:0] == PART_KILLING) killing_reads++;
      if (state[2:0] == PART_DISABLED && tags != 0)
        env.sb.fail($sformatf("round %0d: DISABLED with %0d tags held", round, tags));
      if (!(state[2:0] inside {PART_KILLING, PART_DISABLED}))
        env.sb.fail($sformatf("round %0d: state %0d after the kill", round, state[2:0]));
    end while (state[2:0] != PART_DISABLED && ksc_clock::cycle - kill_cycle < 3000);
    wait_state(1, PART_DISABLED, 100, waited);
    $display("[test] %s: round %0d, DISABLED %0d cycles after the kill, %0d reads in KILLING, partition 0 retired %0d and %0d meanwhile, memory instructions retired killed %0d and %0d",
             name, round, ksc_clock::cycle - kill_cycle, killing_reads, meter.part_retires[0][0] - p0_before[0],
             meter.part_retires[1][0] - p0_before[1], meter.killed_mem[0][1] - killed_before[0],
             meter.killed_mem[1][1] - killed_before[1]);
    if (killing_reads == 0)
      env.sb.fail($sformatf("round %0d: KILLING never seen with tags held at the kill", round));
    for (int s = 0; s < ScCount; s++) begin
      if (meter.part_retires[s][0] == p0_before[s])
        env.sb.fail($sformatf("round %0d: partition 0 retired nothing in sub-core %0d during the kill", round, s));
      if (meter.killed_mem[s][1] == killed_before[s])
        env.sb.fail($sformatf("round %0d: no memory instruction of sub-core %0d was in flight at the kill", round, s));
    end

    wait_part_done(1, 5000, $sformatf("round %0d kill", round));
    foreach (items[i])
      if (rsb.final_status[items[i].launch.launch_id] != DONE_KILLED)
        env.sb.fail($sformatf("round %0d: launch %0d completed %s, expected DONE_KILLED", round,
                              items[i].launch.launch_id, rsb.final_status[items[i].launch.launch_id].name()));
    check_completions(1, killed, "kill");
    env.enable(1);
  endtask

  virtual task stimulus();
    fork
      keep_fed(0, SHAPE_ALU, 16, 400, 8);
    join_none
    for (int round = 0; round < Rounds; round++) kill_round(round);
    stop_feed = 1;
    $display("SUBCORE %s rounds=%0d killed_memory=%0d,%0d", name, Rounds, meter.killed_mem[0][1],
             meter.killed_mem[1][1]);
  endtask
endclass

// Scrub and verify double-bit errors on rows of a partition just killed, in each register file
class ksc_sc_dead_row_test extends ksc_subcore_test;
  function new(ksc_env env);
    super.new("sc_dead_row", env);
    env.memory.latency_max = 100;
  endfunction

  virtual task configure();
    super.configure();
    env.enable(0);
    env.apb.write(part_reg(1, PartCtrl), CtrlIrqEnable);
    env.enable(1);
    watch_part[0] = 1;
    watch_part[1] = 1;
  endtask

  task expect_unowned_only(int part, string what);
    part_state_e state;
    word_t fault;
    word_t unowned;
    read_state(part, state, fault);
    env.apb.read(RegUnowned, unowned);
    $display("[test] %s: %s, partition %0d state %s FAULT %08h UNOWNED %0h", name, what, part, state.name(),
             fault, unowned);
    if (fault != 0 || state != PART_DISABLED || !unowned[1] || env.vif.irq[part] !== 1'b0)
      env.sb.fail($sformatf("%s: partition %0d state %s FAULT %08h UNOWNED %0h irq %b, expected DISABLED, unowned and no flag",
                            what, part, state.name(), fault, unowned, env.vif.irq[part]));
  endtask

  virtual task stimulus();
    ksc_launch_item items[$];
    ksc_launch_item item;
    int latency;
    int waited;
    int found_after[ScCount];
    int verify_latency[ScCount];
    longint start;
    word_t unowned;
    word_t value;
    done_status_e killed[$] = '{DONE_KILLED, DONE_OK};
    fork
      keep_fed(0, SHAPE_NOISE, 16, 60, 6);
    join_none

    // Run partition 1 in both sub-cores and kill it
    for (int n = 0; n < 12; n++) begin
      launch_kernel(build($sformatf("p1_lossy_%0d", n), SHAPE_LOSSY, 16, 400, 0, 1), 1, 16, 1, item);
      items.push_back(item);
    end
    wait_started(items, 20000, "partition 1");
    $display("[test] %s: partition 1 has %0d and %0d warps resident", name, resident_in(1, 0), resident_in(1, 1));
    for (int s = 0; s < ScCount; s++)
      if (resident_in(1, s) == 0) env.sb.fail($sformatf("partition 1 has no warp in sub-core %0d at the kill", s));
    env.apb.write(part_reg(1, PartCmd), CmdKill);
    env.sb.cta_end(1);
    wait_state(1, PART_DISABLED, 3000, waited);
    env.apb.write(RegUnowned, 32'h3);

    // Inject with verify into a row its warps used, in each register file, and undo the flips after
    for (int s = 0; s < ScCount; s++) begin
      value = with_subcore(inject_rf(3, 33, 7, 2, 30, 1, 1), ScInjectRfSubcore, s);
      timed_unowned_write(RegInjectRf, value, latency, start);
      verify_latency[s] = latency;
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("verified injection into register file %0d on a killed partition reported unowned after %0d cycles",
                              s, latency));
      expect_unowned_only(1, $sformatf("verified injection into register file %0d after the kill", s));
      write_inject(value);
      wait_cycles(20);
      env.apb.write(RegUnowned, 32'h3);
    end

    // Leave a latent error for each register file's scrubber in turn, and remove it once found
    env.apb.write(RegScrubInterval, 16);
    for (int s = 0; s < ScCount; s++) begin
      value = with_subcore(inject_rf(2, 40 + s, 20, 11, 12, 1, 0), ScInjectRfSubcore, s);
      env.apb.read(RegUnowned, unowned);
      if (unowned[1]) env.sb.fail($sformatf("UNOWNED[1] set before the latent error in register file %0d", s));
      start = ksc_clock::cycle;
      write_inject(value);
      do env.apb.read(RegUnowned, unowned);
      while (!unowned[1] && ksc_clock::cycle - start < 3000);
      found_after[s] = ksc_clock::cycle - start;
      $display("[test] %s: scrubber of register file %0d reported the latent error after %0d cycles (pass 2,048)", name,
               s, found_after[s]);
      if (!unowned[1]) env.sb.fail($sformatf("the scrubber of register file %0d never reported the latent double-bit error", s));
      expect_unowned_only(1, $sformatf("scrub double-error in register file %0d on the killed partition's row", s));
      write_inject(value);
      wait_cycles(40);
      env.apb.write(RegUnowned, 32'h3);
    end
    check_completions(1, killed, "kill");
    stop_feed = 1;
    $display("SUBCORE %s verify_unowned=%0d,%0d scrub_found=%0d,%0d limit=%0d", name, verify_latency[0],
             verify_latency[1], found_after[0], found_after[1], FaultLimit);
  endtask
endclass

// ---------------------------------------------------------------------------------------------------------
// Launch distribution
// ---------------------------------------------------------------------------------------------------------

// Base of the distributor tests, with compute kernels of a chosen length
class ksc_sc_dist_test extends ksc_subcore_test;
  function new(string name, ksc_env env);
    super.new(name, env);
    env.watchdog_cycles = 400_000;
  endfunction

  task launch_compute(int part, int count, int length, int cta, string label, output ksc_launch_item items[$]);
    ksc_kernel kernels[$];
    for (int n = 0; n < count; n++) begin
      compute_length = length;
      kernels.push_back(compute_kernel($sformatf("%s_%0d", label, n)));
    end
    launch_cta(kernels, part, 16, cta, items);
  endtask

  // Launch a CTA of compute warps, one length per warp
  task launch_lengths(int part, int lengths[$], int cta, string label, output ksc_launch_item items[$]);
    ksc_kernel kernels[$];
    foreach (lengths[n]) begin
      compute_length = lengths[n];
      kernels.push_back(compute_kernel($sformatf("%s_%0d", label, n)));
    end
    launch_cta(kernels, part, 16, cta, items);
  endtask

  // Give the cycle of the n-th completion of a group, counting from 1, or -1 before it
  function longint nth_done_of(ksc_launch_item items[$], int n);
    longint cycles[$];
    foreach (items[i])
      if (meter.done_cycle.exists(items[i].launch.launch_id)) cycles.push_back(meter.done_cycle[items[i].launch.launch_id]);
    cycles.sort();
    return n >= 1 && n <= cycles.size() ? cycles[n - 1] : -1;
  endfunction

  // Wait until the port has taken a number of launches of a partition since a mark
  task wait_taken(int part, int unsigned mark, int count, int limit, string what);
    longint start = ksc_clock::cycle;
    while (accepted_by_part[part] - mark < count && ksc_clock::cycle - start < limit) wait_cycles(1);
    if (accepted_by_part[part] - mark < count)
      env.sb.fail($sformatf("%s: %0d of %0d launches taken within %0d cycles", what, accepted_by_part[part] - mark,
                            count, limit));
  endtask

  function longint first_retire_of(ksc_launch_item items[$]);
    longint first = -1;
    foreach (items[i]) begin
      ksc_warp_record rec = rsb.records[items[i].launch.launch_id];
      if (rec.model != null && (first < 0 || rec.first_retire_cycle < first)) first = rec.first_retire_cycle;
    end
    return first;
  endfunction

  function longint first_done_of(ksc_launch_item items[$]);
    longint first = -1;
    foreach (items[i])
      if (meter.done_cycle.exists(items[i].launch.launch_id) &&
          (first < 0 || meter.done_cycle[items[i].launch.launch_id] < first))
        first = meter.done_cycle[items[i].launch.launch_id];
    return first;
  endfunction

  function longint last_done_of(ksc_launch_item items[$]);
    longint last = -1;
    foreach (items[i])
      if (meter.done_cycle.exists(items[i].launch.launch_id) && meter.done_cycle[items[i].launch.launch_id] > last)
        last = meter.done_cycle[items[i].launch.launch_id];
    return last;
  endfunction

  // Drain an idle partition to DISABLED, so its slot owners can change
  task disable_idle(int part);
    int waited;
    env.apb.write(part_reg(part, PartCmd), CmdDrain);
    wait_state(part, PART_DISABLED, 200, waited);
  endtask
endclass

// A CTA placed while one sub-core's slots of the partition are full, first warps that wait for room, and
// placement by owned slots
class ksc_sc_dist_full_test extends ksc_sc_dist_test;
  localparam int Long = 1200;
  localparam int Medium = 400;
  localparam int Short = 40;
  localparam int Step = 100;
  int cases_met;

  function new(ksc_env env);
    super.new("sc_dist_full", env);
  endfunction

  virtual task configure();
    super.configure();
    env.enable(0);
    watch_part[0] = 1;
  endtask

  virtual task stimulus();
    ksc_launch_item a[$];
    ksc_launch_item b[$];
    ksc_launch_item c[$];
    ksc_launch_item d[$];
    ksc_launch_item e[$];
    ksc_launch_item f[$];
    ksc_launch_item g[$];
    ksc_launch_item h[$];
    ksc_launch_item c_short[$];
    bit [1:0] owner[NumSlots];
    int lengths[$];
    int unsigned mark;
    longint room_at;

    // Sub-core 0 full: a CTA of eight takes it on the tie, then a CTA of three must run in sub-core 1
    launch_compute(0, 8, Long, 1, "fill_a", a);
    wait_started(a, 5000, "CTA A");
    expect_group(a, 0, "CTA A of 8 warps with both sub-cores free");
    launch_compute(0, 3, Short, 2, "beside_b", b);
    wait_group_done(b, 20000, "CTA B");
    expect_group(b, 1, "CTA B of 3 warps while sub-core 0's slots of the partition are full");
    if (done_of(a) != 0)
      env.sb.fail($sformatf("CTA B finished only after %0d warps of CTA A had completed", done_of(a)));
    else cases_met++;
    wait_group_done(a, 60000, "CTA A");

    // Fill both sub-cores. C's first warp is short, so sub-core 0 soon has one free slot, and D's first two
    // warps end long before C's others, so sub-core 1 is the first with room for two warps.
    lengths = '{Short, Long, Long, Long, Long, Long, Long, Long};
    launch_lengths(0, lengths, 3, "fill_c", c);
    wait_started(c, 5000, "CTA C");
    lengths = '{Medium, Medium, Long, Long, Long, Long, Long, Long};
    launch_lengths(0, lengths, 4, "fill_d", d);
    wait_started(d, 5000, "CTA D");
    expect_group(c, 0, "CTA C of 8 warps with both sub-cores free");
    expect_group(d, 1, "CTA D of 8 warps while sub-core 0 is full");
    c_short.push_back(c[0]);
    wait_group_done(c_short, 20000, "short warp of CTA C");

    // Both sub-cores without room: E waits at the head of the distributor queue for sub-core 1
    mark = accepted_by_part[0];
    launch_compute(0, 2, Short, 5, "wait_e", e);
    wait_taken(0, mark, 2, 200, "CTA E");
    $display("[test] %s: CTA E taken with %0d and %0d warps of CTAs C and D completed", name, done_of(c), done_of(d));
    if (done_of(c) != 1 || done_of(d) != 0)
      env.sb.fail($sformatf("CTA E was taken with %0d warps of C and %0d of D completed, expected 1 and 0, so the case was not reached",
                            done_of(c), done_of(d)));
    wait_group_done(e, 60000, "CTA E");
    expect_group(e, 1, "CTA E of 2 warps, sub-core 1 the first with two free slots");
    room_at = nth_done_of(d, 2);
    if (room_at < 0 || first_retire_of(e) < room_at)
      env.sb.fail($sformatf("CTA E retired at %0d, before the second warp of CTA D completed at %0d", first_retire_of(e),
                            room_at));
    else if (nth_done_of(c, 2) >= 0 && nth_done_of(c, 2) < room_at)
      env.sb.fail($sformatf("a second warp of CTA C completed at %0d, before D's second at %0d, so sub-core 0 had room first",
                            nth_done_of(c, 2), room_at));
    else cases_met++;
    wait_group_done(c, 60000, "CTA C");
    wait_group_done(d, 60000, "CTA D");

    // Sub-core 1 owns only four slots of partition 0. A CTA of six waits at the head for six free slots in
    // sub-core 0, F's warps ending one by one, and the CTA of three behind it, placed on sub-core 1, enters
    // only after it.
    disable_idle(0);
    foreach (owner[s]) owner[s] = s < 4 ? 2'd0 : s < 8 ? 2'd1 : 2'(s / 8);
    env.set_subcore_slot_owners(1, owner);
    env.apb.check(RegSlotOwner2, 32'h5555_5500);
    env.enable(0);
    lengths.delete();
    for (int n = 0; n < 8; n++) lengths.push_back(Long - Step * (7 - n));
    launch_lengths(0, lengths, 6, "fill_f", f);
    wait_started(f, 5000, "CTA F");
    launch_compute(0, 6, 200, 7, "owned_g", g);
    launch_compute(0, 3, Short, 0, "behind_h", h);
    wait_group_done(h, 80000, "CTA H");
    wait_group_done(g, 80000, "CTA G");
    expect_group(f, 0, "CTA F of 8 warps, sub-core 1 owning 4 slots");
    expect_group(g, 0, "CTA G of 6 warps, which only sub-core 0 owns slots for, while it is full");
    expect_group(h, 1, "CTA H of 3 warps behind CTA G");
    room_at = nth_done_of(f, 6);
    $display("[test] %s: CTA F completions at %0d (first) and %0d (sixth), CTA G first retire %0d, CTA H %0d", name,
             nth_done_of(f, 1), room_at, first_retire_of(g), first_retire_of(h));
    if (room_at < 0 || first_retire_of(g) < room_at)
      env.sb.fail($sformatf("CTA G retired at %0d, before sub-core 0 had six free slots at F's sixth completion at %0d",
                            first_retire_of(g), room_at));
    else cases_met++;
    if (room_at < 0 || first_retire_of(h) < room_at)
      env.sb.fail($sformatf("CTA H retired at %0d in sub-core 1, before CTA G, accepted ahead of it, had room in sub-core 0 at %0d",
                            first_retire_of(h), room_at));
    else cases_met++;
    $display("SUBCORE %s cases=%0d/4", name, cases_met);
  endtask
endclass

// Launches taken while every slot of the partition is full: the head of the distributor queue waits for
// room, so only the queue's two places fill
class ksc_sc_dist_queue_test extends ksc_sc_dist_test;
  localparam int Long = 1200;
  localparam int Expected = 2;

  function new(ksc_env env);
    super.new("sc_dist_queue", env);
  endfunction

  virtual task configure();
    super.configure();
    env.enable(0);
    watch_part[0] = 1;
  endtask

  virtual task stimulus();
    ksc_launch_item fill[ScCount][$];
    ksc_launch_item extra[$];
    ksc_launch_item items[$];
    int extra_ctas[$] = '{0, 3, 4, 5, 6, 7};
    int taken_before;
    int taken;
    for (int c = 0; c < ScCount; c++) begin
      launch_compute(0, 8, Long, 1 + c, $sformatf("fill_%0d", c), fill[c]);
      wait_started(fill[c], 5000, $sformatf("CTA %0d", 1 + c));
    end
    expect_group(fill[0], 0, "first CTA of 8 warps");
    expect_group(fill[1], 1, "second CTA of 8 warps");

    // Offer more single-warp CTAs than the queue holds, each with an index not in use
    taken_before = accepted_by_part[0];
    foreach (extra_ctas[n]) begin
      launch_compute(0, 1, 40, extra_ctas[n], $sformatf("extra_%0d", n), items);
      extra = {extra, items};
    end
    wait_cycles(3000);
    taken = accepted_by_part[0] - taken_before;
    $display("SUBCORE %s taken_while_full=%0d expected=%0d completions_meanwhile=%0d", name, taken, Expected,
             done_of(fill[0]) + done_of(fill[1]));
    if (done_of(fill[0]) + done_of(fill[1]) != 0)
      env.sb.fail("a warp of the full sub-cores completed during the count, so the count does not apply");
    else if (taken != Expected)
      env.sb.fail($sformatf("%0d launches taken while all 16 slots of the partition were full, expected %0d", taken,
                            Expected));
    env.wait_done();
    foreach (extra[i]) check_status(extra[i], DONE_OK);

    // Check each extra warp started only after a slot of its sub-core had freed
    foreach (extra[i]) begin
      ksc_launch_item one[$];
      int s = subcore_of(extra[i]);
      one.push_back(extra[i]);
      if (s < 0 || s >= ScCount) continue;
      if (first_retire_of(one) < first_done_of(fill[s]))
        env.sb.fail($sformatf("launch %0d retired at %0d in sub-core %0d, before its first slot freed at %0d",
                              extra[i].launch.launch_id, first_retire_of(one), s, first_done_of(fill[s])));
    end
  endtask
endclass

// CTAs that no sub-core holds whole complete REJECTED from the distributor
class ksc_sc_dist_reject_test extends ksc_sc_dist_test;
  ksc_launch_item rejects[$];
  ksc_launch_item slot_rejects[$];

  function new(ksc_env env);
    super.new("sc_dist_reject", env);
  endfunction

  virtual task configure();
    bit [1:0] owner[ScCount][NumSlots];
    super.configure();

    // Partition 0 owns 8 slots in sub-core 0 and 10 in sub-core 1, partition 3 none
    foreach (owner[c, s]) owner[c][s] = s < 8 ? 2'd0 : s < 16 ? 2'd1 : 2'd2;
    owner[1][8] = 2'd0;
    owner[1][9] = 2'd0;
    env.set_subcore_slot_owners(0, owner[0]);
    env.set_subcore_slot_owners(1, owner[1]);
    env.apb.check(RegSlotOwner0, 32'h5555_0000);
    env.apb.check(RegSlotOwner1, 32'hAAAA_AAAA);
    env.apb.check(RegSlotOwner2, 32'h5550_0000);
    env.apb.check(RegSlotOwner3, 32'hAAAA_AAAA);
    env.set_region(3, 60, 64);
    env.set_region(1, 24, 28);
    env.set_region(2, 28, 60);
    env.set_region(0, 0, 24);
    foreach (owner[c]) $display("[test] %s: sub-core %0d owns %0d/%0d/%0d/%0d slots for the partitions", name, c,
                                env.sb.owned_slots(0, c), env.sb.owned_slots(1, c), env.sb.owned_slots(2, c),
                                env.sb.owned_slots(3, c));
    for (int p = 0; p < NumParts; p++) if (p != 1) begin
      env.enable(p);
      watch_part[p] = 1;
    end
  endtask

  // Launch a first warp that the distributor must reject
  task launch_reject(int part, int cta, int cta_warps);
    ksc_launch_item item = env.make_launch(null, part, 8);
    item.launch.cta = cta;
    item.launch.cta_warps = cta_warps;
    rsb.launched_by_part[part]++;
    env.launch(item);
    rejects.push_back(item);
    $display("[test] %s: %s, expected REJECTED by the distributor", name, item.describe());
  endtask

  virtual task stimulus();
    ksc_launch_item single[$];
    ksc_launch_item ten[$];
    ksc_launch_item nine[$];
    ksc_launch_item single_a[$];
    ksc_launch_item single_b[$];
    ksc_launch_item wide[$];
    ksc_launch_item items[$];
    ksc_launch_item item;

    // Eleven warps fit neither sub-core, also for its later warps, which start no CTA
    for (int n = 0; n < 3; n++) launch_reject(0, 1, 11);
    launch_compute(0, 1, 40, 2, "single_a", single_a);
    single = {single, single_a};
    launch_compute(0, 10, 80, 3, "ten", ten);
    launch_reject(0, 4, 63);
    launch_reject(3, 0, 1);

    // A CTA of zero warps is the slot manager's rejection
    item = env.make_launch(null, 0, 8);
    item.launch.cta = 5;
    item.launch.cta_warps = 0;
    rsb.launched_by_part[0]++;
    env.launch(item);
    slot_rejects.push_back(item);
    for (int n = 0; n < 16; n++) begin
      ksc_kernel kernels[$];
      compute_length = 60;
      kernels.push_back(compute_kernel($sformatf("wide_%0d", n)));
      launch_cta(kernels, 2, 16, 0, items, '1, 16);
      wide = {wide, items};
    end
    launch_reject(2, 1, 17);
    launch_compute(0, 9, 80, 6, "nine", nine);

    // Two single warps after the nine, which fill sub-core 1, so sub-core 0 has more free slots
    for (int n = 0; n < 2; n++) begin
      launch_compute(0, 1, 40, n == 0 ? 7 : 0, $sformatf("single_b%0d", n), items);
      single = {single, items};
      single_b = {single_b, items};
    end
    env.wait_done();

    // Check the distributor's rejections field by field, and the placements by owned slots
    foreach (rejects[i]) begin
      int id = rejects[i].launch.launch_id;
      done_t d;
      if (!rejects[i].expect_dist_reject)
        env.sb.fail($sformatf("launch %0d: the scoreboard does not predict the distributor's rejection", id));
      if (!meter.done_of.exists(id)) begin
        env.sb.fail($sformatf("launch %0d never completed", id));
        continue;
      end
      d = meter.done_of[id];
      if (d.status != DONE_REJECTED || d.subcore != 0 || d.slot != 0 || d.cause != TRAP_NONE || d.pc != 0 ||
          d.part != rejects[i].launch.part)
        env.sb.fail($sformatf("launch %0d: completion %s part %0d sub-core %0d slot %0d cause %s pc %08h, expected REJECTED part %0d 0/0/TRAP_NONE/0",
                              id, d.status.name(), d.part, d.subcore, d.slot, d.cause.name(), d.pc,
                              rejects[i].launch.part));
    end
    foreach (slot_rejects[i])
      if (rsb.final_status[slot_rejects[i].launch.launch_id] != DONE_REJECTED)
        env.sb.fail($sformatf("launch %0d with cta_warps 0 completed %s", slot_rejects[i].launch.launch_id,
                              rsb.final_status[slot_rejects[i].launch.launch_id].name()));
    foreach (single[i]) check_status(single[i], DONE_OK);
    expect_group(ten, 1, "CTA of 10 warps, only sub-core 1 owns 10 slots");
    expect_group(nine, 1, "CTA of 9 warps, only sub-core 1 owns 9 slots");
    expect_group(wide, 0, "CTA of 16 warps of partition 2 (tie)");
    expect_group(single_a, 1, "single warp with 8 and 10 free slots");
    foreach (single_b[i]) begin
      ksc_launch_item one[$];
      one.push_back(single_b[i]);
      expect_group(one, 0, $sformatf("single warp %0d after the CTA of 9 warps", i));
    end
    $display("SUBCORE %s distributor_rejects=%0d predicted=%0d placed=%0d", name, rejects.size(), env.sb.dist_rejects,
             ten.size() + nine.size() + wide.size());
  endtask
endclass

// Later warps of a CTA follow the first to its sub-core, and its barriers pass
class ksc_sc_dist_follow_test extends ksc_sc_dist_test;
  localparam word_t ExchangeBase = 32'h3000_0000;

  typedef struct {
    int        warps;
    bit [15:0] ids[8];
  } cta_t;

  cta_t ctas[$];

  function new(ksc_env env);
    super.new("sc_dist_follow", env);
    env.memory.latency_min = 20;
    env.memory.latency_max = 150;
  endfunction

  virtual task configure();
    super.configure();
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // Store a value per lane, wait at the barrier, load the next warp's value and store it again
  function ksc_kernel exchange_kernel(string name, int warps, word_t exchange);
    ksc_kernel k = new(name, next_code());
    void'(k.add(ksc_asm::s2r(1, SR_ARG)));
    void'(k.add(ksc_asm::s2r(2, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 2, 2)));
    void'(k.add(ksc_asm::iaddi(3, 1, 1)));
    void'(k.add(ksc_asm::ri(OP_LOP, 3, 3, warps - 1, LOP_AND)));
    void'(k.add(ksc_asm::shli(4, 1, 7)));
    void'(k.add(ksc_asm::iadd(4, 4, 2)));
    void'(k.add(ksc_asm::iaddi(4, 4, exchange)));
    void'(k.add(ksc_asm::shli(5, 3, 7)));
    void'(k.add(ksc_asm::iadd(5, 5, 2)));
    void'(k.add(ksc_asm::iaddi(5, 5, exchange)));
    void'(k.add(ksc_asm::s2r(6, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::imad(6, 6, 2, 1)));
    void'(k.add(ksc_asm::stg(4, 0, 6)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(ksc_asm::ldg(7, 5, 0)));
    void'(k.add(ksc_asm::stg(4, 32'h1000, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function word_t exchange_base(int index);
    return ExchangeBase + 32'h0001_0000 * index;
  endfunction

  // Give a warp of a barrier CTA, recording its launch ID
  function ksc_launch_item cta_warp(int index, int cta, int w);
    ksc_kernel k = exchange_kernel($sformatf("cta%0d_%0d_warp%0d", index, cta, w), ctas[index].warps,
                                   exchange_base(index));
    ksc_launch_item item = env.make_launch(k, 0, 8, '1, w);
    item.launch.cta = cta;
    item.launch.cta_warps = ctas[index].warps;
    ctas[index].ids[w] = item.launch.launch_id;
    return item;
  endfunction

  function int new_cta(int warps);
    cta_t record;
    record.warps = warps;
    ctas.push_back(record);
    return ctas.size() - 1;
  endfunction

  task send(ksc_launch_item item, ref ksc_launch_item group[$]);
    rsb.launched_by_part[0]++;
    env.launch(item);
    group.push_back(item);
  endtask

  function void check_exchange();
    int checked = 0;
    foreach (ctas[c])
      for (int w = 0; w < ctas[c].warps; w++) begin
        int n = (w + 1) % ctas[c].warps;
        for (int lane = 0; lane < WarpSize; lane++) begin
          word_t addr = exchange_base(c) + 32'h1000 + 128 * w + 4 * lane;
          word_t want = word_t'(ctas[c].ids[n]) * (4 * lane) + n;
          word_t got = env.mem.read(0, 0, addr);
          checked++;
          if (got != want)
            env.sb.fail($sformatf("CTA record %0d warp %0d lane %0d read %08h across the barrier, expected %08h", c,
                                  w, lane, got, want));
        end
      end
    $display("[test] %s: %0d exchanged words checked against the neighbours' stores", name, checked);
  endfunction

  virtual task stimulus();
    ksc_launch_item x[$];
    ksc_launch_item y[$];
    ksc_launch_item z[$];
    ksc_launch_item groups[4][$];
    ksc_launch_item pair[2][$];
    int ix;
    int iz;
    int index[4];
    int ctas_of[4] = '{0, 1, 3, 4};
    int expected_of[4] = '{0, 1, 0, 1};

    // X of four warps, then a single-warp CTA and a CTA of two while X is resident. Each later warp of X
    // meets a sub-core 1 with more free slots, and must still follow X0.
    ix = new_cta(4);
    iz = new_cta(2);
    for (int w = 0; w < 4; w++) send(cta_warp(ix, 2, w), x);
    begin
      ksc_kernel kernels[$];
      compute_length = 600;
      kernels.push_back(compute_kernel("single_y"));
      launch_cta(kernels, 0, 16, 5, y);
    end
    for (int w = 0; w < 2; w++) send(cta_warp(iz, 6, w), z);
    env.wait_done();
    expect_group(x, 0, "CTA X of 4 warps, placed first");
    expect_group(y, 1, "single warp Y after X");
    expect_group(z, 1, "CTA Z of 2 warps after Y");

    // Four CTAs of four warps, one after another, the third on the tie of four free slots
    foreach (index[c]) index[c] = new_cta(4);
    for (int c = 0; c < 4; c++)
      for (int w = 0; w < 4; w++) send(cta_warp(index[c], ctas_of[c], w), groups[c]);
    env.wait_done();
    for (int c = 0; c < 4; c++) expect_group(groups[c], expected_of[c], $sformatf("CTA %0d of four", ctas_of[c]));

    // Two CTAs of eight warps, one after another
    index[0] = new_cta(8);
    index[1] = new_cta(8);
    for (int c = 0; c < 2; c++)
      for (int w = 0; w < 8; w++) send(cta_warp(index[c], c == 0 ? 7 : 2, w), pair[c]);
    env.wait_done();
    expect_group(pair[0], 0, "first CTA of 8 warps");
    expect_group(pair[1], 1, "second CTA of 8 warps");
    $display("SUBCORE %s ctas=%0d retires=%0d,%0d", name, ctas.size() + 1, meter.part_retires[0][0],
             meter.part_retires[1][0]);
  endtask

  virtual task run();
    super.run();
    check_exchange();
  endtask
endclass

// A kill or halt while the partition's memory queues in both sub-cores are full, then loads in both
class ksc_sc_dist_kill_full_test extends ksc_subcore_test;
  localparam int Rounds = 4;
  localparam int Victim = 1;
  int killed_round[Rounds][ScCount];

  function new(ksc_env env);
    super.new("sc_dist_kill_full", env);
    iterations = 20;
    env.memory.latency_min = 1;
    env.memory.latency_max = 4;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
    expect_faults(Victim);
  endfunction

  virtual task configure();
    super.configure();
    env.apb.write(part_reg(Victim, PartCtrl), CtrlIrqEnable);
    for (int p = 0; p < 3; p++) env.enable(p);
    watch_part[0] = 1;
    watch_part[2] = 1;
  endtask

  task stop_partition(int round);
    ksc_launch_item items[$];
    ksc_launch_item item;
    done_status_e   ended[$] = '{DONE_KILLED, DONE_FAULTED};
    longint         mark[ScCount];
    int             waited;
    int             latency;
    int             total = 0;
    bit             halt = round % 2 == 1;
    int             target = round == 1 ? 1 : 0;
    word_t          state;

    // Four warps of back-to-back loads per sub-core, as many as the region holds in each
    for (int n = 0; n < 4 * ScCount; n++) begin
      launch_mem(Victim, MEM_KERNEL_LOSSY, item);
      items.push_back(item);
    end
    wait_started(items, 20000, $sformatf("round %0d", round));
    for (int s = 0; s < ScCount; s++) begin
      mark[s] = meter.killed_mem[s][Victim];
      if (resident_in(Victim, s) == 0)
        env.sb.fail($sformatf("round %0d: partition %0d has no warp in sub-core %0d", round, Victim, s));
    end
    env.memory.stall_percent = 100;
    wait_cycles(150 + 7 * round);
    $display("[test] %s: round %0d, %s partition %0d with its requests held, %0d and %0d warps resident, %0d memory requests pending",
             name, round, halt ? $sformatf("halt through register file %0d", target) : "kill", Victim,
             resident_in(Victim, 0), resident_in(Victim, 1), env.memory.pending.size());
    if (halt) begin
      timed_fault_write(RegInjectRf, with_subcore(inject_rf(round % NumBanks, 40 + round, round, 3, 17, 1, 1),
                                                  ScInjectRfSubcore, target), Victim, FAULT_ECC_DOUBLE, latency);
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("injection shown after %0d cycles, limit %0d", latency, FaultLimit));
      env.apb.read(part_reg(Victim, PartState), state);
      if (state[ScStateFaultSubcore] != target[0] || env.vif.fault_status[Victim].fault_subcore != target[0])
        env.sb.fail($sformatf("round %0d: STATE %08h and fault_status_o sub-core %0d, expected sub-core %0d", round,
                              state, env.vif.fault_status[Victim].fault_subcore, target));
    end else begin
      env.apb.write(part_reg(Victim, PartCmd), CmdKill);
    end
    env.sb.cta_end(Victim);
    wait_cycles(40);
    env.memory.stall_percent = 0;
    if (halt) begin
      wait_state(Victim, PART_HALTED, 5000, waited);
      env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    end
    wait_state(Victim, PART_DISABLED, 5000, waited);
    wait_part_done(Victim, 2000, "stop");
    check_completions(Victim, ended, halt ? "halt" : "kill");
    for (int s = 0; s < ScCount; s++) begin
      killed_round[round][s] = meter.killed_mem[s][Victim] - mark[s];
      total += killed_round[round][s];
      if (killed_round[round][s] < MemCredits)
        env.sb.fail($sformatf("round %0d: %0d memory instructions of sub-core %0d retired KILLED, expected its %0d queue places",
                              round, killed_round[round][s], s, MemCredits));
    end
    $display("[test] %s: round %0d, %0d and %0d memory instructions retired KILLED", name, round,
             killed_round[round][0], killed_round[round][1]);
    if (total < ScCount * MemCredits + 1)
      env.sb.fail($sformatf("round %0d: %0d memory instructions retired KILLED, expected at least %0d queued or sent",
                            round, total, ScCount * MemCredits + 1));
  endtask

  // Run loads to completion in both sub-cores after the enable, which needs every credit back
  task run_again(int round);
    ksc_launch_item items[$];
    ksc_launch_item item;
    longint mark[ScCount];
    for (int s = 0; s < ScCount; s++) mark[s] = meter.mem_retired[s][Victim];
    env.enable(Victim);
    for (int n = 0; n < 4 * ScCount; n++) begin
      launch_mem(Victim, MEM_KERNEL_LOADS, item);
      items.push_back(item);
    end
    wait_part_done(Victim, 30000, $sformatf("round %0d after the enable", round));
    foreach (items[i]) check_status(items[i], DONE_OK);
    for (int s = 0; s < ScCount; s++)
      if (meter.mem_retired[s][Victim] == mark[s])
        env.sb.fail($sformatf("round %0d: no load of partition %0d completed in sub-core %0d after the enable", round,
                              Victim, s));
    $display("[test] %s: round %0d, after the enable %0d and %0d memory instructions completed", name, round,
             meter.mem_retired[0][Victim] - mark[0], meter.mem_retired[1][Victim] - mark[1]);
  endtask

  virtual task stimulus();
    fork
      keep_mem(0, MEM_KERNEL_MIXED, 6);
      keep_resident(0, '{KERNEL_COMPUTE}, 4);
      keep_mem(2, MEM_KERNEL_LOADS, 8);
    join_none
    wait_cycles(300);
    for (int round = 0; round < Rounds; round++) begin
      stop_partition(round);
      run_again(round);
    end
    stop_feed = 1;
    $display("SUBCORE %s rounds=%0d killed=%0d/%0d,%0d/%0d,%0d/%0d,%0d/%0d", name, Rounds, killed_round[0][0],
             killed_round[0][1], killed_round[1][0], killed_round[1][1], killed_round[2][0], killed_round[2][1],
             killed_round[3][0], killed_round[3][1]);
  endtask
endclass

// A core reset while both sub-cores are busy, then a full run
class ksc_sc_dist_reset_test extends ksc_subcore_test;
  longint mark[ScCount];

  function new(ksc_env env);
    super.new("sc_dist_reset", env);
    env.memory.latency_min = 1;
    env.memory.latency_max = 400;
    env.icache.latency_max = 60;
    env.memory.keep_over_reset = 1;
    env.icache.keep_over_reset = 1;
  endfunction

  virtual task configure();
    super.configure();
    for (int p = 0; p < NumParts; p++) begin
      env.enable(p);
      watch_part[p] = 1;
    end
  endtask

  // Check every partition has a warp in both sub-cores and both fetch ports and the memory are busy
  function bit busy_everywhere();
    for (int p = 0; p < NumParts; p++)
      for (int s = 0; s < ScCount; s++) if (resident_in(p, s) == 0) return 0;
    for (int s = 0; s < ScCount; s++) if (env.icache.pending[s].size() == 0) return 0;
    return env.memory.pending.size() > 0;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    longint start;
    fork
      keep_fed(0, SHAPE_NOISE, 16, 200, 6);
      keep_fed(1, SHAPE_ALU, 16, 300, 6);
      keep_fed(2, SHAPE_CONFLICT, 16, 240, 6);
      keep_fed(3, SHAPE_NOISE_FMA, 16, 200, 6);
    join_none
    wait_cycles(3000);
    start = ksc_clock::cycle;
    while (!busy_everywhere() && ksc_clock::cycle - start < 20000) wait_cycles(1);
    if (!busy_everywhere())
      env.sb.fail("no cycle had every partition in both sub-cores with fetches and memory requests outstanding");

    // Reset between clock edges with the traffic running
    stop_feed = 1;
    while (env.launcher.todo.try_get(item) != 0)
      ;
    $display("[test] %s: core reset at cycle %0d, resident %0d/%0d %0d/%0d %0d/%0d %0d/%0d, %0d memory and %0d and %0d fetch requests outstanding",
             name, ksc_clock::cycle, resident_in(0, 0), resident_in(0, 1), resident_in(1, 0), resident_in(1, 1),
             resident_in(2, 0), resident_in(2, 1), resident_in(3, 0), resident_in(3, 1), env.memory.pending.size(),
             env.icache.pending[0].size(), env.icache.pending[1].size());
    #3 env.vif.rst_n = 0;
    wait_cycles(3);
    env.sb.abandon_all();
    env.model_mem.copy_from(env.mem);
    env.reset($urandom_range(2, 20));
    env.wait_init();
    for (int s = 0; s < ScCount; s++) mark[s] = meter.retires_of(s);
    configure();

    // Run kernels on every partition to completion
    stop_feed = 0;
    launch_shape(0, SHAPE_NOISE, 16, 200, 12);
    launch_shape(1, SHAPE_ALU, 16, 300, 12);
    launch_shape(2, SHAPE_CONFLICT, 16, 240, 12);
    launch_shape(3, SHAPE_NOISE_FMA, 16, 200, 12);
  endtask

  virtual task run();
    super.run();
    for (int s = 0; s < ScCount; s++)
      if (meter.retires_of(s) == mark[s])
        env.sb.fail($sformatf("sub-core %0d retired nothing after the reset", s));
    $display("SUBCORE %s retires_after_reset=%0d,%0d completed=%0d", name, meter.retires_of(0) - mark[0],
             meter.retires_of(1) - mark[1], env.sb.completed);
  endtask
endclass

// ---------------------------------------------------------------------------------------------------------
// Targets
// ---------------------------------------------------------------------------------------------------------

// Partition 0 issues per window in each sub-core while partitions 1 to 3 flood both sub-cores
class ksc_sc_isolation_test extends ksc_subcore_test;
  string variant;
  int    level[NumParts] = '{3, 0, 0, 0};
  bit    enforce = 1;
  int    starve_limit = 64;
  int    p0_length = 760;
  int    noise_depth = 12;
  int    solo_seen[$];
  int    busy_seen[$];

  function new(ksc_env env, string name, string variant);
    super.new(name, env);
    this.variant = variant;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
    if (variant == "equal") begin
      level = '{0, 0, 0, 0};
      enforce = 0;
      starve_limit = 0;
    end
    void'($value$plusargs("NOISE_DEPTH=%d", noise_depth));
  endfunction

  virtual task configure();
    super.configure();
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    for (int p = 0; p < NumParts; p++) env.apb.write(part_reg(p, PartCtrl), level[p]);
    if (starve_limit > 0) begin
      env.apb.write(part_reg(0, PartCtrl), level[0] | CtrlIrqEnable);
      env.apb.write(part_reg(0, PartStarveLimit), starve_limit);
      watch_part[0] = 1;
    end
    env.enable(0);
    $display("[test] %s: levels %0d %0d %0d %0d, budgets 256, CU_MIN 3 1 1 1, memory latency %0d", name, level[0],
             level[1], level[2], level[3], env.memory.latency_min);
  endtask

  virtual task stimulus();
    ksc_launch_item p0[ScCount][$];
    ksc_launch_item item;
    longint loaded_start[ScCount][NumParts];

    // Eight ALU warps of partition 0 in each sub-core, one CTA each
    for (int c = 0; c < ScCount; c++)
      for (int w = 0; w < 8; w++) begin
        launch_shape_cta(0, SHAPE_ALU, 16, p0_length, 1 + c, 8, item);
        p0[c].push_back(item);
      end
    wait_started(p0[0], 5000, "partition 0, first CTA");
    wait_started(p0[1], 5000, "partition 0, second CTA");
    expect_group(p0[0], 0, "partition 0, first CTA of 8");
    expect_group(p0[1], 1, "partition 0, second CTA of 8");
    wait_cycles(1024);
    measure_both(4, 4'b0001, "solo", solo_seen);

    // Flood both sub-cores with divergent 32-line loads, bank conflicts and same-bank reads
    for (int p = 1; p < NumParts; p++) env.enable(p);
    fork
      keep_fed(1, SHAPE_NOISE, 16, 40, noise_depth);
      keep_fed(2, SHAPE_CONFLICT, 16, 240, noise_depth);
      keep_fed(3, SHAPE_SAME_BANK, 16, 240, noise_depth);
    join_none
    wait_cycles(2048);
    loaded_start = meter.part_retires;
    measure_both(8, 4'b1111, "loaded", busy_seen);
    for (int s = 0; s < ScCount; s++) begin
      if (resident_in(0, s) == 0)
        env.sb.fail($sformatf("partition 0 had no warp left in sub-core %0d at the end of the loaded windows", s));
      for (int p = 1; p < NumParts; p++) begin
        $display("[test] %s: sub-core %0d, partition %0d retired %0d in the loaded windows", name, s, p,
                 meter.part_retires[s][p] - loaded_start[s][p]);
        if (meter.part_retires[s][p] == loaded_start[s][p])
          env.sb.fail($sformatf("partition %0d retired nothing in sub-core %0d while partition 0 was measured", p, s));
      end
    end
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    for (int s = 0; s < ScCount; s++) begin
      for (int p = 1; p < NumParts; p++) env.window.show(p, busy_seen[0], busy_seen[$], s);
      void'(env.window.isolation_figure(0, solo_seen, busy_seen, {"subcore_", variant}, env.sb, enforce, 250, 0.98,
                                        s));
    end
  endtask
endclass

// Warp instructions per cycle in each sub-core on the random ALU and FMA mix, 24 warps in each
class ksc_sc_throughput_test extends ksc_throughput_test;
  real            target_each = 0.8;
  real            target_all = 1.6;
  int             per_subcore = 24;
  real            ipc_of[ScCount];
  real            ipc_all;
  ksc_launch_item items[ScCount][$];

  function new(ksc_env env);
    super.new(env);
    name = "sc_throughput";
    warps = ScCount * per_subcore;
  endfunction

  virtual task configure();
    ksc_subcore_util::require_two(env);
    super.configure();
    env.apb.check(RegSlotOwner2, 32'h0000_0000);
    env.apb.check(RegSlotOwner3, 32'hFFFF_0000);
  endtask

  // Launch the warps as one CTA of 24 per sub-core, the second placed where the first left room
  task launch_groups(ksc_kernel kernels[$]);
    foreach (kernels[w]) begin
      ksc_launch_item item = env.make_launch(kernels[w], 0, reg_min);
      item.launch.cta = w / per_subcore;
      item.launch.cta_warps = per_subcore;
      env.launch(item);
      items[w / per_subcore].push_back(item);
    end
  endtask

  function ksc_kernel make_kernel(int w);
    return gen.generate_kernel($sformatf("random_%0d", w), 32'h0001_0000 * (w + 1), reg_min);
  endfunction

  virtual task stimulus();
    ksc_kernel kernels[$];
    fork
      measure_both();
    join_none
    for (int w = 0; w < warps; w++) kernels.push_back(make_kernel(w));
    launch_groups(kernels);
  endtask

  // Count retires of each sub-core from the cycle the last launch is accepted to the first completion
  task measure_both();
    longint start_cycle;
    longint start_retires[ScCount];
    longint cycles;
    while (env.launcher.accepted_count < warps && env.sb.completed == 0) @(posedge env.vif.clk);
    start_cycle = ksc_clock::cycle;
    for (int s = 0; s < ScCount; s++) start_retires[s] = env.monitor.retires_of[s];
    if (env.sb.completed != 0) env.sb.fail($sformatf("a warp completed before all %0d were launched", warps));
    while (env.sb.completed == 0) @(posedge env.vif.clk);
    cycles = ksc_clock::cycle - start_cycle;
    ipc_all = 0;
    for (int s = 0; s < ScCount; s++) begin
      ipc_of[s] = real'(env.monitor.retires_of[s] - start_retires[s]) / real'(cycles);
      ipc_all += ipc_of[s];
      $display("[test] %s: sub-core %0d, %0d retires in %0d cycles from the last launch at cycle %0d", name, s,
               env.monitor.retires_of[s] - start_retires[s], cycles, start_cycle);
    end
    $display("THROUGHPUT ipc=%0.3f target=%0.2f subcore0=%0.3f subcore1=%0.3f target_each=%0.2f warps=%0d result=%s",
             ipc_all, target_all, ipc_of[0], ipc_of[1], target_each, warps,
             ipc_all >= target_all && ipc_of[0] >= target_each && ipc_of[1] >= target_each ? "MET" : "MISSED");
    for (int s = 0; s < ScCount; s++)
      if (ipc_of[s] < target_each)
        env.sb.fail($sformatf("sub-core %0d: throughput %0.3f below the %0.2f target", s, ipc_of[s], target_each));
    if (ipc_all < target_all)
      env.sb.fail($sformatf("throughput %0.3f in all below the %0.2f target", ipc_all, target_all));
    measured = 1;
  endtask

  virtual task run();
    super.run();
    for (int c = 0; c < ScCount; c++)
      void'(ksc_subcore_util::group_subcore(env, items[c], $sformatf("CTA %0d of %0d warps", c, per_subcore)));
    if (env.sb.subcore_of(items[0][0].launch.launch_id) == env.sb.subcore_of(items[1][0].launch.launch_id))
      env.sb.fail("both CTAs of 24 warps ran in one sub-core");
  endtask
endclass

// Scrub loss on the throughput mix in both sub-cores: the scrubbers off, then at the reset interval
class ksc_sc_scrub_loss_test extends ksc_sc_throughput_test;
  int unsigned min_windows = 4;
  int unsigned second_interval = ScrubResetInterval;
  bit          second_run;
  ksc_kernel   kernels[$];
  real         run_ipc[2][ScCount + 1];
  bit          run_measured[2];

  function new(ksc_env env);
    super.new(env);
    name = "sc_scrub_loss";
    gen.body_length = 960;
    void'($value$plusargs("BODY=%d", gen.body_length));
    void'($value$plusargs("MIN_WINDOWS=%d", min_windows));
    void'($value$plusargs("SCRUB_SECOND=%d", second_interval));
  endfunction

  virtual task configure();
    if (!second_run) env.apb.write(RegScrubInterval, 0);
    else if (second_interval == ScrubResetInterval) env.apb.check(RegScrubInterval, ScrubResetInterval, 32'hFFFF);
    else env.apb.write(RegScrubInterval, second_interval);
    super.configure();
  endtask

  // Launch the same kernels in both runs
  task launch_same();
    if (!second_run) for (int w = 0; w < warps; w++) kernels.push_back(make_kernel(w));
    for (int c = 0; c < ScCount; c++) items[c].delete();
    launch_groups(kernels);
  endtask

  // Count retires per sub-core over whole windows, from the first boundary after the last launch to the
  // last boundary before the first completion
  task measure_windows(int run_index);
    int unsigned accepted_base = env.launcher.accepted_count;
    int unsigned completed_base = env.sb.completed;
    longint      boundary;
    longint      start_cycle = -1;
    longint      start_retires[ScCount];
    longint      end_cycle;
    longint      end_retires[ScCount];
    int unsigned windows = 0;
    word_t       window;
    string       label = run_index == 0 ? "scrubbers off" : "scrubbers on";

    while (env.launcher.accepted_count < accepted_base + warps && env.sb.completed == completed_base)
      @(posedge env.vif.clk);
    if (env.sb.completed != completed_base) begin
      env.sb.fail($sformatf("%s: a warp completed before all %0d were launched", label, warps));
      return;
    end
    env.apb.read(RegWindow, window);
    boundary = ksc_clock::cycle + (ScrubWindowLength - window[9:0]);
    while (env.sb.completed == completed_base) begin
      if (ksc_clock::cycle >= boundary) begin
        if (start_cycle < 0) begin
          start_cycle = ksc_clock::cycle;
          for (int s = 0; s < ScCount; s++) start_retires[s] = env.monitor.retires_of[s];
        end else begin
          windows++;
          end_cycle = ksc_clock::cycle;
          for (int s = 0; s < ScCount; s++) end_retires[s] = env.monitor.retires_of[s];
        end
        boundary += ScrubWindowLength;
      end
      @(posedge env.vif.clk);
    end
    if (windows < min_windows) begin
      env.sb.fail($sformatf("%s: only %0d whole windows with every warp resident, %0d needed", label, windows,
                            min_windows));
      return;
    end
    run_ipc[run_index][ScCount] = 0;
    for (int s = 0; s < ScCount; s++) begin
      run_ipc[run_index][s] = real'(end_retires[s] - start_retires[s]) / real'(end_cycle - start_cycle);
      run_ipc[run_index][ScCount] += run_ipc[run_index][s];
    end
    run_measured[run_index] = 1;
    $display("[test] %s: %s, %0d windows from cycle %0d, ipc %0.4f and %0.4f, %0.4f in all", name, label, windows,
             start_cycle, run_ipc[run_index][0], run_ipc[run_index][1], run_ipc[run_index][ScCount]);
  endtask

  task one_run(int run_index);
    env.wait_init();
    configure();
    fork
      measure_windows(run_index);
      begin
        launch_same();
        env.wait_done();
      end
    join
    env.wait_ports_idle();
    $display("[test] %s: run %0d completed at cycle %0d", name, run_index, ksc_clock::cycle);
  endtask

  virtual task run();
    real loss[ScCount + 1];
    bit  met = 1;
    env.start();
    env.reset(10);
    env.apb.check(RegId, IdValue);
    one_run(0);
    second_run = 1;
    env.reset(10);
    one_run(1);
    env.final_checks();
    if (!run_measured[0] || !run_measured[1]) begin
      env.sb.fail("scrub loss was not measured in both runs");
      return;
    end
    foreach (loss[i]) begin
      loss[i] = 100.0 * (run_ipc[0][i] - run_ipc[1][i]) / run_ipc[0][i];
      if (loss[i] > ScrubLossLimit) met = 0;
    end
    $display("SCRUB loss=%0.2f%% subcore0=%0.2f%% subcore1=%0.2f%% ipc_off=%0.4f ipc_on=%0.4f interval=%0d limit=%0.1f%% result=%s",
             loss[ScCount], loss[0], loss[1], run_ipc[0][ScCount], run_ipc[1][ScCount], second_interval, ScrubLossLimit,
             met ? "MET" : "MISSED");
    for (int s = 0; s < ScCount; s++)
      if (loss[s] > ScrubLossLimit)
        env.sb.fail($sformatf("sub-core %0d: scrub loss %0.2f%% above the %0.1f%% limit", s, loss[s], ScrubLossLimit));
    if (loss[ScCount] > ScrubLossLimit)
      env.sb.fail($sformatf("scrub loss %0.2f%% in all above the %0.1f%% limit", loss[ScCount], ScrubLossLimit));
  endtask
endclass

// Memory instructions per cycle from both sub-cores, one-line loads and stores, memory of 1 to 4 cycles
class ksc_sc_mem_rate_test extends ksc_subcore_test;
  localparam int  Span = 4096;
  localparam int  Quarter = Span / 4;
  localparam real TargetAll = 0.45;
  localparam int  PerPart = 2 * 8 + 4;
  real rate_all;
  real rate_of[ScCount];

  function new(ksc_env env);
    super.new("sc_mem_rate", env);
    iterations = 8;
    env.memory.latency_min = 1;
    env.memory.latency_max = 4;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
    env.launcher.spread = 1;
  endfunction

  virtual task configure();
    super.configure();
    for (int p = 0; p < NumParts; p++) begin
      env.apb.check(part_reg(p, PartBudget), 256, 32'h7FF);
      env.enable(p);
    end
  endtask

  virtual task stimulus();
    longint start[ScCount][NumParts];
    longint total[ScCount] = '{0, 0};
    for (int p = 0; p < NumParts; p++) begin
      automatic int part = p;
      fork
        keep_mem(part, MEM_KERNEL_RATE, PerPart);
      join_none
    end
    wait_cycles(2048);
    for (int q = 0; q < 4; q++) begin
      string line = "";
      start = meter.mem_retired;
      wait_cycles(Quarter);
      for (int s = 0; s < ScCount; s++) begin
        longint sum = 0;
        for (int p = 0; p < NumParts; p++) begin
          sum += meter.mem_retired[s][p] - start[s][p];
          line = {line, $sformatf(" s%0d.p%0d=%0d", s, p, meter.mem_retired[s][p] - start[s][p])};
        end
        total[s] += sum;
        if (sum == 0)
          env.sb.fail($sformatf("sub-core %0d completed no memory instruction in cycles %0d to %0d of the span", s,
                                q * Quarter, (q + 1) * Quarter));
      end
      $display("[test] %s: memory instructions in quarter %0d:%s", name, q, line);
    end
    stop_feed = 1;
    rate_all = 0;
    for (int s = 0; s < ScCount; s++) begin
      rate_of[s] = real'(total[s]) / Span;
      rate_all += rate_of[s];
    end
    $display("MEM_RATE instructions all=%0.3f target=%0.2f subcore0=%0.3f subcore1=%0.3f cycles=%0d result=%s", rate_all,
             TargetAll, rate_of[0], rate_of[1], Span, rate_all >= TargetAll ? "MET" : "MISSED");
    if (rate_all < TargetAll)
      env.sb.fail($sformatf("%0.3f memory instructions per cycle from both sub-cores, target %0.2f", rate_all,
                            TargetAll));
  endtask
endclass

// Latent single-bit errors in every row of both register files, each found once within the visit limit
class ksc_sc_scrub_visit_test extends ksc_scrub_visit_test;
  bit all_rows = 1;

  function new(ksc_env env);
    super.new(env, "sc_scrub_visit");
    void'($value$plusargs("ALL_ROWS=%d", all_rows));
  endfunction

  virtual task configure();
    ksc_subcore_util::require_two(env);
    super.configure();
  endtask

  virtual task stimulus();
    site_t       sites[$];
    int unsigned expected[NumParts];
    int unsigned counts[NumParts];
    int unsigned visited;
    longint      first_write = -1;
    longint      last_write;
    longint      elapsed;
    longint      all_seen = -1;
    longint      next_report = 8192;
    bit          over;
    bit          flags_clear = 1;
    word_t       data;

    read_counts(counts);
    foreach (counts[p])
      if (counts[p] != 0) env.sb.fail($sformatf("partition %0d ECC_CORRECTED %0d before injection", p, counts[p]));

    // Flip one bit in every row of every bank of both register files, without verify
    if (all_rows) begin
      for (int bank = 0; bank < NumBanks; bank++)
        for (int row = 0; row < BankRows; row++) sites.push_back('{bank, row, 0});
    end else begin
      pick_sites(sites);
      for (int i = sites.size() - 1; i >= 0; i--) if (sites[i].subcore != 0) sites.delete(i);
    end
    foreach (sites[i])
      for (int s = 0; s < ScCount; s++) begin
        int word = (sites[i].row * 7 + sites[i].bank * 3 + 11 * s) % 32;
        int bit_index = (sites[i].row + 5 * sites[i].bank + 13 * s) % 39;
        expected[sites[i].row / 32]++;
        if (first_write < 0) first_write = ksc_clock::cycle;
        refused_now = 1;
        while (refused_now) begin
          env.apb.access(1, RegInjectRf, with_subcore(inject_rf(sites[i].bank, sites[i].row, word, bit_index, 0, 0, 0), s),
                         4'hF, 3'b001, read_back, refused_now);
          if (refused_now) refusals++;
        end
        repeat (inject_gap) @(posedge env.vif.clk);
      end
    last_write = ksc_clock::cycle;
    $display("[test] %s: %0d errors injected in %0d cycles, %0d writes refused as busy, per partition %0d %0d %0d %0d",
             name, ScCount * sites.size(), last_write - first_write, refusals, expected[0], expected[1], expected[2],
             expected[3]);

    do begin
      repeat (poll_cycles) @(posedge env.vif.clk);
      read_counts(counts);
      elapsed = ksc_clock::cycle - first_write;
      foreach (counts[p]) if (counts[p] > expected[p]) over = 1;
      if (all_seen < 0 && counts == expected) all_seen = elapsed;
      if (elapsed >= next_report) begin
        $display("[test] %s: %0d cycles, corrected %0d %0d %0d %0d", name, elapsed, counts[0], counts[1], counts[2],
                 counts[3]);
        next_report += 8192;
      end
    end while (elapsed + poll_cycles + 2 * ReadCycles < ScrubVisitLimit);
    repeat (ScrubVisitLimit - ReadCycles - elapsed) @(posedge env.vif.clk);
    read_counts(counts);
    elapsed = ksc_clock::cycle - first_write;

    visited = 0;
    foreach (counts[p]) begin
      visited += counts[p] < expected[p] ? counts[p] : expected[p];
      if (counts[p] > expected[p]) over = 1;
      if (counts[p] != expected[p])
        env.sb.fail($sformatf("partition %0d ECC_CORRECTED %0d after %0d cycles, expected %0d", p, counts[p], elapsed,
                              expected[p]));
    end
    if (over) env.sb.fail("a correction was counted more than once");
    if (elapsed > ScrubVisitLimit)
      env.sb.fail($sformatf("final read ended %0d cycles after the first injection", elapsed));
    for (int p = 0; p < NumParts; p++) begin
      env.apb.read(part_reg(p, PartFault), data);
      if (data != 0) begin
        flags_clear = 0;
        env.sb.fail($sformatf("partition %0d FAULT %08h after single-bit errors", p, data));
      end
      expect_state(p, PART_RUNNING, "after the scrub pass");
    end
    env.apb.read(RegUnowned, data);
    if (data != 0) begin
      flags_clear = 0;
      env.sb.fail($sformatf("UNOWNED %08h after single-bit errors", data));
    end
    $display("SCRUB visited=%0d/%0d counted=%0d cycles=%0d limit=%0d register_files=%0d injected_over=%0d result=%s",
             visited, ScCount * sites.size(), counts.sum(), all_seen < 0 ? elapsed : all_seen, ScrubVisitLimit, ScCount,
             last_write - first_write,
             visited == ScCount * sites.size() && !over && flags_clear && elapsed <= ScrubVisitLimit ? "MET" : "MISSED");
  endtask

  function word_t with_subcore(word_t value, int s);
    value[ScInjectRfSubcore] = s[0];
    return value;
  endfunction
endclass

// Verified double-bit and mask-parity injections in each sub-core, reported within 16 cycles
class ksc_sc_inject_test extends ksc_subcore_test;
  localparam int Victim = 3;
  localparam int Passes = 2;
  localparam int VictimWarps = 8;
  string kinds[3] = '{"double_bit", "active_mask", "stack_entry"};
  int    table_cycles[string];
  int    worst[string][ScCount];
  int    reports[string][ScCount];
  int    victims_built;

  function new(ksc_env env);
    super.new("sc_inject", env);
    env.memory.latency_max = 100;
    expect_faults(Victim);
    table_cycles["double_bit"] = 10;
    table_cycles["active_mask"] = 4;
    table_cycles["stack_entry"] = 5;
    foreach (kinds[k])
      for (int s = 0; s < ScCount; s++) begin
        worst[kinds[k]][s] = -1;
        reports[kinds[k]][s] = 0;
      end
  endfunction

  virtual task configure();
    super.configure();
    env.apb.write(part_reg(Victim, PartCuMin), 1);
    env.apb.write(part_reg(Victim, PartCtrl), CtrlIrqEnable);
    for (int p = 0; p < Victim; p++) begin
      env.enable(p);
      watch_part[p] = 1;
    end
    env.enable(Victim);
  endtask

  // Loop for ever inside one reconvergence entry, so entry 0 stays below the stack depth
  function ksc_kernel victim_kernel();
    ksc_kernel k = build($sformatf("victim_%0d", victims_built++), SHAPE_ALU, 16, 0, 0, Victim);
    int push;
    int top;
    void'(k.words.pop_back());
    void'(k.add(ksc_asm::mov(6, 0)));
    push = k.add(ksc_asm::ssy(0));
    top = k.words.size();
    void'(k.add(ksc_asm::iaddi(6, 6, 1)));
    void'(k.add(ksc_asm::isetpi(2, 6, 32'h7FFF_FFFF, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Fill the victim partition in both sub-cores and wait until every warp is inside its loop
  task fill_victims();
    ksc_launch_item items[$];
    ksc_launch_item item;
    longint start = ksc_clock::cycle;
    bit looping;
    for (int n = 0; n < VictimWarps; n++) begin
      launch_kernel(victim_kernel(), Victim, 16, 1, item);
      items.push_back(item);
    end
    wait_started(items, 10000, "victims");
    do begin
      looping = 1;
      foreach (items[i]) begin
        ksc_warp_record rec = rsb.records[items[i].launch.launch_id];
        if (rec.retired < items[i].kernel.words.size() - 4) looping = 0;
      end
      if (!looping) wait_cycles(4);
    end while (!looping && ksc_clock::cycle - start < 20000);
    if (!looping) env.sb.fail("the victim warps did not all reach their loop within 20,000 cycles");
    for (int s = 0; s < ScCount; s++)
      if (resident_in(Victim, s) == 0)
        env.sb.fail($sformatf("partition %0d has no victim warp in sub-core %0d", Victim, s));
  endtask

  // Give the slot of a resident victim warp in a sub-core, or -1
  function int victim_slot(int s, int pick);
    int slots[$];
    foreach (rsb.records[id])
      if (rsb.records[id].model != null && !rsb.records[id].done && rsb.records[id].item.launch.part == Victim &&
          rsb.records[id].subcore == s)
        slots.push_back(rsb.records[id].model.slot);
    if (slots.size() == 0) return -1;
    slots.sort();
    return pick % 2 == 0 ? slots[0] : slots[$];
  endfunction

  task inject(string kind, int s, int round);
    bit [11:0]    addr;
    word_t        value;
    fault_class_e cls;
    longint       access;
    int           to_status;
    int           to_irq;
    int           latency;
    int           waited;
    int           slot = victim_slot(s, round);
    word_t        state;
    done_status_e ended[$] = '{DONE_FAULTED, DONE_KILLED};
    case (kind)
      "double_bit": begin
        addr = RegInjectRf;
        value = with_subcore(inject_rf(round % NumBanks, 112 + round % 16, (5 * round) % 32, round % 32, 32 + round % 7,
                                       1, 1), ScInjectRfSubcore, s);
        cls = FAULT_ECC_DOUBLE;
      end
      "active_mask": begin
        addr = RegInjectMask;
        value = with_subcore(word_t'(slot), ScInjectMaskSubcore, s);
        cls = FAULT_MASK_PARITY;
      end
      default: begin
        addr = RegInjectMask;
        value = with_subcore(word_t'(slot) | (1 << 5), ScInjectMaskSubcore, s);
        cls = FAULT_MASK_PARITY;
      end
    endcase
    if (addr == RegInjectMask && slot < 0) begin
      env.sb.fail($sformatf("%s in sub-core %0d: no victim warp resident there", kind, s));
      return;
    end
    timed_fault_split(addr, value, Victim, cls, access, to_status, to_irq);
    latency = (to_irq < 0 || to_status < 0) ? -1 : (to_irq > to_status ? to_irq : to_status);
    env.apb.read(part_reg(Victim, PartState), state);
    $display("FAULT_LATENCY test=%s round=%0d part=%0d subcore=%0d source=%s slot=%0d status=%0d irq=%0d cycles=%0d table=%0d limit=%0d result=%s",
             name, round, Victim, s, kind, slot, to_status, to_irq, latency, table_cycles[kind], FaultLimit,
             latency >= 0 && latency <= FaultLimit ? "MET" : "MISSED");
    reports[kind][s]++;
    if (latency > worst[kind][s] || latency < 0) worst[kind][s] = latency < 0 ? 1000 : latency;
    if (latency < 0 || latency > FaultLimit)
      env.sb.fail($sformatf("%s injection in sub-core %0d shown after %0d cycles, limit %0d", kind, s, latency,
                            FaultLimit));
    if (state[ScStateFaultSubcore] != s[0] || env.vif.fault_status[Victim].fault_subcore != s[0] ||
        state[6:4] != cls)
      env.sb.fail($sformatf("%s injection in sub-core %0d: STATE %08h, fault_status_o sub-core %0d", kind, s, state,
                            env.vif.fault_status[Victim].fault_subcore));
    env.sb.cta_end(Victim);

    // Both sub-cores' victims must stop, then the partition is cleared, enabled and filled again
    wait_state(Victim, PART_HALTED, 5000, waited);
    wait_part_done(Victim, 5000, $sformatf("%s halt", kind));
    check_completions(Victim, ended, $sformatf("%s halt", kind));
    env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    wait_state(Victim, PART_DISABLED, 200, waited);
    env.enable(Victim);
    for (int n = 0; n < 1000 && env.vif.launch_ready[Victim] !== 1'b1; n++) wait_cycles(1);
    env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    fill_victims();
  endtask

  virtual task stimulus();
    int round = 0;
    string kind;
    fork
      keep_fed(0, SHAPE_NOISE, 16, 120, 6);
      keep_fed(1, SHAPE_CONFLICT, 16, 240, 6);
      keep_mem(2, MEM_KERNEL_MIXED, 6);
    join_none
    fill_victims();
    for (int pass = 0; pass < Passes; pass++)
      foreach (kinds[k])
        for (int i = 0; i < ScCount; i++) begin
          // Copy the kind before the call. Verilator passes kinds[k] as a conditional string temporary,
          // and the coroutine code GCC 12 builds for it frees a bad pointer when the task returns.
          kind = kinds[k];
          inject(kind, pass == 0 ? i : ScCount - 1 - i, round);
          round++;
        end
    stop_feed = 1;

    // Stop the last victims with a kill, so every launch completes
    env.apb.write(part_reg(Victim, PartCmd), CmdKill);
    env.sb.cta_end(Victim);
    foreach (kinds[k])
      for (int s = 0; s < ScCount; s++)
        $display("FAULT_LATENCY_WORST test=%s subcore=%0d source=%s reports=%0d cycles=%0d table=%0d limit=%0d result=%s",
                 name, s, kinds[k], reports[kinds[k]][s], worst[kinds[k]][s], table_cycles[kinds[k]], FaultLimit,
                 reports[kinds[k]][s] > 0 && worst[kinds[k]][s] <= FaultLimit ? "MET" : "MISSED");
  endtask
endclass

// ---------------------------------------------------------------------------------------------------------
// Deep random over both sub-cores
// ---------------------------------------------------------------------------------------------------------

// The deep random test, with a check that each sub-core retired a share of the work
class ksc_sc_deep_random_test extends ksc_deep_random_test;
  ksc_subcore_meter meter;

  function new(ksc_env env);
    super.new(env, "sc_deep_random");
    meter = new(env.vif, env.code);
  endfunction

  virtual task run();
    longint total = 0;
    fork
      meter.run();
    join_none
    super.run();
    if (TbSubCores != ScCount)
      env.sb.fail($sformatf("this test needs %0d sub-cores, the testbench was built for %0d", ScCount, TbSubCores));
    for (int s = 0; s < ScCount; s++) total += meter.retires_of(s);
    for (int s = 0; s < ScCount; s++) begin
      real share = total > 0 ? real'(meter.retires_of(s)) / real'(total) : 0.0;
      $display("SUBCORE_SHARE test=%s subcore=%0d retires=%0d share=%0.3f per_partition=%0d/%0d/%0d/%0d minimum=%0.2f result=%s",
               name, s, meter.retires_of(s), share, meter.part_retires[s][0], meter.part_retires[s][1],
               meter.part_retires[s][2], meter.part_retires[s][3], ScShareMin, share >= ScShareMin ? "MET" : "MISSED");
      if (share < ScShareMin)
        env.sb.fail($sformatf("sub-core %0d retired %0.3f of the instructions, below %0.2f", s, share, ScShareMin));
      for (int p = 0; p < NumParts; p++)
        if (meter.part_retires[s][p] == 0)
          env.sb.fail($sformatf("partition %0d retired nothing in sub-core %0d", p, s));
    end
  endtask
endclass

// Build a two-sub-core test by name, or return null
function automatic ksc_test subcore_test(string name, ksc_env env);
  case (name)
    "sc_nest16": begin
      automatic ksc_sc_nest16_test t = new(env);
      return t;
    end
    "sc_exit32": begin
      automatic ksc_sc_exit32_test t = new(env);
      return t;
    end
    "sc_budget_rollover": begin
      automatic ksc_sc_budget_rollover_test t = new(env);
      return t;
    end
    "sc_kill_holding": begin
      automatic ksc_sc_kill_holding_test t = new(env);
      return t;
    end
    "sc_dead_row": begin
      automatic ksc_sc_dead_row_test t = new(env);
      return t;
    end
    "sc_dist_full": begin
      automatic ksc_sc_dist_full_test t = new(env);
      return t;
    end
    "sc_dist_queue": begin
      automatic ksc_sc_dist_queue_test t = new(env);
      return t;
    end
    "sc_dist_reject": begin
      automatic ksc_sc_dist_reject_test t = new(env);
      return t;
    end
    "sc_dist_follow": begin
      automatic ksc_sc_dist_follow_test t = new(env);
      return t;
    end
    "sc_dist_kill_full": begin
      automatic ksc_sc_dist_kill_full_test t = new(env);
      return t;
    end
    "sc_dist_reset": begin
      automatic ksc_sc_dist_reset_test t = new(env);
      return t;
    end
    "sc_isolation": begin
      automatic ksc_sc_isolation_test t = new(env, name, "levels");
      return t;
    end
    "sc_isolation_equal": begin
      automatic ksc_sc_isolation_test t = new(env, name, "equal");
      return t;
    end
    "sc_throughput": begin
      automatic ksc_sc_throughput_test t = new(env);
      return t;
    end
    "sc_scrub_loss": begin
      automatic ksc_sc_scrub_loss_test t = new(env);
      return t;
    end
    "sc_mem_rate": begin
      automatic ksc_sc_mem_rate_test t = new(env);
      return t;
    end
    "sc_scrub_visit": begin
      automatic ksc_sc_scrub_visit_test t = new(env);
      return t;
    end
    "sc_inject": begin
      automatic ksc_sc_inject_test t = new(env);
      return t;
    end
    "sc_deep_random": begin
      automatic ksc_sc_deep_random_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
