// Fault containment tests

typedef enum {SOURCE_MASK, SOURCE_STACK, SOURCE_RF} fault_source_e;

// One injection of a burst and what the ports showed for its partition
class ksc_fault_shot;
  int            part;
  fault_source_e source;
  int            slot;
  int            subcore;
  bit            measured = 1;
  bit [11:0]     addr;
  word_t         value;
  int            order;
  int            access_edge = -1;
  int            status_edge = -1;
  int            irq_edge = -1;
  int            early_edge = -1;
  fault_class_e  seen_class = FAULT_NONE;
  int            exec_faults;
  int            exec_same_cycle;

  function fault_class_e expected_class();
    return source == SOURCE_RF ? FAULT_ECC_DOUBLE : FAULT_MASK_PARITY;
  endfunction

  // Give the cycles from the access phase in the register map's injection table, for an injection
  // engine with no earlier injection in progress
  function int table_cycles();
    case (source)
      SOURCE_MASK: return 4;
      SOURCE_STACK: return 5;
      default: return 10;
    endcase
  endfunction

  function word_t expected_flags();
    return source == SOURCE_RF ? 32'h1 : 32'h2;
  endfunction

  function string source_name();
    case (source)
      SOURCE_MASK: return "mask";
      SOURCE_STACK: return "stack";
      default: return "rf";
    endcase
  endfunction

  function int to_status();
    return status_edge < 0 || access_edge < 0 ? -1 : status_edge - access_edge;
  endfunction

  function int to_irq();
    return irq_edge < 0 || access_edge < 0 ? -1 : irq_edge - access_edge;
  endfunction
endclass

