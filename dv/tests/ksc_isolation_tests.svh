// Scheduler isolation, reclaim, watchdog and memory-rate tests

localparam bit [11:0] PartWdStarve = 12'h20;
localparam bit [11:0] PartWdProgress = 12'h24;
localparam word_t CtrlSlack = 32'h10;
localparam word_t FaultStarve = 32'h100;
localparam word_t FaultProgress = 32'h200;

// Kernels that the tests below keep resident
typedef enum {
  KERNEL_CONTROL,
  KERNEL_NEST_SINGLE,
  KERNEL_PEEL16,
  KERNEL_EXIT32,
  KERNEL_CONFLICT,
  KERNEL_FLOOD,
  KERNEL_COMPUTE,
  KERNEL_STREAM,
  KERNEL_WAIT_LOAD,
  KERNEL_SATURATE
} sched_kernel_e;

class ksc_sched_test extends ksc_corner_test;
  localparam int RegLine = 4;
  localparam int RegLoad = 12;

  int            control_loops = 4;
  int            flood_loops = 2;
  int            stream_loops = 16;
  int            compute_length = 600;
  int            launched_kind[sched_kernel_e];
  int            issued_read[int][int];
  int            reclaimed_read[int][int];

  function new(string name, ksc_env env);
    super.new(name, env);
  endfunction

  // Point RegLine at the launch's slice, one 128-byte line per lane
  function void line_pointer(ksc_kernel k);
    void'(k.add(ksc_asm::shli(RegLine, RegLane, 7)));
    void'(k.add(ksc_asm::s2r(RegTemp, SR_ARG)));
    void'(k.add(ksc_asm::iadd(RegLine, RegLine, RegTemp)));
  endfunction

  function void loop_end(ksc_kernel k, int top, int count, int pred = 2);
    void'(k.add(ksc_asm::iaddi(RegStep, RegStep, 1)));
    void'(k.add(ksc_asm::isetpi(pred, RegStep, count, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), pred)));
  endfunction

  // If/else on lane bits, with a coalesced load or store in the first nodes
  function void control_nest(ksc_kernel k, int level, int depth, ref int node);
    int join_ssy;
    int branch;
    int here = node++;
    if (level == depth) begin
      work(k);
      return;
    end
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 0, level);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    if (here < 4) void'(k.add(ksc_asm::ldg(RegLoad + here, RegOut, 32'h400 * here)));
    control_nest(k, level + 1, depth, node);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    if (here < 3) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * here, RegAcc)));
    control_nest(k, level + 1, depth, node);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    work(k);
  endfunction

  // Leaves that each store and exit, so the warp ends on several paths
  function void exit_nest(ksc_kernel k, int level, int depth);
    int join_ssy;
    int branch;
    if (level == depth) begin
      work(k);
      store_results(k);
      void'(k.add(ksc_asm::exit_warp()));
      return;
    end
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 0, depth - 1 - level);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    exit_nest(k, level + 1, depth);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    exit_nest(k, level + 1, depth);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    void'(k.add(ksc_asm::exit_warp()));
  endfunction

  // Loop over a four-deep divergent nest with INT, FMA, loads and stores, then exit on four paths
  function ksc_kernel control_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int top;
    int node;
    line_pointer(k);
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    node = 0;
    control_nest(k, 0, 4, node);
    loop_end(k, top, control_loops);
    for (int r = RegLoad; r < RegLoad + 4; r++)
      void'(k.add(ksc_asm::stg(RegOut, 1024 + 128 * (r - RegLoad), r)));
    exit_nest(k, 0, 2);
    return k;
  endfunction

  // Sixteen reconvergence entries: five lane-bit splits, then a chain of uniform branches
  function void nest_tree(ksc_kernel k, int level, int chain);
    int join_ssy;
    int branch;
    if (level == 5) begin
      int pushes[$];
      for (int c = 0; c < chain; c++) begin
        pushes.push_back(k.add(ksc_asm::ssy(0)));
        lane_bit(k, 1, c % 5);
        branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
        work(k);
        k.patch(branch, k.here());
      end
      work(k);
      while (pushes.size() > 0) begin
        void'(k.add(ksc_asm::sync()));
        k.patch(pushes.pop_back(), k.here());
      end
      return;
    end
    join_ssy = k.add(ksc_asm::ssy(0));
    lane_bit(k, 0, level);
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    nest_tree(k, level + 1, chain);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    work(k);
    nest_tree(k, level + 1, chain);
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
  endfunction

  function ksc_kernel nest_kernel(string name);
    ksc_kernel k = start_kernel(name);
    nest_tree(k, 0, 6);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Split lanes 15 to 31 off, then peel lanes 0 to 13 one per level down to one thread
  function ksc_kernel peel_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int join_ssy;
    int branch;
    join_ssy = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::isetpi(0, RegLane, 15, CMP_LT, 1)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    work(k);
    void'(k.add(ksc_asm::sync()));
    k.patch(branch, k.here());
    for (int j = 0; j < 14; j++) begin
      void'(k.add(ksc_asm::isetpi(0, RegLane, j, CMP_NE)));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
      work(k);
      void'(k.add(ksc_asm::sync()));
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

  function ksc_kernel exit32_kernel(string name);
    ksc_kernel k = start_kernel(name);
    exit_nest(k, 0, 5);
    return k;
  endfunction

  // Read three registers of one bank per instruction, since r, r+4 and r+8 share a bank
  function ksc_kernel conflict_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int top;
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    for (int n = 0; n < 12; n++) begin
      int rd = 12 + (n + 1) % 4;
      case (n % 6)
        1: void'(k.add(ksc_asm::fdot2(rd, 4 + n % 4, 8 + n % 4, 12 + n % 4)));
        2: void'(k.add(ksc_asm::imad(rd, 4 + n % 4, 8 + n % 4, 12 + n % 4)));
        4: void'(k.add(ksc_asm::hfma2(rd, 4 + n % 4, 8 + n % 4, 12 + n % 4)));
        5: void'(k.add(ksc_asm::idp4(rd, 4 + n % 4, 8 + n % 4, 12 + n % 4)));
        default: void'(k.add(ksc_asm::ffma(rd, 4 + n % 4, 8 + n % 4, 12 + n % 4)));
      endcase
    end
    loop_end(k, top, 48);
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Loads of 32 lines each into four registers, `loops` times
  function ksc_kernel load_kernel(string name, int loops, bit use_results);
    ksc_kernel k = start_kernel(name);
    int top;
    line_pointer(k);
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    for (int n = 0; n < 4; n++) void'(k.add(ksc_asm::ldg(RegLoad + n, RegLine, 32'h1000 * n)));
    if (use_results)
      for (int n = 0; n < 4; n++) void'(k.add(ksc_asm::iadd(RegAcc, RegAcc, RegLoad + n)));
    loop_end(k, top, loops);
    for (int n = 0; n < 4; n++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * n, RegLoad + n)));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Independent INT and FMA work, so the warp is always ready
  function ksc_kernel compute_kernel(string name);
    ksc_kernel k = start_kernel(name);
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    for (int n = 0; n < compute_length; n++)
      if (n % 2 == 0) void'(k.add(ksc_asm::iaddi(4 + (n / 2) % 4, 4 + (n / 2) % 4, n)));
      else void'(k.add(ksc_asm::fadd(12 + (n / 2) % 4, 12 + (n / 2) % 4, RegOne)));
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // INT, FMA and stores with an empty mask in turn, so the warps can fill every issue cycle
  function ksc_kernel saturate_kernel(string name);
    ksc_kernel k = start_kernel(name);
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::i2f(r, RegLane, 0)));
    void'(k.add(ksc_asm::isetpi(3, RegLane, 0, CMP_LT, 1)));
    for (int n = 0; n < compute_length; n++)
      case (n % 3)
        0: void'(k.add(ksc_asm::iaddi(4 + (n / 3) % 4, 4 + (n / 3) % 4, n)));
        1: void'(k.add(ksc_asm::fadd(12 + (n / 3) % 4, 12 + (n / 3) % 4, RegOne)));
        default: void'(k.add(ksc_asm::guard(ksc_asm::stg(RegOut, 1024, RegAcc), 3)));
      endcase
    for (int r = 4; r < 8; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    for (int r = 12; r < 16; r++) void'(k.add(ksc_asm::stg(RegOut, 256 + 128 * r, r)));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  task launch_kind(int part, sched_kernel_e kind, output ksc_launch_item item);
    string label = $sformatf("p%0d_%s_%0d", part, kind.name(), launched_kind[kind]++);
    case (kind)
      KERNEL_CONTROL: launch_warp(control_kernel(label), part, 16, '1, item);
      KERNEL_NEST_SINGLE: launch_warp(nest_kernel(label), part, 16, mask_t'(1) << $urandom_range(0, 31), item);
      KERNEL_PEEL16: launch_warp(peel_kernel(label), part, 16, '1, item);
      KERNEL_EXIT32: launch_warp(exit32_kernel(label), part, 16, '1, item);
      KERNEL_CONFLICT: launch_warp(conflict_kernel(label), part, 16, '1, item);
      KERNEL_FLOOD: launch_warp(load_kernel(label, flood_loops, 0), part, 16, '1, item);
      KERNEL_STREAM: launch_warp(load_kernel(label, stream_loops, 0), part, 16, '1, item);
      KERNEL_WAIT_LOAD: launch_warp(load_kernel(label, 2, 1), part, 16, '1, item);
      KERNEL_SATURATE: launch_warp(saturate_kernel(label), part, 16, '1, item);
      default: launch_warp(compute_kernel(label), part, 16, '1, item);
    endcase
  endtask

  // Keep a partition supplied with warps of each kind in the list until stop_feed is set. Each kind is
  // launched once per sub-core in a row, so the distributor, which places a warp on the sub-core with
  // more free slots, gives every sub-core the same mix.
  task keep_resident(int part, sched_kernel_e kinds[$], int per_kind);
    int ids[int][$];
    ksc_launch_item item;
    foreach (kinds[i]) ids[i] = {};
    while (!stop_feed) begin
      bit launched = 0;
      foreach (kinds[i]) begin
        for (int j = ids[i].size() - 1; j >= 0; j--)
          if (rsb.records.exists(ids[i][j]) && rsb.records[ids[i][j]].done) ids[i].delete(j);
        repeat (TbSubCores)
          if (ids[i].size() < per_kind) begin
            launch_kind(part, kinds[i], item);
            ids[i].push_back(item.launch.launch_id);
            launched = 1;
          end
      end
      if (!launched) wait_cycles(16);
    end
  endtask

  // Read ISSUED of the given partitions, and RECLAIMED too, once in each of `windows` windows. The
  // whole register is kept, sub-core 0 in [10:0] and sub-core 1 in [26:16].
  task measure(int windows, bit [NumParts-1:0] parts, bit reclaimed, string phase, output int seen[$]);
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
        issued_read[seen[w]][p] = data;
        line = {line, $sformatf(" ISSUED[%0d] %0d", p, data[10:0])};
        if (TbSubCores > 1) line = {line, $sformatf("/%0d", data[26:16])};
        if (reclaimed) begin
          env.apb.read(part_reg(p, PartReclaimed), data);
          reclaimed_read[seen[w]][p] = data;
          line = {line, $sformatf(" RECLAIMED[%0d] %0d", p, data[10:0])};
          if (TbSubCores > 1) line = {line, $sformatf("/%0d", data[26:16])};
        end
      end
      $display("%s", line);
    end
  endtask
endclass

// Partition 0 with control flow and memory against partitions that flood every shared unit
class ksc_isolation_control_test extends ksc_sched_test;
  int level[NumParts] = '{3, 0, 0, 0};
  bit enforce = 1;
  string variant = "control";
  int solo_seen[$];
  int busy_seen[$];

  function new(ksc_env env, string name);
    super.new(name, env);
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.monitor.done_stall_percent = 0;
    if (name == "isolation_control_equal") begin
      level = '{0, 0, 0, 0};
      enforce = 0;
      variant = "control_equal";
    end
  endfunction

  virtual task configure();
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    for (int p = 0; p < NumParts; p++) env.apb.write(part_reg(p, PartCtrl), level[p] | CtrlIrqEnable);

    // Keep both watchdogs armed on partition 0, which must never trip them at the highest level
    if (level[0] > level[1]) env.apb.write(part_reg(0, PartWdStarve), 8);
    env.apb.write(part_reg(0, PartWdProgress), 4096);
    env.enable(0);
    watch_part[0] = 1;
    $display("[test] %s: levels %0d %0d %0d %0d, budgets 256, memory latency 400", name, level[0],
             level[1], level[2], level[3]);
  endtask

  virtual task stimulus();
    fork
      keep_resident(0, '{KERNEL_CONTROL}, per_core(8));
    join_none
    wait_cycles(2048);
    measure(4, 4'b0001, 0, "solo", solo_seen);

    // Flood from partitions 1 to 3 and let the memory fill up
    for (int p = 1; p < NumParts; p++) env.enable(p);
    fork
      keep_resident(1, '{KERNEL_FLOOD, KERNEL_NEST_SINGLE, KERNEL_PEEL16}, per_core(3));
      keep_resident(2, '{KERNEL_NEST_SINGLE, KERNEL_PEEL16, KERNEL_EXIT32, KERNEL_CONFLICT}, per_core(2));
      keep_resident(3, '{KERNEL_CONFLICT, KERNEL_EXIT32}, per_core(4));
    join_none
    wait_cycles(2048);
    measure(8, 4'b0001, 0, "loaded", busy_seen);
    stop_feed = 1;
    $display("[test] %s: retires by partition %0d %0d %0d %0d; memory up to %0d outstanding", name,
             rsb.part_retires[0], rsb.part_retires[1], rsb.part_retires[2], rsb.part_retires[3],
             env.memory.max_outstanding);
  endtask

  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++)
      void'(env.window.isolation_figure(0, solo_seen, busy_seen, variant, env.sb, enforce, 250, 0.98, sc));
  endtask
endclass

// A partition whose own warps flood the memory beside always-ready compute warps
class ksc_isolation_mixed_test extends ksc_sched_test;
  int busy_seen[$];
  int none[$];

  function new(ksc_env env);
    super.new("isolation_mixed", env);
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.monitor.done_stall_percent = 0;

    // Keep the compute warps in their body past the last measured window, since their final stores
    // queue behind the flood for the partition's memory context
    compute_length = 1000;
  endfunction

  virtual task configure();
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    env.apb.write(part_reg(0, PartCtrl), 3);
    for (int p = 0; p < NumParts; p++) env.enable(p);
    watch_part[0] = 1;
  endtask

  virtual task stimulus();
    for (int p = 0; p < NumParts; p++) begin
      automatic int part = p;
      fork
        keep_resident(part, '{KERNEL_FLOOD, KERNEL_COMPUTE}, per_core(4));
      join_none
    end
    wait_cycles(3072);
    measure(8, 4'b0001, 0, "loaded", busy_seen);
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++)
      void'(env.window.isolation_figure(0, none, busy_seen, "mixed", env.sb, 1, 250, 0.0, sc));
  endtask
endclass

// Slack reclaim on partition 0 beside a partition at its full budget and one without reclaim
class ksc_reclaim_test extends ksc_sched_test;
  localparam int Budget0 = 128;
  localparam int Budget1 = 256;
  localparam int Budget2 = 128;
  int on_seen[$];
  int off_seen[$];

  function new(ksc_env env);
    super.new("reclaim", env);
    rsb.expect_no_reclaim = 0;
    compute_length = 500;
  endfunction

  virtual task configure();
    env.apb.write(part_reg(0, PartBudget), Budget0);
    env.apb.write(part_reg(1, PartBudget), Budget1);
    env.apb.write(part_reg(2, PartBudget), Budget2);
    env.apb.write(part_reg(0, PartCtrl), CtrlSlack);
    for (int p = 0; p < 3; p++) env.enable(p);
    for (int p = 0; p < 3; p++) watch_part[p] = 1;
  endtask

  virtual task stimulus();
    for (int p = 0; p < 3; p++) begin
      automatic int part = p;
      fork
        keep_resident(part, '{KERNEL_COMPUTE}, per_core(part == 2 ? 4 : 8));
      join_none
    end
    wait_cycles(2048);
    measure(4, 4'b0111, 1, "slack on", on_seen);

    // Turn reclaim off, and skip the window in which the change lands
    env.apb.write(part_reg(0, PartCtrl), 0);
    wait_cycles(1024);
    measure(3, 4'b0111, 1, "slack off", off_seen);
    stop_feed = 1;
  endtask

  // Check one window of a partition in one sub-core on the exact count, which the window checker holds
  // equal to the registers
  function void judge(int part, int window, int budget, bit slack, bit full, int sc);
    ksc_window_count_t c = env.window.count(part, window, sc);
    int plain = c.issued - c.reclaimed;
    int issued = issued_read[window][part][16 * sc +: 11];
    int taken = reclaimed_read[window][part][16 * sc +: 11];
    if (c.issued != issued || c.reclaimed != taken)
      env.sb.fail($sformatf("window %0d: partition %0d sub-core %0d counted %0d issues and %0d reclaimed, ISSUED %0d RECLAIMED %0d",
                            window, part, sc, c.issued, c.reclaimed, issued, taken));
    if (plain > budget)
      env.sb.fail($sformatf("window %0d: partition %0d sub-core %0d made %0d issues within budget, budget %0d", window,
                            part, sc, plain, budget));
    if (!slack && c.reclaimed > 0)
      env.sb.fail($sformatf("window %0d: partition %0d sub-core %0d reclaimed %0d slots with reclaim off", window,
                            part, sc, c.reclaimed));
    if (slack && (c.reclaimed == 0 || plain != budget))
      env.sb.fail($sformatf("window %0d: partition %0d sub-core %0d reclaimed %0d slots after %0d of its %0d", window,
                            part, sc, c.reclaimed, plain, budget));
    if (full && c.issued != budget)
      env.sb.fail($sformatf("window %0d: partition %0d sub-core %0d issued %0d, budget %0d", window, part, sc,
                            c.issued, budget));
  endfunction

  virtual task run();
    string taken = "";
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++) begin
      taken = "";
      for (int p = 0; p < 3; p++) env.window.show(p, on_seen[0], off_seen[$], sc);
      foreach (on_seen[i]) begin
        judge(0, on_seen[i], Budget0, 1, 0, sc);
        judge(1, on_seen[i], Budget1, 0, 1, sc);
        judge(2, on_seen[i], Budget2, 0, 1, sc);
        taken = {taken, $sformatf("%s%0d", i == 0 ? "" : ",", reclaimed_read[on_seen[i]][0][16 * sc +: 11])};
      end
      foreach (off_seen[i]) begin
        judge(0, off_seen[i], Budget0, 0, 1, sc);
        judge(1, off_seen[i], Budget1, 0, 1, sc);
        judge(2, off_seen[i], Budget2, 0, 1, sc);
      end
      $display("RECLAIM reclaimed=%s budget=%0d partition1=%0d/%0d partition2=%0d/%0d subcore=%0d", taken, Budget0,
               issued_read[on_seen[0]][1][16 * sc +: 11], Budget1, issued_read[on_seen[0]][2][16 * sc +: 11],
               Budget2, sc);
    end
  endtask
endclass

// Starvation and progress watchdogs, each tripped on one partition while the others run
class ksc_watchdog_test extends ksc_sched_test;
  localparam int ProgressLimit = 2000;
  int     starve_limit = 4;
  string  kind;
  int     victim = 1;
  bit     hold;
  bit     held_tags[int];
  longint last_retire;
  longint last_retire_in[TbSubCores];
  longint fired = -1;
  longint longest_gap;
  longint longest_gap_at;

  function new(ksc_env env, string name);
    super.new(name, env);
    kind = name.substr(9, name.len() - 1);
    env.memory.latency_min = 20;
    env.memory.latency_max = 60;
    expect_faults(victim);
    void'($value$plusargs("STARVE_LIMIT=%d", starve_limit));
  endfunction

  virtual task configure();
    int level[NumParts] = '{3, 0, 2, 1};
    for (int p = 0; p < NumParts; p++) env.apb.write(part_reg(p, PartCtrl), level[p] | CtrlIrqEnable);

    // Arm the watchdog on the victim, and both on partition 0, which must stay quiet
    if (kind == "starve") env.apb.write(part_reg(victim, PartWdStarve), starve_limit);
    else env.apb.write(part_reg(victim, PartWdProgress), ProgressLimit);
    env.apb.write(part_reg(0, PartWdStarve), 8);
    env.apb.write(part_reg(0, PartWdProgress), 4096);
    for (int p = 0; p < NumParts; p++) env.enable(p);
    for (int p = 0; p < NumParts; p++) watch_part[p] = p != victim;
  endtask

  // Keep the victim's memory responses back while hold is set
  task hold_memory();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.mem_req_valid && env.vif.mem_req_ready && env.vif.mem_req.part == victim && hold)
        held_tags[int'(env.vif.mem_req.tag)] = 1;
      foreach (env.memory.pending[i])
        if (held_tags.exists(int'(env.memory.pending[i].rsp.tag)))
          env.memory.pending[i].due = hold ? ksc_clock::cycle + 1_000_000 : ksc_clock::cycle;
      if (!hold) held_tags.delete();
    end
  endtask

  // Note the victim's last retire and the first rise of its interrupt
  task watch_victim();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && env.vif.retire[sc][l].part == victim) begin
            if (last_retire > 0 && ksc_clock::cycle - last_retire > longest_gap) begin
              longest_gap = ksc_clock::cycle - last_retire;
              longest_gap_at = ksc_clock::cycle;
            end
            last_retire = ksc_clock::cycle;
            last_retire_in[sc] = ksc_clock::cycle;
          end
      if (fired < 0 && env.vif.irq[victim] === 1'b1) fired = ksc_clock::cycle;
    end
  endtask

  function string last_retires_text();
    string text = "";
    foreach (last_retire_in[sc]) text = {text, $sformatf(" %0d", last_retire_in[sc])};
    return text;
  endfunction

  task check_flags(int part, word_t want, string when);
    word_t fault;
    env.apb.read(part_reg(part, PartFault), fault);
    if ((fault & (FaultStarve | FaultProgress)) != want)
      env.sb.fail($sformatf("%s: FAULT of partition %0d is %08h, expected watchdog flags %08h", when,
                            part, fault, want));
    if (env.vif.irq[part] !== (want != 0))
      env.sb.fail($sformatf("%s: irq_o[%0d] is %b", when, part, env.vif.irq[part]));
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    int waited = 0;
    int seen[$];
    fork
      hold_memory();
      watch_victim();
    join_none
    if (kind == "starve") begin
      for (int p = 0; p < NumParts; p++) begin
        automatic int part = p;
        if (p == victim) continue;
        fork
          keep_resident(part, '{KERNEL_SATURATE}, per_core(8));
        join_none
      end
      wait_cycles(300);
      for (int n = 0; n < per_core(4); n++) launch_kind(victim, KERNEL_COMPUTE, item);
    end else begin
      hold = 1;
      for (int p = 0; p < NumParts; p++) begin
        automatic int part = p;
        if (p == victim) continue;
        fork
          keep_resident(part, '{KERNEL_COMPUTE, KERNEL_WAIT_LOAD}, per_core(3));
        join_none
      end
      for (int n = 0; n < per_core(2); n++) launch_kind(victim, KERNEL_WAIT_LOAD, item);
    end

    // Wait for the victim's interrupt
    if (kind == "starve") measure(2, 4'b1111, 0, "starving", seen);
    while (fired < 0 && waited < 8 * ProgressLimit) begin
      wait_cycles(16);
      waited += 16;
    end
    if (fired < 0) env.sb.fail($sformatf("%s watchdog of partition %0d never raised irq_o", kind, victim));
    else if (kind == "progress")
      $display("[test] %s: irq_o[%0d] rose %0d cycles after the partition's last retire, limit %0d",
               name, victim, fired - last_retire, ProgressLimit);

    // Each sub-core's scheduler counts from its own last retire of the partition, and the first to
    // reach the limit sets the flag
    if (kind == "progress" && TbSubCores > 1) begin
      for (int sc = 0; sc < TbSubCores; sc++)
        if (last_retire_in[sc] > 0 && last_retire_in[sc] < last_retire) last_retire = last_retire_in[sc];
      $display("[test] %s: last retires of partition %0d by sub-core%s, irq_o %0d cycles after the earliest",
               name, victim, last_retires_text(), fired - last_retire);
    end
    else $display("[test] %s: irq_o[%0d] rose at cycle %0d", name, victim, fired);
    $display("[test] %s: longest gap between retires of partition %0d so far %0d cycles, ending in cycle %0d",
             name, victim, longest_gap, longest_gap_at);
    if (kind == "progress" && fired >= 0 &&
        (fired - last_retire < ProgressLimit || fired - last_retire > ProgressLimit + FaultLimit))
      env.sb.fail($sformatf("progress watchdog rose %0d cycles after the last retire, limit %0d",
                            fired - last_retire, ProgressLimit));
    check_flags(victim, kind == "starve" ? FaultStarve : FaultProgress, "after the trip");
    expect_state(victim, PART_RUNNING, "after the trip");
    for (int p = 0; p < NumParts; p++) if (p != victim) check_flags(p, 0, "after the trip");

    // Let the victim go on, and clear its flag
    hold = 0;
    env.apb.write(part_reg(victim, PartWdStarve), 0);
    env.apb.write(part_reg(victim, PartWdProgress), 0);
    env.apb.write(part_reg(victim, PartFault), FaultClearAll);
    check_flags(victim, 0, "after the clear");
    wait_cycles(4096);
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    for (int p = 0; p < NumParts; p++) check_flags(p, 0, "at the end");
    foreach (rsb.records[id])
      if (rsb.records[id].item.launch.part == victim && rsb.final_status[id] != DONE_OK)
        env.sb.fail($sformatf("launch %0d of partition %0d completed %s", id, victim,
                              rsb.final_status[id].name()));
  endtask
endclass

// Memory responses taken per cycle with a fast memory and loads of 32 lines each
class ksc_mem_rate_test extends ksc_sched_test;
  localparam int Span = 4096;
  localparam real Target = 0.9;
  int accepted;
  int requests;

  function new(ksc_env env);
    super.new("mem_rate", env);
    env.memory.latency_min = 1;
    env.memory.latency_max = 4;
    env.memory.stall_percent = 0;
    env.monitor.done_stall_percent = 0;
  endfunction

  virtual task configure();
    for (int p = 0; p < NumParts; p++) env.enable(p);
  endtask

  task count_span();
    for (int c = 0; c < Span; c++) begin
      @(posedge env.vif.clk);
      if (env.vif.mem_rsp_valid === 1'b1 && env.vif.mem_rsp_ready === 1'b1) accepted++;
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1) requests++;
    end
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    real rate;
    for (int p = 0; p < NumParts; p++)
      for (int n = 0; n < 2; n++) launch_kind(p, KERNEL_STREAM, item);
    wait_cycles(1000);
    count_span();
    rate = real'(accepted) / Span;
    $display("MEM_RATE responses=%0d requests=%0d cycles=%0d rate=%0.3f target=%0.2f result=%s", accepted,
             requests, Span, rate, Target, rate >= Target ? "MET" : "MISSED");
    if (rate < Target)
      env.sb.fail($sformatf("memory responses taken at %0.3f per cycle, target %0.2f", rate, Target));
  endtask
endclass

// Build a test of this file by name, or return null
function automatic ksc_test sched_test(string name, ksc_env env);
  case (name)
    "isolation_control", "isolation_control_equal": begin
      automatic ksc_isolation_control_test t = new(env, name);
      return t;
    end
    "isolation_mixed": begin
      automatic ksc_isolation_mixed_test t = new(env);
      return t;
    end
    "reclaim": begin
      automatic ksc_reclaim_test t = new(env);
      return t;
    end
    "watchdog_starve", "watchdog_progress": begin
      automatic ksc_watchdog_test t = new(env, name);
      return t;
    end
    "mem_rate": begin
      automatic ksc_mem_rate_test t = new(env);
      return t;
    end
    default: return mem_test(name, env);
  endcase
endfunction
