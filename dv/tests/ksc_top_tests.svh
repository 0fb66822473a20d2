// Top-level tests

class ksc_test;
  string        name;
  ksc_env       env;
  ksc_kernel_gen gen;
  int unsigned  parts_used = 1;
  int unsigned  warps = 12;
  int unsigned  rejects = 0;
  int unsigned  reg_min = 8;
  int unsigned  reg_max = 40;
  int unsigned  full_mask_percent = 75;

  function new(string name, ksc_env env);
    this.name = name;
    this.env = env;
    gen = new();
    void'($value$plusargs("WARPS=%d", warps));
    void'($value$plusargs("REG_MIN=%d", reg_min));
    void'($value$plusargs("REG_MAX=%d", reg_max));
    void'($value$plusargs("BODY=%d", gen.body_length));
    void'($value$plusargs("DIVERGE=%d", gen.divergence_depth));
    void'($value$plusargs("W_INT=%d", gen.weight_int));
    void'($value$plusargs("W_FP=%d", gen.weight_fp));
    void'($value$plusargs("W_MEM=%d", gen.weight_mem));
    void'($value$plusargs("W_CONST=%d", gen.weight_const));
    void'($value$plusargs("PACKED=%d", gen.packed_percent));
    void'($value$plusargs("PARTS=%d", parts_used));
    void'($value$plusargs("REJECTS=%d", rejects));
    void'($value$plusargs("LAT_MIN=%d", env.memory.latency_min));
    void'($value$plusargs("LAT_MAX=%d", env.memory.latency_max));
    void'($value$plusargs("MEM_STALL=%d", env.memory.stall_percent));
    void'($value$plusargs("DONE_STALL=%d", env.monitor.done_stall_percent));
    void'($value$plusargs("IC_LAT_MAX=%d", env.icache.latency_max));
    void'($value$plusargs("IC_STALL=%d", env.icache.stall_percent));
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));
  endfunction

  virtual task configure();
    int blocks;
    if ($value$plusargs("REGION_BLOCKS=%d", blocks))
      for (int p = 0; p < parts_used; p++) env.set_region(p, 16 * p, 16 * p + blocks);
    for (int p = 0; p < parts_used; p++) env.enable(p);
  endtask

  // Queue random kernels spread over the partitions in use
  task launch_random(int count, int first_index = 0);
    for (int w = 0; w < count; w++) begin
      int regs = $urandom_range(reg_min, reg_max);
      int part = $urandom_range(0, parts_used - 1);
      mask_t mask = $urandom_range(0, 99) < full_mask_percent ? '1 : mask_t'($urandom());
      ksc_kernel kernel;
      if (mask == '0) mask = 32'h1;
      kernel = gen.generate_kernel($sformatf("random_%0d", first_index + w),
                                   32'h0001_0000 * (first_index + w + 1), regs);
      env.launch(env.make_launch(kernel, part, regs, mask));
    end
  endtask

  // Queue launches that must complete as REJECTED
  task launch_rejects(int count);
    for (int r = 0; r < count; r++) begin
      ksc_launch_item item = env.make_launch(null, $urandom_range(0, parts_used - 1), 8);
      case (r % 5)
        0: item.launch.reg_count = 0;
        1: item.launch.reg_count = 65 + $urandom_range(0, 62);
        2: item.launch.mask = '0;
        3: item.launch.cta_warps = 0;
        default: begin
          int blocks = env.sb.region_blocks[item.launch.part];
          if (blocks < 8) item.launch.reg_count = 8 * blocks + $urandom_range(1, 8);
          else item.launch.cta_warps = 0;
        end
      endcase
      env.launch(item);
    end
  endtask

  virtual task stimulus();
    launch_random(warps);
    launch_rejects(rejects);
  endtask

  virtual task run();
    env.start();
    env.reset(10);
    $display("[test] %s: reset released at cycle %0d", name, ksc_clock::cycle);
    env.apb.check(RegId, IdValue);
    env.wait_init();
    configure();
    $display("[test] %s: configured at cycle %0d", name, ksc_clock::cycle);
    stimulus();
    env.wait_done();
    $display("[test] %s: all launches completed at cycle %0d", name, ksc_clock::cycle);
    env.wait_ports_idle();
    env.final_checks();
  endtask

  function bit report();
    int unsigned errors = env.sb.errors + env.apb.errors + env.vif.assert_failures +
                          env.icache.errors + env.memory.errors + env.monitor.errors;
    env.summary(name);
    if (env.vif.assert_failures > 0)
      $display("[env] %0d interface assertion failures", env.vif.assert_failures);
    foreach (env.sb.status_count[s])
      $display("[env] status %s: %0d", s.name(), env.sb.status_count[s]);
    if (errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED with %0d errors", name, errors);
    return errors == 0;
  endfunction
endclass

// One warp and a handful of instructions
class ksc_smoke_test extends ksc_test;
  function new(ksc_env env);
    super.new("smoke", env);
  endfunction

  virtual task stimulus();
    ksc_kernel k = new("smoke", 32'h0000_1000);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::iaddi(2, 1, 5)));
    void'(k.add(ksc_asm::mov(3, 32'h3FC0_0000)));
    void'(k.add(ksc_asm::i2f(4, 2, 0)));
    void'(k.add(ksc_asm::ffma(5, 4, 3, 3)));
    void'(k.add(ksc_asm::shli(6, 1, 2)));
    void'(k.add(ksc_asm::s2r(7, SR_ARG)));
    void'(k.add(ksc_asm::iadd(6, 6, 7)));
    void'(k.add(ksc_asm::stg(6, 0, 5)));
    void'(k.add(ksc_asm::stg(6, 128, 2)));
    void'(k.add(ksc_asm::ldg(3, 6, 0)));
    void'(k.add(ksc_asm::exit_warp()));
    $display("[test] smoke kernel:\n%s", k.listing());
    env.launch(env.make_launch(k, 0, 8));
  endtask
endclass

// Random straight-line kernels, by default on one partition
class ksc_random_test extends ksc_test;
  function new(ksc_env env, string name = "random");
    super.new(name, env);
  endfunction
endclass

// Reset in mid-traffic, then a launch and an APB access at the first allowed cycle
class ksc_reset_test extends ksc_test;
  int unsigned reset_after = 400;

  function new(ksc_env env);
    super.new("reset", env);
    void'($value$plusargs("RESET_AFTER=%d", reset_after));
    env.memory.latency_max = 200;
    env.memory.keep_over_reset = 1;
    env.icache.keep_over_reset = 1;
    env.icache.latency_max = 60;
  endfunction

  virtual task run();
    ksc_launch_item item;
    ksc_launch_item first;
    ksc_kernel kernel;
    longint released;
    longint ready_seen;
    word_t data;

    env.start();
    env.reset(10);
    env.wait_init();
    configure();

    // Start traffic and cut it with an asynchronous reset
    launch_random(warps);
    repeat (reset_after + $urandom_range(0, 200)) @(posedge env.vif.clk);

    // Hold completions back so one is likely offered when reset hits
    env.monitor.done_stall_percent = 100;
    while (!env.vif.done_valid && env.sb.completed + 1 < env.sb.expected) @(posedge env.vif.clk);
    repeat ($urandom_range(0, 20)) @(posedge env.vif.clk);
    $display("[test] reset: asserting reset at cycle %0d with %0d of %0d launches done, %0d memory requests pending, done_valid_o %b",
             ksc_clock::cycle, env.sb.completed, env.sb.expected, env.memory.pending.size(),
             env.vif.done_valid);
    #3 env.vif.rst_n = 0;
    while (env.launcher.todo.try_get(item) != 0) item = null;
    repeat (3) @(posedge env.vif.clk);
    env.sb.abandon_all();
    env.model_mem.copy_from(env.mem);
    env.monitor.done_stall_percent = 10;

    // Release reset with launch_valid_i already high
    repeat (5) @(posedge env.vif.clk);
    kernel = gen.generate_kernel("after_reset", 32'h00F0_0000, 16);
    first = env.make_launch(kernel, 0, 16);
    env.launcher.gap_max = 0;
    env.reset(1);
    released = ksc_clock::cycle + 1;
    env.launch(first);

    // Check every port stays closed until the units leave reset on the third edge after release,
    // and that the response ports and the APB port open in the cycles that the interface gives
    for (int edges = 0; edges <= 3; edges++) begin
      @(negedge env.vif.clk);
      if (edges < 3 && (env.vif.pready || env.vif.launch_ready != '0 || env.vif.icache_rsp_ready != '0 ||
                        env.vif.mem_rsp_ready || env.vif.icache_req_valid != '0 ||
                        env.vif.mem_req_valid || env.vif.done_valid)) begin
        env.sb.fail($sformatf("a port is open %0d edges after release: pready %b launch_ready %b icache_rsp_ready %b mem_rsp_ready %b",
                              edges, env.vif.pready, env.vif.launch_ready,
                              env.vif.icache_rsp_ready, env.vif.mem_rsp_ready));
      end
      if (edges == 3) begin
        $display("[test] reset: first cycle out of reset, pready %b mem_rsp_ready %b icache_rsp_ready %b launch_ready %b",
                 env.vif.pready, env.vif.mem_rsp_ready, env.vif.icache_rsp_ready, env.vif.launch_ready);
        if (!env.vif.pready || !env.vif.mem_rsp_ready) begin
          env.sb.fail("the APB or memory response port is still closed in the first cycle out of reset");
        end

        // Expect the registered I-cache response ready one cycle later
        fork
          begin
            @(negedge env.vif.clk);
            $display("[test] reset: second cycle out of reset, icache_rsp_ready %b",
                     env.vif.icache_rsp_ready);
            if (env.vif.icache_rsp_ready !== '1) begin
              env.sb.fail("icache_rsp_ready_o still low in the second cycle out of reset");
            end
          end
        join_none
      end else begin
        @(posedge env.vif.clk);
      end
    end

    // Enable in the first cycle after the units leave reset, three edges after release
    $display("[test] reset: released at cycle %0d, APB enable starts at cycle %0d", released,
             ksc_clock::cycle + 1);
    env.apb.write(part_reg(0, PartCmd), CmdEnable);
    env.apb.read(part_reg(0, PartState), data);
    if (data[2:0] != PART_RUNNING) begin
      env.sb.fail($sformatf("partition 0 state %0d after an enable in the first cycle out of reset",
                            data[2:0]));
      env.apb.write(part_reg(0, PartCmd), CmdEnable);
    end
    env.apb.read(RegStatus, data);
    if (data[0]) env.sb.fail("STATUS.init_done already set a few cycles after reset");

    // Check the launch waits for the init sweep
    while (!env.vif.launch_ready[0]) @(posedge env.vif.clk);
    ready_seen = ksc_clock::cycle;
    $display("[test] reset: launch_ready_o[0] rose %0d cycles after release", ready_seen - released);
    if (ready_seen - released < 128)
      env.sb.fail($sformatf("launch_ready_o rose %0d cycles after reset, before the 128-cycle sweep",
                            ready_seen - released));
    env.apb.read(RegStatus, data);
    if (!data[0]) env.sb.fail("STATUS.init_done clear after launch_ready_o rose");
    env.launcher.gap_max = 4;
    for (int p = 1; p < parts_used; p++) env.enable(p);

    // Run more traffic to completion
    launch_random(warps / 2, warps);
    env.wait_done();
    env.wait_ports_idle();
    env.final_checks();
  endtask
endclass

// Sustained issue rate of a non-divergent ALU and FMA mix with 24 resident warps
class ksc_throughput_test extends ksc_test;
  real target = 0.8;
  bit  measured;
  real measured_ipc;

  function new(ksc_env env);
    super.new("throughput", env);
    warps = 24 * TbSubCores;
    reg_min = 16;
    reg_max = 16;
    full_mask_percent = 100;
    gen.body_length = 480;
    void'($value$plusargs("BODY=%d", gen.body_length));
    gen.weight_int = 45;
    gen.weight_const = 5;
    gen.weight_fp = 50;
    gen.weight_mem = 0;
    gen.divergence_depth = 0;
    void'($value$plusargs("REG_MIN=%d", reg_min));
    void'($value$plusargs("REG_MAX=%d", reg_max));
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots];

    // Give partition 0 the whole budget, 24 slots of every sub-core and the whole register file
    for (int p = 1; p < NumParts; p++) begin
      env.apb.write(part_reg(p, PartBudget), 0);
      env.set_region(p, 64, 64);
    end
    env.apb.write(part_reg(0, PartBudget), 1024);
    env.set_region(0, 0, 64);
    for (int s = 0; s < NumSlots; s++) owner[s] = s < 24 ? 2'd0 : 2'd3;
    env.set_slot_owners(owner);
    env.apb.check(RegSlotOwner0, 32'h0000_0000);
    env.apb.check(RegSlotOwner1, 32'hFFFF_0000);
    if (TbSubCores > 1) begin
      env.apb.check(RegSlotOwner2, 32'h0000_0000);
      env.apb.check(RegSlotOwner3, 32'hFFFF_0000);
    end
    env.apb.check(part_reg(0, PartBudget), 1024, 32'h7FF);
    env.apb.check(part_reg(0, PartRegion), 32'h0040_0000, 32'h007F_007F);
    env.enable(0);
  endtask

  virtual task stimulus();
    fork
      measure();
    join_none
    launch_random(warps);
  endtask

  // Count each sub-core's retires from the cycle the last launch is accepted, and from the cycle every
  // warp has retired an instruction, to the first completion. The target applies to every sub-core.
  task measure();
    longint resident_cycle;
    longint resident_retires[TbSubCores];
    longint running_cycle = -1;
    longint running_retires[TbSubCores];
    real ipc = 0.0;
    real running_ipc = 0.0;
    real total = 0.0;
    string per_subcore = "";
    while (env.launcher.accepted_count < warps && env.sb.completed == 0) @(posedge env.vif.clk);
    resident_cycle = ksc_clock::cycle;
    resident_retires = env.monitor.retires_of;
    if (env.sb.completed != 0)
      env.sb.fail($sformatf("a warp completed before all %0d were launched", warps));
    while (env.sb.completed == 0) begin
      if (running_cycle < 0 && env.sb.started() == warps) begin
        running_cycle = ksc_clock::cycle;
        running_retires = env.monitor.retires_of;
      end
      @(posedge env.vif.clk);
    end
    for (int sc = 0; sc < TbSubCores; sc++) begin
      real rate = real'(env.monitor.retires_of[sc] - resident_retires[sc]) / real'(ksc_clock::cycle - resident_cycle);
      real running = running_cycle < 0 ? 0.0 :
          real'(env.monitor.retires_of[sc] - running_retires[sc]) / real'(ksc_clock::cycle - running_cycle);
      $display("[test] throughput: sub-core %0d, %0d retires in %0d cycles from the last launch at cycle %0d, %0.3f per cycle once all warps ran",
               sc, env.monitor.retires_of[sc] - resident_retires[sc], ksc_clock::cycle - resident_cycle,
               resident_cycle, running);
      per_subcore = {per_subcore, $sformatf("%s%0.3f", sc == 0 ? "" : ",", rate)};
      total += rate;
      if (sc == 0 || rate < ipc) ipc = rate;
      if (sc == 0 || running < running_ipc) running_ipc = running;
    end
    if (running_cycle < 0)
      $display("[test] throughput: only %0d of %0d warps retired an instruction before the first completion",
               env.sb.started(), warps);
    else
      $display("[test] throughput: all warps running from cycle %0d", running_cycle);
    $display("THROUGHPUT ipc=%0.3f target=%0.2f warps=%0d running_ipc=%0.3f subcores=%s total_ipc=%0.3f result=%s",
             ipc, target, warps, running_ipc, per_subcore, total, ipc >= target ? "MET" : "MISSED");
    if (ipc < target) env.sb.fail($sformatf("throughput %0.3f of a sub-core below the %0.2f target", ipc, target));
    measured_ipc = ipc;
    measured = 1;
  endtask

  virtual task run();
    super.run();
    if (!measured) env.sb.fail("throughput was never measured");
  endtask
endclass

// Random kernels with one trapping instruction each, beside clean warps
class ksc_traps_test extends ksc_test;
  localparam word_t ErrorLine = 32'h3F80;

  function new(ksc_env env);
    super.new("traps", env);
    gen.body_length = 16;
    env.memory.latency_max = 120;
    env.icache.latency_max = 30;
  endfunction

  function word_t region_base(bit [15:0] launch_id, word_t arg);
    return arg + (word_t'(launch_id) << ksc_kernel_gen::RegionShift);
  endfunction

  // Build a kernel and put the trap at a random point of its body
  task launch_trap(int kind);
    int regs = $urandom_range(8, 40);
    ksc_kernel kernel = gen.generate_kernel($sformatf("trap_%0d", kind),
                                            32'h0100_0000 + 32'h0001_0000 * kind, regs);
    ksc_launch_item item = env.make_launch(kernel, 0, regs);
    int at = 10 + $urandom_range(0, gen.body_length);
    word_t line = region_base(item.launch.launch_id, item.launch.arg) + ErrorLine;
    inst_word_t trap;
    case (kind)
      0: trap = ksc_asm::ldg(6, ksc_kernel_gen::RegLinear, 2);
      1: trap = ksc_asm::sts(ksc_kernel_gen::RegStrided, 1, 6);
      2: begin
        trap = ksc_asm::ldg(6, ksc_kernel_gen::RegLinear, ErrorLine);
        env.mem.mark_bad(0, 0, line);
        env.model_mem.mark_bad(0, 0, line);
      end
      3: begin
        trap = ksc_asm::stg(ksc_kernel_gen::RegLinear, ErrorLine, 7);
        env.mem.mark_bad(0, 0, line);
        env.model_mem.mark_bad(0, 0, line);
      end
      4: begin
        trap = ksc_asm::lds(6, ksc_kernel_gen::RegLinear, ErrorLine);
        env.mem.mark_bad(1, 0, line);
        env.model_mem.mark_bad(1, 0, line);
      end
      5: trap = ksc_asm::encode(ksc_asm::free_opcode($urandom_range(0, ksc_asm::FreeOpcodes - 1)), 6, 1,
                               1);
      6: begin
        opcode_e rounding[$] = '{OP_FFMA, OP_HADD2, OP_HFMA2, OP_F2H2, OP_FDOT2};
        trap = ksc_asm::encode(rounding[$urandom_range(0, rounding.size() - 1)], 6, 1, 1, 0, 0,
                               ksc_asm::rform(2, 5 + $urandom_range(0, 2)));
      end
      7: begin
        case ($urandom_range(0, 2))
          0: trap = ksc_asm::encode(OP_H2F, 6, 1, 0, 0, 2 + $urandom_range(0, 5));
          1: trap = ksc_asm::encode(OP_IDP4, 6, 1, 1, 0, 4 + $urandom_range(0, 3), ksc_asm::rform(2));
          default: trap = ksc_asm::ri(OP_LOP, 6, 1, 3, 4 + $urandom_range(0, 3));
        endcase
      end
      8: trap = ksc_asm::encode($urandom_range(0, 1) ? OP_IDP4 : OP_IMAD, 6, 1, 1, 1, 0,
                                ksc_asm::rform(2));
      9: trap = ksc_asm::iadd(regs, 1, 1);
      10: trap = ksc_asm::fadd(6, 1, regs + $urandom_range(0, 63 - regs));
      11: trap = ksc_asm::sync();
      default: trap = ksc_asm::nop();
    endcase
    kernel.insert(at, trap);

    // Push past the stack depth, spoil a fetch line, or follow a late trap with an early one
    if (kind == 12) for (int n = 0; n < 17; n++) kernel.insert(at, ksc_asm::ssy(kernel.base));
    if (kind == 13) env.code.mark_bad(kernel.base + 8 * at);
    if (kind == 14) begin
      kernel.insert(at, ksc_asm::encode(opcode_e'(6'h3F)));
      kernel.insert(at, ksc_asm::stg(ksc_kernel_gen::RegLinear, ErrorLine, 7));
      env.mem.mark_bad(0, 0, line);
      env.model_mem.mark_bad(0, 0, line);
    end
    env.launch(item);
  endtask

  virtual task stimulus();
    for (int kind = 0; kind < 15; kind++) begin
      launch_trap(kind);
      if (kind % 3 == 0) launch_random(1, 100 + kind);
    end
  endtask
endclass

// CTA barriers: each warp stores, waits, then reads its neighbour's store
class ksc_barrier_test extends ksc_test;
  localparam word_t ExchangeBase = 32'h2000_0000;

  function new(ksc_env env);
    super.new("barrier", env);
    env.memory.latency_min = 20;
    env.memory.latency_max = 150;
  endfunction

  // Warp index in arg; one word per lane in a 128-byte row per warp
  function ksc_kernel exchange_kernel(string name, word_t base, int warps, bit shared,
                                      bit trap_before_store, word_t exchange);
    ksc_kernel k = new(name, base);
    void'(k.add(ksc_asm::s2r(1, SR_ARG)));
    void'(k.add(ksc_asm::s2r(2, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 2, 2)));
    void'(k.add(ksc_asm::iaddi(3, 1, 1)));
    void'(k.add(ksc_asm::ri(OP_LOP, 3, 3, warps == 4 ? 3 : 1, LOP_AND)));
    void'(k.add(ksc_asm::shli(4, 1, 7)));
    void'(k.add(ksc_asm::iadd(4, 4, 2)));
    void'(k.add(ksc_asm::iaddi(4, 4, exchange)));
    void'(k.add(ksc_asm::shli(5, 3, 7)));
    void'(k.add(ksc_asm::iadd(5, 5, 2)));
    void'(k.add(ksc_asm::iaddi(5, 5, exchange)));
    void'(k.add(ksc_asm::s2r(6, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::imad(6, 6, 2, 1)));
    // The trapping warp's store is misaligned in place of its own. A store behind the trap could still
    // issue and be read across the barrier before the model has stepped it.
    if (trap_before_store) void'(k.add(ksc_asm::stg(4, 2, 6)));
    else void'(k.add(shared ? ksc_asm::sts(4, 0, 6) : ksc_asm::stg(4, 0, 6)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(shared ? ksc_asm::lds(7, 5, 0) : ksc_asm::ldg(7, 5, 0)));
    void'(k.add(ksc_asm::stg(4, 32'h1000, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  typedef struct {
    int        warps;
    int        trapping;
    bit [15:0] ids[4];
  } cta_t;

  cta_t ctas[$];

  function word_t exchange_base(int index);
    return ExchangeBase + 32'h0001_0000 * index;
  endfunction

  task launch_cta(int cta, int warps, bit shared, int trapping, word_t code_base);
    cta_t record;
    record.warps = warps;
    record.trapping = trapping;
    for (int w = 0; w < warps; w++) begin
      ksc_kernel k = exchange_kernel($sformatf("cta%0d_warp%0d", cta, w),
                                     code_base + 32'h1000 * w, warps, shared, w == trapping,
                                     exchange_base(ctas.size()));
      ksc_launch_item item = env.make_launch(k, 0, 8, '1, w);
      item.launch.cta = cta;
      item.launch.cta_warps = warps;
      record.ids[w] = item.launch.launch_id;
      env.launch(item);
    end
    ctas.push_back(record);
  endtask

  // Check each warp read its neighbour's value, apart from neighbours that trapped
  function void check_exchange();
    int checked = 0;
    foreach (ctas[c])
      for (int w = 0; w < ctas[c].warps; w++) begin
        int n = (w + 1) % ctas[c].warps;
        if (n == ctas[c].trapping || w == ctas[c].trapping) continue;
        for (int lane = 0; lane < WarpSize; lane++) begin
          word_t addr = exchange_base(c) + 32'h1000 + 128 * w + 4 * lane;
          word_t want = word_t'(ctas[c].ids[n]) * (4 * lane) + n;
          word_t got = env.mem.read(0, 0, addr);
          checked++;
          if (got != want)
            env.sb.fail($sformatf("CTA %0d warp %0d lane %0d read %08h across the barrier, expected %08h",
                                  c, w, lane, got, want));
        end
      end
    $display("[test] barrier: %0d exchanged words checked against the neighbours' stores", checked);
  endfunction

  virtual task run();
    super.run();
    check_exchange();
  endtask

  virtual task stimulus();
    launch_cta(5, 4, 0, -1, 32'h0300_0000);
    launch_cta(6, 4, 1, -1, 32'h0310_0000);
    env.wait_done();
    launch_cta(7, 2, 0, 1, 32'h0320_0000);
  endtask
endclass

// Register map: reset values, access errors, strobes and refusal rules
class ksc_apb_test extends ksc_test;
  function new(ksc_env env);
    super.new("apb", env);
  endfunction

  task expect_state(int part, part_state_e state);
    env.apb.check(part_reg(part, PartState), word_t'(state), 32'h7);
  endtask

  virtual task configure();
    word_t first;
    word_t second;
    bit [11:0] unmapped[$] = '{TbSubCores > 1 ? 12'h02C : 12'h024, 12'h0FC, 12'h138, 12'h17C, 12'h200, 12'hFFC};
    bit [11:0] read_only[$] = '{RegId, RegStatus, RegWindow, part_reg(1, PartState),
                                part_reg(2, PartIssued)};

    // Check reset values
    $display("[test] apb: reset values");
    env.apb.check(RegScrubInterval, 256);
    env.apb.check(RegSlotOwner0, 32'h5555_0000);
    env.apb.check(RegSlotOwner1, 32'hFFFF_AAAA);
    if (TbSubCores > 1) begin
      env.apb.check(RegSlotOwner2, 32'h5555_0000);
      env.apb.check(RegSlotOwner3, 32'hFFFF_AAAA);
    end else begin
      env.apb.read(RegSlotOwner2, first, 1);
      env.apb.read(RegSlotOwner3, first, 1);
    end
    env.apb.check(RegStatus, TbSubCores > 1 ? 32'h3 : 32'h1);
    env.apb.check(12'h01C, 0);
    for (int p = 0; p < NumParts; p++) begin
      env.apb.check(part_reg(p, PartCtrl), 0);
      env.apb.check(part_reg(p, PartCmd), 0);
      env.apb.check(part_reg(p, PartState), 0);
      env.apb.check(part_reg(p, PartFault), 0);
      env.apb.check(part_reg(p, PartBudget), 256);
      env.apb.check(part_reg(p, PartCuMin), 2);
      env.apb.check(part_reg(p, PartTagQuota), 16);
      env.apb.check(part_reg(p, PartRegion), word_t'(16 * p) | (word_t'(16 * p + 16) << 16));
      for (bit [11:0] offset = 12'h20; offset <= 12'h34; offset += 4)
        env.apb.check(part_reg(p, offset), 0);
    end
    env.apb.check(12'h014, 0);
    env.apb.check(12'h018, 0);

    // Check access errors, and that a refused write changes nothing
    $display("[test] apb: unmapped, read-only and unprivileged accesses");
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], first, 1);
      env.apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    foreach (read_only[i]) env.apb.write(read_only[i], 32'h0000_0005, 1);
    env.apb.check(RegId, IdValue);
    env.apb.write(RegScrubInterval, 32'h0000_0077, 1, 4'hF, 3'b000);
    env.apb.check(RegScrubInterval, 256);

    // Check strobes merge bytes
    env.apb.write(RegScrubInterval, 32'hAAAA_1234, 0, 4'b0001);
    env.apb.check(RegScrubInterval, 32'h0000_0134);
    env.apb.write(RegScrubInterval, 32'h0000_0100);

    // Check the window counter runs
    env.apb.read(RegWindow, first);
    env.apb.read(RegWindow, second);
    if (first == second || first > 1023 || second > 1023)
      env.sb.fail($sformatf("WINDOW read %0d then %0d", first, second));

    // Check sum and range refusals
    $display("[test] apb: refusal rules");
    env.apb.write(part_reg(0, PartBudget), 1024, 1);
    env.apb.check(part_reg(0, PartBudget), 256);
    env.apb.write(part_reg(0, PartBudget), 256);
    env.apb.write(part_reg(0, PartCuMin), 3, 1);
    env.apb.write(part_reg(0, PartCuMin), 2);
    env.apb.write(part_reg(0, PartTagQuota), 17, 1);
    env.apb.write(part_reg(0, PartTagQuota), 8);
    env.apb.check(part_reg(0, PartTagQuota), 8);
    env.apb.write(part_reg(0, PartTagQuota), 16);
    env.apb.write(part_reg(0, PartRegion), 32'h0014_000A, 1);
    env.apb.write(part_reg(0, PartRegion), 32'h000A_0014, 1);
    env.apb.write(part_reg(3, PartRegion), 32'h0041_0030, 1);
    env.apb.write(part_reg(0, PartRegion), 32'h0008_0000);
    env.apb.check(part_reg(0, PartRegion), 32'h0008_0000);
    env.apb.write(12'h014, 32'h0000_0000 | (39 << 14), 1);

    // Check the command rules and partition states
    $display("[test] apb: commands and states");
    env.apb.write(part_reg(0, PartCmd), 32'h3, 1);
    env.apb.write(part_reg(0, PartCmd), 32'h2, 1);
    env.apb.write(part_reg(0, PartCmd), 32'h4, 1);
    env.apb.write(part_reg(0, PartCmd), 32'h0);
    expect_state(0, PART_DISABLED);
    env.apb.write(part_reg(0, PartCmd), CmdEnable);
    expect_state(0, PART_RUNNING);
    env.apb.write(part_reg(0, PartCmd), CmdEnable, 1);
    env.apb.write(part_reg(0, PartRegion), 32'h0010_0000, 1);
    env.apb.write(part_reg(0, PartCuMin), 1, 1);
    env.apb.write(part_reg(0, PartTagQuota), 4, 1);
    env.apb.write(RegSlotOwner0, 32'h5555_0001, 1);
    env.apb.write(RegSlotOwner1, 32'hFFFF_AAAB);
    env.apb.check(RegSlotOwner1, 32'hFFFF_AAAB);
    env.apb.write(RegSlotOwner1, 32'hFFFF_AAAA);
    if (TbSubCores > 1) begin
      env.apb.write(RegSlotOwner2, 32'h5555_0001, 1);
      env.apb.write(RegSlotOwner3, 32'hFFFF_AAAB);
      env.apb.check(RegSlotOwner3, 32'hFFFF_AAAB);
      env.apb.check(RegSlotOwner1, 32'hFFFF_AAAA);
      env.apb.write(RegSlotOwner3, 32'hFFFF_AAAA);
    end
    env.apb.write(part_reg(0, PartBudget), 200);
    env.apb.check(part_reg(0, PartBudget), 200);
    env.apb.write(part_reg(0, PartBudget), 256);
    env.apb.write(part_reg(0, PartCmd), 32'h2);
    repeat (100) @(posedge env.vif.clk);
    expect_state(0, PART_DISABLED);
    env.apb.write(part_reg(0, PartRegion), 32'h0010_0000);
    env.apb.write(part_reg(0, PartCmd), CmdEnable);
    expect_state(0, PART_RUNNING);
    env.apb.write(part_reg(0, PartCmd), 32'h4);
    repeat (100) @(posedge env.vif.clk);
    expect_state(0, PART_DISABLED);
    env.apb.write(part_reg(0, PartFault), 32'h3FF);
    env.apb.check(part_reg(0, PartFault), 0);
    env.apb.write(part_reg(0, PartCmd), CmdEnable);
  endtask

  // Run a few warps after the register traffic
  virtual task stimulus();
    launch_random(3);
  endtask
endclass