// Back-to-back mask, stack-entry and register-file injections into several partitions, with the
// write order rotated, beside partitions that run random work
class ksc_fault_burst_test extends ksc_review_test;
  localparam int VictimRegs = 8;
  localparam int VictimsPerPart = 8;
  localparam int MonitorEdges = 200;
  localparam int MaxPopPasses = 20;
  int            injected[$];
  int            clean[$];
  fault_source_e kinds[$];
  bit            swap_owners;
  bit            popping;
  int            passes;
  int            worst[NumParts];
  string         worst_text[NumParts];
  int            measured[NumParts];
  int            last_count[NumParts];
  int            rounds_done;
  int            rounds_planned;
  bit            pops_in[int];
  int            exec_in_windows;
  int            exec_total;
  int            exec_same_total;

  function new(ksc_env env, string name);
    super.new(name, env);
    env.memory.latency_max = 100;
    case (name)
      "fault_burst_swap": begin
        swap_owners = 1;
        injected = '{0, 1, 2};
        clean = '{3};
        kinds = '{SOURCE_STACK, SOURCE_MASK, SOURCE_MASK};
      end
      "fault_burst_rf": begin
        injected = '{1, 2, 3};
        clean = '{0};
        kinds = '{SOURCE_RF, SOURCE_STACK, SOURCE_MASK};
      end
      "fault_burst_pops": begin
        popping = 1;
        injected = '{1, 2, 3};
        clean = '{0};
        kinds = '{SOURCE_MASK, SOURCE_STACK};
      end
      "fault_burst_all": begin
        injected = '{0, 1, 2, 3};
        kinds = '{SOURCE_RF, SOURCE_STACK, SOURCE_MASK, SOURCE_MASK};
      end
      default: begin
        injected = '{1, 2, 3};
        clean = '{0};
        kinds = '{SOURCE_STACK, SOURCE_MASK, SOURCE_MASK};
      end
    endcase
    passes = popping ? 2 * injected.size() : injected.size();
    if (popping && !$test$plusargs("WATCHDOG=")) env.watchdog_cycles = 1_500_000;
    void'($value$plusargs("FAULT_PASSES=%d", passes));
    foreach (worst[p]) worst[p] = -1;
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots];

    // Reverse the owner map, so partition 0 holds the highest slots
    if (swap_owners) begin
      foreach (owner[s]) owner[s] = 2'(NumParts - 1 - s / 8);
      env.set_slot_owners(owner);
    end
    for (int p = 0; p < NumParts; p++) begin
      env.apb.write(part_reg(p, PartCtrl), CtrlIrqEnable);
      env.enable(p);
    end
    foreach (injected[i]) expect_faults(injected[i]);
    foreach (clean[i]) watch_part[clean[i]] = 1;
  endtask

  // Hold stack entry 0 for ever and loop on a branch, so the warp keeps the divergence unit busy. A
  // popping warp also pushes and pops entry 1 in every turn of its loop. The warps of a partition meet
  // at a barrier first, because the looping warps would otherwise take the budget from the younger ones
  // still in their start.
  function ksc_kernel victim_kernel(int part, bit pops);
    ksc_kernel k = build($sformatf("p%0d_victim_%0d", part, rsb.launched_by_part[part]), SHAPE_ALU,
                         VictimRegs, 0, 0, part);
    int push;
    int inner;
    int top;
    void'(k.words.pop_back());
    void'(k.add(ksc_asm::mov(6, 0)));
    push = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::bar()));
    top = k.words.size();
    if (pops) inner = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::iaddi(6, 6, 1)));
    if (pops) begin
      void'(k.add(ksc_asm::sync()));
      k.patch(inner, k.here());
    end
    void'(k.add(ksc_asm::isetpi(2, 6, 32'h7FFF_FFFF, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Fill every slot of a partition with one CTA of looping warps per sub-core, every second one popping
  task launch_victims(int part, ref int ids[$]);
    for (int c = 0; c < TbSubCores; c++)
      for (int n = 0; n < VictimsPerPart; n++) begin
        bit pops = popping && n % 2 == 1;
        ksc_launch_item item = env.make_launch(victim_kernel(part, pops), part, VictimRegs, '1, n);
        item.launch.cta = c;
        item.launch.cta_warps = VictimsPerPart;
        rsb.lossy[item.launch.launch_id] = 1;
        rsb.launched_by_part[part]++;
        env.launch(item);
        ids.push_back(item.launch.launch_id);
        if (pops) pops_in[item.launch.launch_id] = 1;
      end
  endtask

  // Wait until every warp has passed its SSY and turned its loop, and give the lowest and highest slot
  // of each partition in each sub-core and the INJECT_MASK targets of its popping warps
  task wait_victims(int ids[$], ref int low_slot[TbSubCores][NumParts], ref int high_slot[TbSubCores][NumParts],
                    ref int slots[NumParts][$]);
    int inside_loop;
    longint start = ksc_clock::cycle;
    do begin
      wait_cycles(8);
      inside_loop = 0;
      foreach (ids[i])
        if (rsb.records[ids[i]].model != null &&
            rsb.records[ids[i]].retired >= rsb.records[ids[i]].item.kernel.words.size())
          inside_loop++;
      if ((ksc_clock::cycle - start) % 2048 < 8)
        $display("[test] %s: %0d of %0d looping warps in their loops, %0d launches accepted, after %0d cycles",
                 name, inside_loop, ids.size(), env.launcher.accepted_count, ksc_clock::cycle - start);
    end while (inside_loop < ids.size() && ksc_clock::cycle - start < 60000);
    $display("[test] %s: %0d of %0d looping warps in their loops after %0d cycles", name, inside_loop,
             ids.size(), ksc_clock::cycle - start);
    if (inside_loop < ids.size())
      env.sb.fail($sformatf("only %0d of %0d looping warps started", inside_loop, ids.size()));
    foreach (low_slot[c, p]) begin
      low_slot[c][p] = NumSlots;
      high_slot[c][p] = -1;
    end
    foreach (slots[p]) slots[p].delete();
    foreach (ids[i])
      if (rsb.records[ids[i]].model != null &&
          rsb.records[ids[i]].retired >= rsb.records[ids[i]].item.kernel.words.size()) begin
        int part = rsb.records[ids[i]].item.launch.part;
        int slot = rsb.records[ids[i]].model.slot;
        int sc = rsb.records[ids[i]].subcore;
        if (slot < low_slot[sc][part]) low_slot[sc][part] = slot;
        if (slot > high_slot[sc][part]) high_slot[sc][part] = slot;
        if (pops_in.exists(ids[i])) slots[part].push_back(inject_mask(slot, sc));
      end
  endtask

  // Pick a row of the partition's region above the rows of its looping warps, in a sub-core's register file
  function word_t rf_value(int part, int round, int subcore);
    int base_row = 2 * 16 * part;
    int row = base_row + 2 * VictimsPerPart + (round * 5) % 16;
    int bit0 = $urandom_range(0, 38);
    int bit1;
    do bit1 = $urandom_range(0, 38); while (bit1 == bit0);
    return inject_rf(round % NumBanks, row, $urandom_range(0, 31), bit0, bit1, 1, 1, subcore);
  endfunction

  // Write every injection back to back and note, per edge, what each partition shows
  task burst(ksc_fault_shot shots[$]);
    bit written = 0;
    int edge_count = 0;
    int last_access = -1;
    int next_shot = 0;
    int exec_edges[$];
    bit open;
    fork
      begin
        foreach (shots[i]) env.apb.write(shots[i].addr, shots[i].value);
        written = 1;
      end
    join_none
    do begin
      @(posedge env.vif.clk);
      edge_count++;

      // Match access phases to the writes in their order
      if (next_shot < shots.size() && env.vif.psel && env.vif.penable && env.vif.pwrite &&
          env.vif.paddr == shots[next_shot].addr && env.vif.pwdata == shots[next_shot].value) begin
        shots[next_shot].access_edge = edge_count;
        last_access = edge_count;
        next_shot++;
      end
      for (int sc = 0; sc < TbSubCores; sc++)
        if (env.vif.retire[sc][RetireCtrl].valid === 1'b1 && env.vif.retire[sc][RetireCtrl].cause == TRAP_FAULT)
          exec_edges.push_back(edge_count);
      foreach (shots[i]) begin
        ksc_fault_shot s = shots[i];
        bit shows;
        if (!s.measured) continue;
        shows = env.vif.irq[s.part] !== 1'b0 || env.vif.fault_status[s.part].fault !== FAULT_NONE;
        if (s.access_edge < 0) begin
          if (shows && s.early_edge < 0) s.early_edge = edge_count;
          continue;
        end
        if (s.status_edge < 0 && env.vif.fault_status[s.part].fault !== FAULT_NONE) begin
          s.status_edge = edge_count;
          s.seen_class = env.vif.fault_status[s.part].fault;
          if (env.vif.fault_status[s.part].fault_subcore !== s.subcore)
            env.sb.fail($sformatf("partition %0d shows its %s fault from sub-core %0d, injected into %0d", s.part,
                                  s.source_name(), env.vif.fault_status[s.part].fault_subcore, s.subcore));
        end
        if (s.irq_edge < 0 && env.vif.irq[s.part] === 1'b1) s.irq_edge = edge_count;
      end
      open = !written;
      foreach (shots[i])
        if (shots[i].measured && (shots[i].status_edge < 0 || shots[i].irq_edge < 0)) open = 1;
    end while (open && (last_access < 0 || edge_count - last_access < MonitorEdges));
    wait (written);

    if (popping || exec_edges.size() > 0) begin
      string text = "";
      foreach (exec_edges[e])
        text = {text, $sformatf(" %0d", exec_edges[e] - (shots[0].access_edge < 0 ? 0 : shots[0].access_edge))};
      $display("[test] %s: %0d execution faults retired, at edges%s from the first access phase", name,
               exec_edges.size(), text);
      exec_total += exec_edges.size();
    end

    // Count the execution faults retired between each write and its report
    foreach (shots[i])
      foreach (exec_edges[e])
        if (exec_edges[e] > shots[i].access_edge && shots[i].access_edge >= 0 &&
            (shots[i].status_edge < 0 || exec_edges[e] <= shots[i].status_edge))
          shots[i].exec_faults++;

    // Note the execution faults sent in the cycle in which the report is due, one edge before it shows
    foreach (shots[i])
      foreach (exec_edges[e])
        if (shots[i].access_edge >= 0 && exec_edges[e] == shots[i].access_edge + shots[i].table_cycles() - 1)
          shots[i].exec_same_cycle++;
  endtask

  // Report and check the latency of every partition of a burst
  function void judge(ksc_fault_shot shots[$], int parts, int round);
    foreach (shots[i]) begin
      ksc_fault_shot s = shots[i];
      int cycles = (s.to_status() < 0 || s.to_irq() < 0) ? -1 :
                   (s.to_status() > s.to_irq() ? s.to_status() : s.to_irq());
      bit met = cycles >= 0 && cycles <= FaultLimit;
      bit in_table = cycles >= 0 && cycles <= s.table_cycles();
      if (!s.measured) continue;
      $display("FAULT_LATENCY test=%s round=%0d part=%0d source=%s subcore=%0d slot=%0d order=%0d/%0d writes=%0d exec_faults=%0d exec_same_cycle=%0d status=%0d irq=%0d cycles=%0d table=%0d limit=%0d result=%s",
               name, round, s.part, s.source_name(), s.subcore, s.slot, s.order + 1, parts, shots.size(),
               s.exec_faults, s.exec_same_cycle, s.to_status(), s.to_irq(), cycles, s.table_cycles(), FaultLimit,
               met && in_table ? "MET" : "MISSED");
      measured[s.part]++;
      exec_in_windows += s.exec_faults;
      exec_same_total += s.exec_same_cycle;
      if (s.order == parts - 1) last_count[s.part]++;
      if (!met || cycles > worst[s.part]) begin
        worst[s.part] = met ? cycles : 9999;
        worst_text[s.part] = $sformatf("source=%s slot=%0d order=%0d/%0d round=%0d", s.source_name(),
                                       s.slot, s.order + 1, parts, round);
      end
      if (s.access_edge < 0)
        env.sb.fail($sformatf("round %0d: the %s write to partition %0d never reached its access phase",
                              round, s.source_name(), s.part));
      if (s.early_edge >= 0)
        env.sb.fail($sformatf("round %0d: partition %0d showed a fault at edge %0d, before its own %s write",
                              round, s.part, s.early_edge, s.source_name()));
      if (!met)
        env.sb.fail($sformatf("round %0d: partition %0d (%s, slot %0d, partition %0d of %0d) reported after %0d cycles to status and %0d to irq_o, limit %0d",
                              round, s.part, s.source_name(), s.slot, s.order + 1, parts,
                              s.to_status(), s.to_irq(), FaultLimit));
      if (met && !in_table)
        env.sb.fail($sformatf("round %0d: partition %0d (%s, slot %0d) reported after %0d cycles, later than the a + %0d of the injection table",
                              round, s.part, s.source_name(), s.slot, cycles, s.table_cycles()));
      if (s.status_edge >= 0 && s.seen_class != s.expected_class())
        env.sb.fail($sformatf("round %0d: partition %0d shows class %s after a %s injection, expected %s",
                              round, s.part, s.seen_class.name(), s.source_name(),
                              s.expected_class().name()));
    end
  endfunction

  // Wait for the halt, check the flags and the completions, then clear and enable again
  task recover(ksc_fault_shot s, int round);
    int waited;
    part_state_e state;
    word_t fault;
    done_status_e ends[$] = '{DONE_FAULTED, DONE_KILLED};
    wait_state(s.part, PART_HALTED, 5000, waited);
    while (rsb.done_by_part[s.part] < rsb.launched_by_part[s.part]) wait_cycles(4);
    check_completions(s.part, ends, $sformatf("round %0d %s injection", round, s.source_name()));
    read_state(s.part, state, fault);
    if (fault != s.expected_flags())
      env.sb.fail($sformatf("round %0d: partition %0d FAULT %08h after a %s injection, expected %08h",
                            round, s.part, fault, s.source_name(), s.expected_flags()));
    env.apb.write(part_reg(s.part, PartFault), FaultClearAll);
    wait_state(s.part, PART_DISABLED, 200, waited);
    env.enable(s.part);
    while (env.vif.launch_ready[s.part] !== 1'b1) @(posedge env.vif.clk);
  endtask

  // Rotate the write order so the partition written last changes every round, and give the kinds by
  // write position, shifted every pass so each partition is written last with each kind. With popping
  // warps one partition of each round takes the entry-1 flips and is not measured.
  function void plan(int round, ref int order[$], ref fault_source_e order_kinds[$],
                     output int noise_part);
    int n = injected.size();
    int pass = round / n;
    order.delete();
    order_kinds.delete();
    noise_part = -1;
    if (popping) begin
      noise_part = injected[round % n];
      for (int i = 1; i < n; i++) order.push_back(injected[(round + i) % n]);
      if (pass % 2 == 1) order.reverse();
      foreach (order[i]) order_kinds.push_back(kinds[(i + pass) % kinds.size()]);
      return;
    end
    for (int i = 0; i < n; i++) begin
      order.push_back(injected[(round + 1 + i) % n]);
      order_kinds.push_back(kinds[(1 + i + pass) % n]);
    end
  endfunction

  task run_round(int round);
    int order[$];
    fault_source_e order_kinds[$];
    ksc_fault_shot shots[$];
    int low_slot[TbSubCores][NumParts];
    int high_slot[TbSubCores][NumParts];
    int slots[NumParts][$];
    int ids[$];
    ksc_fault_shot writes[$];
    ksc_fault_shot halt;
    int noise_part;
    plan(round, order, order_kinds, noise_part);

    // Start the looping warps of every injected partition
    foreach (order[i]) launch_victims(order[i], ids);
    if (noise_part >= 0) launch_victims(noise_part, ids);
    wait_victims(ids, low_slot, high_slot, slots);

    // Aim at the lowest or the highest slot, alternating over partitions and rounds, and with two
    // sub-cores at either sub-core, alternating every second round
    foreach (order[i]) begin
      ksc_fault_shot s = new();
      int part = order[i];
      s.part = part;
      s.source = order_kinds[i];
      s.order = i;
      s.subcore = (i + round / 2) % TbSubCores;
      s.slot = (i + round) % 2 == 0 ? high_slot[s.subcore][part] : low_slot[s.subcore][part];
      case (s.source)
        SOURCE_MASK: begin
          s.addr = RegInjectMask;
          s.value = inject_mask(s.slot, s.subcore);
        end
        SOURCE_STACK: begin
          s.addr = RegInjectMask;
          s.value = inject_mask(s.slot, s.subcore, 1);
        end
        default: begin
          s.addr = RegInjectRf;
          s.value = rf_value(part, round, s.subcore);
          s.slot = -1;
        end
      endcase

      // Flip entry 1 of a popping warp of the noise partition ahead of each write and after the last, so
      // that a pop of the flipped entry may fall among the reports of the burst
      if (noise_part >= 0 && slots[noise_part].size() > 0)
        writes.push_back(noise(noise_part, -1, slots[noise_part]));
      shots.push_back(s);
      writes.push_back(s);
    end
    if (noise_part >= 0 && slots[noise_part].size() > 0)
      writes.push_back(noise(noise_part, -1, slots[noise_part]));
    $display("[test] %s: round %0d writes %s at cycle %0d", name, round, describe(writes),
             ksc_clock::cycle);
    burst(writes);
    judge(writes, shots.size(), round);
    foreach (shots[i]) recover(shots[i], round);

    // Halt the noise partition through entry 0 if no flipped entry 1 was found
    if (noise_part >= 0) begin
      halt = new();
      halt.part = noise_part;
      halt.source = SOURCE_STACK;
      halt.slot = low_slot[0][noise_part];
      if (env.vif.fault_status[noise_part].halted !== 1'b1) begin
        $display("[test] %s: noise partition %0d still running, halting it through entry 0", name,
                 noise_part);
        env.apb.write(RegInjectMask, inject_mask(halt.slot, 0, 1));
      end
      recover(halt, round);
    end
    rounds_done++;
  endtask

  // Flip entry 1 of a popping warp, given as its INJECT_MASK slot and sub-core fields
  function ksc_fault_shot noise(int part, int avoid, int slots[$]);
    ksc_fault_shot s = new();
    int target;
    do target = slots[$urandom_range(0, slots.size() - 1)]; while (target == avoid && slots.size() > 1);
    s.part = part;
    s.source = SOURCE_STACK;
    s.measured = 0;
    s.slot = target & 32'h1F;
    s.subcore = target >> 10;
    s.addr = RegInjectMask;
    s.value = word_t'(target) | (word_t'(1) << 5) | (word_t'(1) << 6);
    return s;
  endfunction

  function string describe(ksc_fault_shot shots[$]);
    string text = "";
    foreach (shots[i])
      if (shots[i].measured)
        text = {text, $sformatf("%s%s to partition %0d (sub-core %0d slot %0d)", i == 0 ? "" : ", ",
                                shots[i].source_name(), shots[i].part, shots[i].subcore, shots[i].slot)};
      else
        text = {text, $sformatf("%sstack entry 1 to partition %0d (sub-core %0d slot %0d)", i == 0 ? "" : ", ",
                                shots[i].part, shots[i].subcore, shots[i].slot)};
    return text;
  endfunction

  virtual task stimulus();
    foreach (clean[i]) begin
      automatic int part = clean[i];
      fork
        keep_fed(part, SHAPE_NOISE, 16, 60, per_core(4));
      join_none
    end
    wait_cycles(500);

    // Run whole passes, and with popping warps go on until an execution fault has met a report
    for (int pass = 0; pass < passes || (popping && exec_same_total == 0 && pass < MaxPopPasses);
         pass++) begin
      rounds_planned += injected.size();
      for (int i = 0; i < injected.size(); i++) run_round(pass * injected.size() + i);
    end
    stop_feed = 1;
  endtask

  virtual task run();
    super.run();
    foreach (injected[i]) begin
      int p = injected[i];
      $display("FAULT_LATENCY_WORST test=%s part=%0d worst=%0d limit=%0d bursts=%0d last=%0d %s result=%s",
               name, p, worst[p], FaultLimit, measured[p], last_count[p], worst_text[p],
               worst[p] >= 0 && worst[p] <= FaultLimit ? "MET" : "MISSED");
      if (last_count[p] == 0)
        env.sb.fail($sformatf("partition %0d was never the last one injected", p));
    end
    if (popping) begin
      $display("[test] %s: %0d execution faults retired during the bursts of %0d rounds, %0d of them between a measured write and its report, %0d in the cycle of a report",
               name, exec_total, rounds_done, exec_in_windows, exec_same_total);
      if (exec_same_total == 0)
        env.sb.fail($sformatf("no execution fault fell in the cycle of a report in %0d rounds", rounds_done));
    end
    foreach (clean[i])
      $display("[test] %s: clean partition %0d completed %0d warps and retired %0d instructions", name,
               clean[i], rsb.done_by_part[clean[i]], rsb.part_retires[clean[i]]);
    if (rounds_done != rounds_planned || rounds_done < passes * injected.size())
      env.sb.fail($sformatf("%0d of %0d rounds run", rounds_done, rounds_planned));
    foreach (clean[i])
      if (rsb.done_by_part[clean[i]] == 0)
        env.sb.fail($sformatf("clean partition %0d completed no warp", clean[i]));
  endtask
endclass

// Build a fault containment test by name, or return null
function automatic ksc_test fault_test(string name, ksc_env env);
  case (name)
    "fault_burst", "fault_burst_swap", "fault_burst_rf", "fault_burst_pops", "fault_burst_all": begin
      automatic ksc_fault_burst_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
