// Corner-case tests of the top level

// Shared kernel pieces and helpers
class ksc_corner_test extends ksc_review_test;
  localparam int RegLane = 1;
  localparam int RegOut = 2;
  localparam int RegStep = 3;
  localparam int RegAcc = 8;
  localparam int RegTemp = 9;
  localparam int RegFp = 10;
  localparam int RegOne = 11;
  localparam word_t OutBase = 32'h2000_0000;

  int node_id;
  int kernels_built;

  function new(string name, ksc_env env);
    super.new(name, env);
  endfunction

  // Start a kernel with the lane, an output pointer in the launch's slice and an accumulator
  function ksc_kernel start_kernel(string name);
    ksc_kernel k = new(name, 32'h0800_0000 + 32'h0004_0000 * kernels_built++);
    void'(k.add(ksc_asm::s2r(RegLane, SR_LANE)));
    void'(k.add(ksc_asm::shli(RegOut, RegLane, 2)));
    void'(k.add(ksc_asm::s2r(RegTemp, SR_ARG)));
    void'(k.add(ksc_asm::iadd(RegOut, RegOut, RegTemp)));
    void'(k.add(ksc_asm::iaddi(RegAcc, RegLane, 1)));
    void'(k.add(ksc_asm::mov(RegOne, 32'h3F80_0000)));
    void'(k.add(ksc_asm::i2f(RegFp, RegLane, 0)));
    node_id = 1;
    return k;
  endfunction

  // Mix a node number into the accumulators, on the INT and FMA pipes
  function void work(ksc_kernel k);
    void'(k.add(ksc_asm::ri(OP_IMUL, RegAcc, RegAcc, 3)));
    void'(k.add(ksc_asm::iaddi(RegAcc, RegAcc, node_id++)));
    void'(k.add(ksc_asm::fadd(RegFp, RegFp, RegOne)));
  endfunction

  // Set predicate pd to lane bit b
  function void lane_bit(ksc_kernel k, int pd, int b);
    void'(k.add(ksc_asm::ri(OP_LOP, RegTemp, RegLane, word_t'(1) << b, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(pd, RegTemp, 0, CMP_NE)));
  endfunction

  // Store the accumulators, one row of 128 bytes each
  function void store_results(ksc_kernel k, word_t offset = 0);
    void'(k.add(ksc_asm::stg(RegOut, offset, RegAcc)));
    void'(k.add(ksc_asm::stg(RegOut, offset + 128, RegFp)));
  endfunction

  task launch_warp(ksc_kernel k, int part, int regs, mask_t mask, output ksc_launch_item item,
                   input int cta = -1, input int cta_warps = 1);
    item = env.make_launch(k, part, regs, mask, OutBase + 32'h0001_0000 * kernels_built);
    if (cta >= 0) item.launch.cta = cta;
    item.launch.cta_warps = cta_warps;
    rsb.launched_by_part[part]++;
    env.launch(item);
    $display("[test] %s: %s, kernel %s of %0d instructions", name, item.describe(), k.name,
             k.words.size());
  endtask

  function void check_status(ksc_launch_item item, done_status_e want, trap_cause_e cause = TRAP_NONE);
    int id = item.launch.launch_id;
    if (!rsb.records[id].done) begin
      env.sb.fail($sformatf("launch %0d (%s) never completed", id, item.kernel.name));
      return;
    end
    if (rsb.final_status[id] != want)
      env.sb.fail($sformatf("launch %0d (%s) completed %s, expected %s", id, item.kernel.name,
                            rsb.final_status[id].name(), want.name()));
    else if (rsb.records[id].model != null && want == DONE_TRAP &&
             rsb.records[id].model.trap_cause != cause)
      env.sb.fail($sformatf("launch %0d (%s): model traps with %s, expected %s", id,
                            item.kernel.name, rsb.records[id].model.trap_cause.name(),
                            cause.name()));
    else
      $display("[test] %s: launch %0d (%s) completed %s as expected, %0d retires checked", name,
               id, item.kernel.name, want.name(), rsb.records[id].retired);
  endfunction
endclass

// Sixteen-deep nests with single-thread masks, and pushes past the stack depth
class ksc_nest16_test extends ksc_corner_test;
  function new(ksc_env env);
    super.new("nest16", env);
  endfunction

  virtual task configure();
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // If/else on lane bit `level`, then single-thread reconvergence entries below the last split
  function void tree(ksc_kernel k, int level, int levels, int chain);
    int join_ssy;
    int branch;
    if (level == levels) begin
      ssy_chain(k, chain);
      return;
    end
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 0, level);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    tree(k, level + 1, levels, chain);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    tree(k, level + 1, levels, chain);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    work(k);
  endfunction

  // Push `count` reconvergence entries, each level with a uniform branch around one instruction
  function void ssy_chain(ksc_kernel k, int count);
    int push;
    int branch;
    if (count == 0) begin
      work(k);
      return;
    end
    push = k.add(ksc_asm::ssy(0));
    lane_bit(k, 1, count % 5);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
    work(k);
    k.patch(branch, k.here());
    work(k);
    ssy_chain(k, count - 1);
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
  endfunction

  function ksc_kernel tree_kernel(string name, int chain);
    ksc_kernel k = start_kernel(name);
    tree(k, 0, 5, chain);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Split off the lanes from `first_split` up, then peel one lane per level, deepest first
  function ksc_kernel peel_kernel(string name, int first_split, int peels, bit extra_branch);
    ksc_kernel k = start_kernel(name);
    int join_ssy;
    int branch;
    int deeper[$];
    join_ssy = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::isetpi(0, RegLane, first_split, CMP_LT, 1)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    for (int j = 0; j < peels; j++) begin
      void'(k.add(ksc_asm::isetpi(0, RegLane, j, CMP_NE)));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
      work(k);
      void'(k.add(ksc_asm::sync()));
      k.patch(branch, k.here());
    end

    // Deepest level: one more divergent branch overflows, otherwise the last lane works alone
    if (extra_branch) begin
      void'(k.add(ksc_asm::isetpi(0, RegLane, peels, CMP_NE)));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
      k.patch(branch, k.here());
    end
    work(k);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    work(k);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item tree16;
    ksc_launch_item tree16_partial;
    ksc_launch_item peel16;
    ksc_launch_item tree_overflow;
    ksc_launch_item peel_overflow;

    // Ten entries from five lane-bit splits and six single-thread entries below them
    launch_warp(tree_kernel("tree16", 6), 0, 16, '1, tree16);
    launch_warp(tree_kernel("tree16_partial", 6), 0, 16, 32'hB6D3_5A4F, tree16_partial);

    // One reconvergence entry, a split of lanes 15 to 31, then lanes 0 to 13 peeled one by one
    launch_warp(peel_kernel("peel16", 15, 14, 0), 0, 16, '1, peel16);

    // A seventh single-thread entry below the splits, and a divergent branch at depth 16
    launch_warp(tree_kernel("tree_overflow", 7), 0, 16, '1, tree_overflow);
    launch_warp(peel_kernel("peel_overflow", 16, 14, 1), 0, 16, '1, peel_overflow);
    env.wait_done();

    check_status(tree16, DONE_OK);
    check_status(tree16_partial, DONE_OK);
    check_status(peel16, DONE_OK);
    check_status(tree_overflow, DONE_TRAP, TRAP_STACK_OVF);
    check_status(peel_overflow, DONE_TRAP, TRAP_STACK_OVF);
    expect_divergent(tree16, 31);
    expect_divergent(peel16, 15);
  endtask

  // Check the model saw the number of divergent branches the kernel was built for
  function void expect_divergent(ksc_launch_item item, int count);
    ksc_warp_model m = rsb.records[item.launch.launch_id].model;
    if (m == null || m.divergent_branches != count)
      env.sb.fail($sformatf("%s took %0d divergent branches, expected %0d", item.kernel.name,
                            m == null ? 0 : m.divergent_branches, count));
  endfunction

endclass

// Thirty-two threads that exit on thirty-two different paths
class ksc_exit32_test extends ksc_corner_test;
  function new(ksc_env env);
    super.new("exit32", env);
  endfunction

  virtual task configure();
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // Five lane-bit splits with an exit of its own at each of the 32 leaves
  function void exit_tree(ksc_kernel k, int level);
    int join_ssy;
    int branch;
    if (level == 5) begin
      work(k);
      store_results(k);
      void'(k.add(ksc_asm::exit_warp()));
      return;
    end
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 0, 4 - level);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    exit_tree(k, level + 1);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    exit_tree(k, level + 1);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    void'(k.add(ksc_asm::exit_warp()));
  endfunction

  function ksc_kernel tree_kernel(string name);
    ksc_kernel k = start_kernel(name);
    exit_tree(k, 0);
    return k;
  endfunction

  // Lane j branches out alone at level j and exits on its own path; the rest wait on the stack
  function ksc_kernel peel_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int branches[$];
    void'(k.add(ksc_asm::ssy(0)));
    for (int j = 0; j < WarpSize - 1; j++) begin
      void'(k.add(ksc_asm::isetpi(0, RegLane, j, CMP_EQ)));
      branches.push_back(k.add(ksc_asm::guard(ksc_asm::bra(0), 0)));
      work(k);
    end
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    foreach (branches[j]) begin
      k.patch(branches[j], k.here());
      work(k);
      store_results(k);
      void'(k.add(ksc_asm::exit_warp()));
    end
    return k;
  endfunction

  // Lane l exits at step l (or 31 - l) inside an if/else on the lane's low bit
  function ksc_kernel loop_kernel(string name, bit reverse);
    ksc_kernel k = start_kernel(name);
    int top;
    int join_ssy;
    int branch;
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    void'(k.add(ksc_asm::mov(5, 31)));
    top = k.words.size();
    if (reverse) void'(k.add(ksc_asm::rr(OP_ISUB, 4, 5, RegStep)));
    else void'(k.add(ksc_asm::movr(4, RegStep)));
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 1, 0);
    void'(k.add(ksc_asm::isetp(0, RegLane, 4, CMP_EQ)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
    work(k);
    void'(k.add(ksc_asm::guard(ksc_asm::stg(RegOut, 0, RegAcc), 0)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 0)));
    work(k);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    void'(k.add(ksc_asm::guard(ksc_asm::stg(RegOut, 0, RegAcc), 0)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 0)));
    work(k);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    void'(k.add(ksc_asm::iaddi(RegStep, RegStep, 1)));
    void'(k.add(ksc_asm::isetpi(2, RegStep, 32, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item items[$];
    ksc_launch_item item;

    launch_warp(tree_kernel("exit_tree"), 0, 16, '1, item);
    items.push_back(item);
    launch_warp(peel_kernel("exit_peel"), 0, 16, '1, item);
    items.push_back(item);
    launch_warp(loop_kernel("exit_loop", 0), 0, 16, '1, item);
    items.push_back(item);
    launch_warp(loop_kernel("exit_loop_reverse", 1), 0, 16, '1, item);
    items.push_back(item);
    launch_warp(loop_kernel("exit_loop_partial", 0), 0, 16, 32'h5A5A_F00E, item);
    items.push_back(item);
    launch_warp(loop_kernel("exit_loop_reverse_partial", 1), 0, 16, 32'h0F0F_3C01, item);
    items.push_back(item);
    env.wait_done();
    foreach (items[i]) begin
      ksc_warp_record rec = rsb.records[items[i].launch.launch_id];
      check_status(items[i], DONE_OK);
      if (rec.model != null && rec.model.exited != items[i].launch.mask)
        env.sb.fail($sformatf("%s: model exited mask %08h, launch mask %08h", items[i].kernel.name,
                              rec.model.exited, items[i].launch.mask));
    end
  endtask
endclass

// Budget that runs out on the last cycle of a window
class ksc_budget_rollover_test extends ksc_corner_test;
  localparam int Budget = 96;
  localparam int Warps = 8;
  localparam int Burst = 16;
  localparam int Trials = 16;
  localparam int Spacing = 4;
  localparam word_t GateLine = 32'h0100_0000;

  longint window_start;
  int     issued[int];
  longint retire_cycles[$];
  longint gate_cycle[Trials];
  int     gate_position[Trials];
  int     first_window;
  bit     monitoring = 1;
  longint budget_written;

  function new(ksc_env env);
    super.new("budget_rollover", env);
    env.memory.latency_min = 1_000_000;
    env.memory.latency_max = 1_000_000;
    env.memory.stall_percent = 0;
    env.icache.latency_min = 2;
    env.icache.latency_max = 2;
    env.icache.stall_percent = 0;
    env.watchdog_cycles = 150_000;
  endfunction

  virtual task configure();
    env.apb.write(part_reg(0, PartBudget), Budget);
    budget_written = ksc_clock::cycle;
    env.apb.check(part_reg(0, PartBudget), Budget, 32'h7FF);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // Warp 0 waits on the gate load, the others at the barrier, then all issue a burst
  function ksc_kernel gated_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int top;
    int skip;
    void'(k.add(ksc_asm::s2r(12, SR_ARG)));
    void'(k.add(ksc_asm::isetpi(1, 12, OutBase + 32'h0001_0000, CMP_EQ)));
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::mov(r, 32'(r))));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    top = k.words.size();
    skip = k.add(ksc_asm::guard(ksc_asm::bra(0), 1, 1));
    void'(k.add(ksc_asm::ldg(RegTemp, 0, GateLine)));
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

  // Read ISSUED for every window, 200 cycles into the next one. The CTA runs in one sub-core, so the
  // sum of both sub-cores' fields is that sub-core's count.
  task read_issued();
    word_t data;
    int limit;
    int w = window_of(ksc_clock::cycle);
    first_window = w;
    while (monitoring) begin
      while (ksc_clock::cycle < window_start + 1024 * (w + 1) + 200) @(posedge env.vif.clk);
      env.apb.read(part_reg(0, PartIssued), data);
      issued[w] = data[10:0] + data[26:16];

      // The written budget applies from the window after the write, the reset value 256 before
      limit = w > window_of(budget_written) ? Budget : 256;
      if (data[10:0] > limit || data[26:16] > limit)
        env.sb.fail($sformatf("window %0d: ISSUED %0d and %0d above the budget %0d", w, data[10:0],
                              data[26:16], limit));
      if (data[10:0] != 0 && data[26:16] != 0)
        env.sb.fail($sformatf("window %0d: ISSUED %0d and %0d, issues in both sub-cores from one CTA", w,
                              data[10:0], data[26:16]));
      w++;
    end
  endtask

  // Record the cycle of every retire of partition 0
  task watch_retires();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && env.vif.retire[sc][l].part == 0)
            retire_cycles.push_back(ksc_clock::cycle);
    end
  endtask

  function int retires_between(longint first, longint last);
    int count = 0;
    foreach (retire_cycles[i]) if (retire_cycles[i] > first && retire_cycles[i] <= last) count++;
    return count;
  endfunction

  // Release the held gate load so its response is presented at the given cycle
  task open_gate(int trial, int window, int position);
    longint at = window_start + 1024 * window + position;
    while (ksc_clock::cycle < at - 1) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    if (env.memory.pending.size() != 1) begin
      env.sb.fail($sformatf("trial %0d: %0d memory requests held at the gate, expected 1", trial,
                            env.memory.pending.size()));
      if (env.memory.pending.size() == 0) return;
    end
    foreach (env.memory.pending[i]) env.memory.pending[i].due = ksc_clock::cycle;
    gate_cycle[trial] = at;
    gate_position[trial] = position;
  endtask

  // Wait until ISSUED of a window has been read
  task issued_of(int window, output int count);
    while (!issued.exists(window)) @(posedge env.vif.clk);
    count = issued[window];
  endtask

  virtual task stimulus();
    word_t position;
    ksc_launch_item item;
    int window;
    int low = 600;
    int high = 1016;
    int count;
    int plan[Trials];
    int spent[Trials];
    int boundary_low = -1;
    int boundary_high = -1;

    // Align to the window counter
    env.apb.read(RegWindow, position);
    window_start = ksc_clock::cycle - position[9:0];
    $display("[test] %s: WINDOW %0d at cycle %0d, windows start at cycle %0d modulo 1024", name,
             position[9:0], ksc_clock::cycle, window_start % 1024);
    fork
      read_issued();
      watch_retires();
    join_none

    // One CTA of eight warps on partition 0
    for (int w = 0; w < Warps; w++) begin
      ksc_kernel k = gated_kernel($sformatf("gated_%0d", w));
      item = env.make_launch(k, 0, 16, '1, OutBase + 32'h0001_0000 * (w + 1));
      item.launch.cta = 3;
      item.launch.cta_warps = Warps;
      env.launch(item);
    end
    window = window_of(ksc_clock::cycle) + 3;

    // Early gates must spend the budget, then bisect for the last position that still spends it
    for (int t = 0; t < Trials; t++) begin
      int p;
      if (t == 0) p = 500;
      else if (t == 1) p = 300;
      else if (t < Trials - 4) p = (low + high) / 2;
      else if (t == Trials - 4 || t == Trials - 2) p = low;
      else p = high;
      open_gate(t, window, p);
      issued_of(window, count);
      spent[t] = count;
      $display("[test] %s: trial %0d gate at position %0d of window %0d, ISSUED %0d", name, t, p,
               window, count);
      if (t >= 2 && t < Trials - 4) begin
        if (count == Budget) low = p;
        else high = p;
      end
      if (t == 1 && count != Budget)
        env.sb.fail($sformatf("gate at position 300 issued %0d in its window, expected the budget %0d",
                              count, Budget));
      window += Spacing;
    end
    boundary_low = low;
    boundary_high = high;

    // Let the final stores answer
    env.memory.latency_min = 20;
    env.memory.latency_max = 20;
    @(negedge env.vif.clk);
    foreach (env.memory.pending[i]) env.memory.pending[i].due = ksc_clock::cycle + 20;
    env.wait_done();
    repeat (2048) @(posedge env.vif.clk);
    monitoring = 0;
    check_trials(boundary_low, boundary_high, spent);
  endtask

  function void check_trials(int low, int high, int spent[Trials]);
    int total_issued = 0;
    int cumulative = 0;
    int last_window = first_window;
    foreach (issued[w]) if (w > last_window) last_window = w;

    // Check each trial's issues against its retires, and that the next window issued again
    for (int t = 0; t < Trials - 1; t++) begin
      int w = window_of(gate_cycle[t]);
      int sum = issued[w] + issued[w + 1] + issued[w + 2];
      int retired = retires_between(gate_cycle[t], gate_cycle[t + 1]);
      $display("[test] %s: trial %0d at %0d: ISSUED %0d, %0d, %0d; %0d retires until the next gate",
               name, t, gate_position[t], issued[w], issued[w + 1], issued[w + 2], retired);
      if (sum != retired)
        env.sb.fail($sformatf("trial %0d: ISSUED adds up to %0d over its windows, %0d retired", t,
                              sum, retired));
      if (issued[w] == Budget && issued[w + 1] == 0)
        env.sb.fail($sformatf("trial %0d: the window after the spent budget issued nothing", t));
      if (issued[w - 1] != 0 && t > 0)
        env.sb.fail($sformatf("trial %0d: %0d issues in the window before the gate", t,
                              issued[w - 1]));
    end

    // Check the counters against the retire trace over the whole run
    for (int w = first_window; w <= last_window; w++) begin
      longint window_end = window_start + 1024 * (w + 1) - 1;
      if (!issued.exists(w)) begin
        env.sb.fail($sformatf("ISSUED of window %0d was not read", w));
        continue;
      end
      cumulative += issued[w];
      if (retires_between(0, window_end - 2) > cumulative)
        env.sb.fail($sformatf("%0d retires by the end of window %0d, but ISSUED adds up to %0d",
                              retires_between(0, window_end - 2), w, cumulative));
    end
    total_issued = cumulative;
    $display("[test] %s: ISSUED adds up to %0d over windows %0d to %0d, %0d retires of partition 0",
             name, total_issued, first_window, last_window, retire_cycles.size());
    if (total_issued != retire_cycles.size())
      env.sb.fail($sformatf("ISSUED adds up to %0d, partition 0 retired %0d", total_issued,
                            retire_cycles.size()));
    if (high != low + 1)
      env.sb.fail($sformatf("bisection ended with gate positions %0d and %0d", low, high));

    // Check the corner was reached: one cycle later moves exactly the last in-budget issue over
    if (spent[Trials - 4] != Budget || spent[Trials - 2] != Budget ||
        spent[Trials - 3] != Budget - 1 || spent[Trials - 1] != Budget - 1)
      env.sb.fail($sformatf("gates at %0d and %0d spent %0d, %0d and %0d, %0d, expected %0d and %0d",
                            low, high, spent[Trials - 4], spent[Trials - 2], spent[Trials - 3],
                            spent[Trials - 1], Budget, Budget - 1));
    $display("BUDGET_ROLLOVER budget=%0d last_spending_gate=%0d issued=%0d,%0d next_gate=%0d issued=%0d,%0d",
             Budget, low, spent[Trials - 4], spent[Trials - 2], high, spent[Trials - 3],
             spent[Trials - 1]);
  endfunction
endclass

// Kill of a partition holding memory tags and collector units while another partition runs
class ksc_kill_holding_test extends ksc_corner_test;
  localparam int Rounds = 3;
  localparam int KillWarps = 8 * TbSubCores + 2;

  function new(ksc_env env);
    super.new("kill_holding", env);
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.memory.stall_percent = 0;
  endfunction

  virtual task configure();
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
    int ids[$];
    int earlier = accepted_by_part[1];
    int tags;
    int state;
    int waited = 0;
    int killing_reads = 0;
    longint retires_before;
    longint kill_cycle;
    ksc_launch_item item;

    // Fill the slots and the launch queue of partition 1
    for (int n = 0; n < KillWarps; n++) begin
      launch_kernel(holding_kernel($sformatf("hold_r%0d_%0d", round, n)), 1, 16, 1, item);
      ids.push_back(item.launch.launch_id);
    end
    while (accepted_by_part[1] < earlier + KillWarps) wait_cycles(2);
    while (rsb.started_in(1) < 8 * TbSubCores * (round + 1)) wait_cycles(2);

    // Kill at the quota, on the first tags, or with responses returning
    case (round)
      0: begin
        do begin
          read_reg(1, PartTags, tags);
          waited += 3;
        end while (tags < 16 && waited < 2000);
      end
      1: begin
        do begin
          read_reg(1, PartTags, tags);
          waited += 3;
        end while (tags == 0 && waited < 2000);
      end
      default: wait_cycles(420);
    endcase
    read_reg(1, PartTags, tags);
    retires_before = rsb.part_retires[0];
    kill_cycle = ksc_clock::cycle;
    $display("[test] %s: round %0d, kill partition 1 at cycle %0d holding %0d tags", name, round,
             kill_cycle, tags);
    if (tags == 0) env.sb.fail($sformatf("round %0d: partition 1 held no memory tag at the kill", round));
    env.apb.write(part_reg(1, PartCmd), CmdKill);

    // Check it stays KILLING while it holds tags, then ends DISABLED with none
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
    $display("[test] %s: round %0d, DISABLED %0d cycles after the kill, %0d reads in KILLING, partition 0 retired %0d meanwhile",
             name, round, ksc_clock::cycle - kill_cycle, killing_reads,
             rsb.part_retires[0] - retires_before);
    if (killing_reads == 0)
      env.sb.fail($sformatf("round %0d: KILLING never seen with tags held at the kill", round));
    if (rsb.part_retires[0] == retires_before)
      env.sb.fail($sformatf("round %0d: partition 0 retired nothing during the kill", round));

    // Check every launch of the round completed KILLED exactly once
    while (rsb.done_by_part[1] < rsb.launched_by_part[1]) wait_cycles(4);
    foreach (ids[i])
      if (rsb.final_status[ids[i]] != DONE_KILLED)
        env.sb.fail($sformatf("round %0d: launch %0d completed %s, expected DONE_KILLED", round,
                              ids[i], rsb.final_status[ids[i]].name()));
    env.enable(1);
  endtask

  virtual task stimulus();
    fork
      keep_fed(0, SHAPE_ALU, 16, 400, per_core(4));
    join_none
    for (int round = 0; round < Rounds; round++) kill_round(round);
    stop_feed = 1;
  endtask
endclass

// Cover points that the other tests miss
class ksc_cover_corners_test extends ksc_corner_test;
  int outstanding_peak;
  int part_peak[NumParts];
  int tags_read_peak[NumParts];
  bit tracking = 1;

  function new(ksc_env env);
    super.new("cover_corners", env);
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.memory.stall_percent = 0;
  endfunction

  virtual task configure();
    for (int p = 0; p < NumParts; p++) begin
      env.apb.check(part_reg(p, PartTagQuota), 16, 32'h7F);
      env.enable(p);
      watch_part[p] = 1;
    end
  endtask

  // Count outstanding tags at the ports, in all and per partition
  task track_tags();
    int owner[int];
    int count = 0;
    int per_part[NumParts] = '{default: 0};
    while (tracking) begin
      @(posedge env.vif.clk);
      if (env.vif.mem_rsp_valid && env.vif.mem_rsp_ready && owner.exists(env.vif.mem_rsp.tag)) begin
        per_part[owner[env.vif.mem_rsp.tag]]--;
        owner.delete(env.vif.mem_rsp.tag);
        count--;
      end
      if (env.vif.mem_req_valid && env.vif.mem_req_ready) begin
        owner[env.vif.mem_req.tag] = env.vif.mem_req.part;
        per_part[env.vif.mem_req.part]++;
        count++;
      end
      if (count > outstanding_peak) outstanding_peak = count;
      for (int p = 0; p < NumParts; p++) begin
        if (per_part[p] > part_peak[p]) part_peak[p] = per_part[p];
        if (per_part[p] > 16)
          env.sb.fail($sformatf("partition %0d holds %0d tags, above its quota 16", p, per_part[p]));
      end
    end
  endtask

  // An unguarded branch with every lane active, an exit with an empty mask, then stores
  function ksc_kernel branch_exit_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int branch;
    branch = k.add(ksc_asm::bra(0));
    work(k);
    k.patch(branch, k.here());
    work(k);
    void'(k.add(ksc_asm::isetpi(1, RegLane, 100, CMP_GT)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 1)));
    work(k);
    void'(k.add(ksc_asm::isetpi(2, RegLane, 0, CMP_GE)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 2));
    work(k);
    k.patch(branch, k.here());
    work(k);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Store, wait at the barrier with a partial mask, store again
  function ksc_kernel barrier_kernel(string name);
    ksc_kernel k = start_kernel(name);
    work(k);
    store_results(k);
    void'(k.add(ksc_asm::bar()));
    work(k);
    store_results(k, 256);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Load 32 lines per instruction from every partition
  function ksc_kernel flood_kernel(string name, int part);
    ksc_kernel k = build(name, SHAPE_ALU, 16, 0, 0, part);
    void'(k.words.pop_back());
    for (int n = 0; n < 3; n++)
      void'(k.add(ksc_asm::ldg(6 + n, ksc_kernel_gen::RegStrided, 4 * n)));
    for (int r = 0; r < 16; r++)
      void'(k.add(ksc_asm::stg(ksc_kernel_gen::RegLinear, ksc_kernel_gen::DumpBase + 128 * r, r)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    int tags;
    word_t data;
    bit flooding = 1;

    // Branch, exit and barrier corners on partition 0
    launch_warp(branch_exit_kernel("bra_full_exit_empty"), 0, 16, '1, item);
    launch_warp(barrier_kernel("bar_single_partial"), 0, 16, 32'h00FF_FF00, item, 5, 1);
    launch_warp(barrier_kernel("bar_pair_partial_0"), 0, 16, 32'h8000_0001, item, 6, 2);
    launch_warp(barrier_kernel("bar_pair_partial_1"), 0, 16, 32'h7FFF_FFFE, item, 6, 2);
    env.wait_done();

    // Flood from all four partitions against a 400-cycle memory
    fork
      track_tags();
    join_none
    for (int p = 0; p < NumParts; p++)
      for (int n = 0; n < 2; n++) launch_warp(flood_kernel($sformatf("flood_p%0d_%0d", p, n), p), p, 16, '1, item);
    fork
      while (flooding) begin
        for (int p = 0; p < NumParts; p++) begin
          env.apb.read(part_reg(p, PartTags), data);
          if (data[6:0] > tags_read_peak[p]) tags_read_peak[p] = data[6:0];
          if (data[6:0] > 16)
            env.sb.fail($sformatf("TAGS of partition %0d reads %0d, above its quota", p, data[6:0]));
        end
        wait_cycles(20);
      end
    join_none
    env.wait_done();
    flooding = 0;
    tracking = 0;
    wait_cycles(100);
    $display("[test] %s: up to %0d memory tags outstanding at the ports; per partition %0d %0d %0d %0d; TAGS read up to %0d %0d %0d %0d",
             name, outstanding_peak, part_peak[0], part_peak[1], part_peak[2], part_peak[3],
             tags_read_peak[0], tags_read_peak[1], tags_read_peak[2], tags_read_peak[3]);
    if (outstanding_peak != NumMemTags)
      env.sb.fail($sformatf("at most %0d memory tags were outstanding, never all %0d",
                            outstanding_peak, NumMemTags));
  endtask
endclass

// Starvation watchdog at a limit of 64: higher levels hold the issue port from a partition in budget
class ksc_watchdog_starve_64_test extends ksc_corner_test;
  localparam int Victim = 1;
  localparam int BodyLength = 600;
  localparam int WaitWindows = 12;
  int     starve_limit = 64;
  int     level[NumParts] = '{3, 0, 2, 1};
  longint fired = -1;
  int     fired_position = -1;
  longint victim_retires;

  function new(ksc_env env);
    super.new("watchdog_starve_64", env);
    env.icache.latency_max = 2;
    env.icache.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
    void'($value$plusargs("STARVE_LIMIT=%d", starve_limit));
    expect_faults(Victim);
  endfunction

  virtual task configure();
    // Keep no unit for the victim, so it is eligible only when a unit is left over after the higher
    // levels' minimums, and they can always take that unit too
    env.apb.write(part_reg(Victim, PartCuMin), 0);
    env.apb.write(part_reg(Victim, PartBudget), 64);
    for (int p = 0; p < NumParts; p++) begin
      if (p != Victim) env.apb.write(part_reg(p, PartBudget), 320);
      env.apb.write(part_reg(p, PartCtrl), level[p] | CtrlIrqEnable);
    end
    env.apb.write(part_reg(Victim, PartStarveLimit), starve_limit);
    env.apb.write(part_reg(0, PartStarveLimit), starve_limit);
    for (int p = 0; p < NumParts; p++) env.enable(p);
    for (int p = 0; p < NumParts; p++) watch_part[p] = p != Victim;
    $display("[test] %s: levels %0d %0d %0d %0d, budgets 320 64 320 320, CU_MIN of partition %0d 0, WD_STARVE %0d on partitions 0 and %0d",
             name, level[0], level[1], level[2], level[3], Victim, starve_limit, Victim);
  endtask

  // Note the first rise of the victim's interrupt and its retires
  task watch_victim();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && env.vif.retire[sc][l].part == Victim) victim_retires++;
      if (fired < 0 && env.vif.irq[Victim] === 1'b1) begin
        fired = ksc_clock::cycle;
        fired_position = env.window.current_position();
      end
    end
  endtask

  task check_starve(int part, bit want, string when);
    word_t fault;
    env.apb.read(part_reg(part, PartFault), fault);
    if ((fault & (FaultStarveBit | 32'h1F)) != (want ? FaultStarveBit : 0))
      env.sb.fail($sformatf("%s: FAULT of partition %0d is %08h, expected starve %0d only", when, part,
                            fault, want));
    if (env.vif.irq[part] !== want)
      env.sb.fail($sformatf("%s: irq_o[%0d] is %b", when, part, env.vif.irq[part]));
  endtask

  virtual task stimulus();
    int waited = 0;
    fork
      watch_victim();
    join_none
    for (int p = 0; p < NumParts; p++) begin
      automatic int part = p;
      if (p == Victim) continue;
      fork
        keep_fed(part, SHAPE_ALU, 16, BodyLength, per_core(8));
      join_none
    end
    wait_cycles(300);
    launch_shape(Victim, SHAPE_ALU, 16, 200, per_core(4));

    // Wait for the victim's interrupt
    while (fired < 0 && waited < WaitWindows * 1024) begin
      wait_cycles(16);
      waited += 16;
    end
    if (fired < 0) begin
      env.sb.fail($sformatf("starvation watchdog of partition %0d at %0d never raised irq_o in %0d windows",
                            Victim, starve_limit, WaitWindows));
    end else begin
      $display("[test] %s: irq_o[%0d] rose in cycle %0d at window position %0d, %0d retires of partition %0d before it",
               name, Victim, fired, fired_position, victim_retires, Victim);
      if (fired_position < starve_limit)
        env.sb.fail($sformatf("the watchdog tripped at window position %0d, before %0d cycles of the window had passed",
                              fired_position, starve_limit));
    end
    check_starve(Victim, 1, "after the trip");
    expect_state(Victim, PART_RUNNING, "after the trip");
    for (int p = 0; p < NumParts; p++) if (p != Victim) check_starve(p, 0, "after the trip");

    // Turn the watchdog off, clear the flag, stop the higher levels' launches and let the victim finish
    env.apb.write(part_reg(Victim, PartStarveLimit), 0);
    env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    check_starve(Victim, 0, "after the clear");
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    for (int p = 0; p < NumParts; p++) check_starve(p, 0, "at the end");
    foreach (rsb.records[id])
      if (rsb.records[id].item.launch.part == Victim && rsb.final_status[id] != DONE_OK)
        env.sb.fail($sformatf("launch %0d of partition %0d completed %s", id, Victim,
                              rsb.final_status[id].name()));
    $display("WATCHDOG_STARVE limit=%0d tripped=%0d position=%0d result=%s", starve_limit, fired,
             fired_position, fired >= 0 ? "MET" : "MISSED");
  endtask
endclass

// Build a corner test by name, or return null
function automatic ksc_test corner_test(string name, ksc_env env);
  case (name)
    "nest16": begin
      automatic ksc_nest16_test t = new(env);
      return t;
    end
    "exit32": begin
      automatic ksc_exit32_test t = new(env);
      return t;
    end
    "budget_rollover": begin
      automatic ksc_budget_rollover_test t = new(env);
      return t;
    end
    "kill_holding": begin
      automatic ksc_kill_holding_test t = new(env);
      return t;
    end
    "cover_corners": begin
      automatic ksc_cover_corners_test t = new(env);
      return t;
    end
    "watchdog_starve_64": begin
      automatic ksc_watchdog_starve_64_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
