// Design-review tests of the second sub-core

// Launch order that the interface asks of a launcher. The warps of one CTA are launched one after another,
// with no warp of another CTA of the same partition between them, and a CTA index is reused in a partition
// only after every warp of the previous CTA with that index has completed. The order is taken from the
// launch and completion ports, so a completion and a launch in one cycle count as a reuse before the
// completion.
class ksc_cta_order_check;
  typedef struct {
    int warps;
    int taken;
    int ids[$];
  } cta_state_t;

  cta_state_t  state[NumParts][int];
  int          open_cta[NumParts] = '{default: -1};
  bit          done_ids[int];
  int unsigned launches;
  int unsigned reuses;
  int unsigned violations;

  function void note_done(int id);
    done_ids[id] = 1;
  endfunction

  // Give an empty string for a launch in order, or what it breaks
  function string note_launch(int part, int cta, int cta_warps, int id);
    launches++;

    // Take a later warp of the CTA being launched
    if (open_cta[part] == cta) begin
      state[part][cta].taken++;
      state[part][cta].ids.push_back(id);
      if (state[part][cta].taken >= state[part][cta].warps) open_cta[part] = -1;
      return "";
    end
    if (open_cta[part] >= 0) begin
      violations++;
      return $sformatf("launch %0d of CTA %0d of partition %0d came while CTA %0d had %0d of %0d warps launched",
                       id, cta, part, open_cta[part], state[part][open_cta[part]].taken,
                       state[part][open_cta[part]].warps);
    end

    // Start a CTA, after every warp of the last one with this index has completed
    if (state[part].exists(cta)) begin
      foreach (state[part][cta].ids[i])
        if (!done_ids.exists(state[part][cta].ids[i])) begin
          violations++;
          return $sformatf("launch %0d reuses CTA %0d of partition %0d while launch %0d of the previous CTA with that index has not completed",
                           id, cta, part, state[part][cta].ids[i]);
        end
      reuses++;
    end
    state[part][cta].warps = cta_warps;
    state[part][cta].taken = 1;
    state[part][cta].ids = '{id};
    open_cta[part] = cta_warps > 1 ? cta : -1;
    return "";
  endfunction

  // Stop a CTA that the launcher gives up, for instance after its first warp was rejected
  function void abandon(int part, int cta);
    if (open_cta[part] == cta) open_cta[part] = -1;
    if (state[part].exists(cta)) state[part][cta].warps = state[part][cta].taken;
  endfunction

  // Check the check on a made-up launch sequence, so a test that passes shows it could have failed
  static function int unsigned self_test();
    ksc_cta_order_check check = new();
    int unsigned missed = 0;
    if (check.note_launch(0, 3, 2, 1) != "") missed++;
    if (check.note_launch(0, 4, 1, 2) == "") missed++;
    if (check.note_launch(0, 3, 2, 3) != "") missed++;
    if (check.note_launch(1, 3, 1, 4) != "") missed++;
    if (check.note_launch(0, 3, 1, 5) == "") missed++;
    check.note_done(1);
    if (check.note_launch(0, 3, 1, 6) == "") missed++;
    check.note_done(3);
    if (check.note_launch(0, 3, 1, 7) != "") missed++;
    return missed;
  endfunction
endclass

// One CTA of exchange warps and what it must leave in memory
class ksc_sc_cta;
  string          label;
  int             part;
  int             cta;
  int             warps;
  word_t          exchange;
  int             expect_subcore = -1;
  ksc_launch_item items[$];
endclass

// Base of the review tests of the second sub-core: CTAs whose warps exchange words across two barriers,
// feeders that keep CTA indices in order, and a check of the launch order on the port
class ksc_sc_review_test extends ksc_mem_path_test;
  localparam int CtaIndices = 1 << CtaW;

  // Sub-core 1, written so that the testbench still builds with one sub-core
  localparam int Second = TbSubCores - 1;
  localparam int CtaRegs = 16;
  localparam word_t ExchangeBase = 32'h3000_0000;
  localparam word_t ExchangeStep = 32'h0001_0000;
  localparam word_t CtaCodeBase = 32'h0C00_0000;
  localparam word_t CtaCodeStep = 32'h0000_1000;

  ksc_cta_order_check order;
  ksc_sc_cta          ctas[$];
  int                 cta_code_count;
  int                 holders[NumParts][CtaIndices][$];
  int                 next_index[NumParts];
  longint             accepted_at[int];
  longint             done_at[int];

  function new(string name, ksc_env env);
    super.new(name, env);
    order = new();
    if (TbSubCores < 2) env.sb.fail($sformatf("%s needs a core with two sub-cores", name));
  endfunction

  // Note launches and completions at the ports, and check the launch order in every cycle
  task watch_ports();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.launch_valid === 1'b1 && env.vif.launch_ready[env.vif.launch.part] === 1'b1) begin
        launch_t l = env.vif.launch;
        string problem = order.note_launch(l.part, l.cta, l.cta_warps, l.launch_id);
        accepted_at[l.launch_id] = ksc_clock::cycle;
        launch_order: assert (problem == "")
          else env.sb.fail($sformatf("launch order at cycle %0d: %s", ksc_clock::cycle, problem));
      end
      if (env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1) begin
        done_at[env.vif.done.launch_id] = ksc_clock::cycle;
        order.note_done(env.vif.done.launch_id);
      end
    end
  endtask

  function bit launch_done(int id);
    return rsb.records.exists(id) && rsb.records[id].done;
  endfunction

  function bit index_free(int part, int cta);
    foreach (holders[part][cta][i]) if (!launch_done(holders[part][cta][i])) return 0;
    return 1;
  endfunction

  // Take a CTA index of a partition whose earlier launches have all completed, waiting for one
  task free_cta(int part, output int cta);
    forever begin
      for (int n = 0; n < CtaIndices; n++) begin
        int c = (next_index[part] + n) % CtaIndices;
        if (index_free(part, c)) begin
          cta = c;
          next_index[part] = (c + 1) % CtaIndices;
          holders[part][c].delete();
          return;
        end
      end
      wait_cycles(4);
    end
  endtask

  // Launch one single-warp CTA on a free index
  task launch_single(ksc_kernel k, int part, int regs, bit may_die, output ksc_launch_item item);
    int cta;
    free_cta(part, cta);
    item = env.make_launch(k, part, regs, '1, OutBase + 32'h0001_0000 * kernels_built);
    item.launch.cta = cta;
    item.launch.cta_warps = 1;
    holders[part][cta].push_back(item.launch.launch_id);
    if (may_die) rsb.lossy[item.launch.launch_id] = 1;
    rsb.launched_by_part[part]++;
    env.launch(item);
  endtask

  // Keep `count` single-warp CTAs of one kind resident in a partition until stop_feed is set
  task feed(int part, string kind, int count, int regs = 16, review_shape_e shape = SHAPE_ALU,
            int length = 240);
    int ids[$];
    ksc_launch_item item;
    ksc_kernel k;
    while (!stop_feed) begin
      for (int i = ids.size() - 1; i >= 0; i--) if (launch_done(ids[i])) ids.delete(i);
      if (ids.size() >= count) begin
        wait_cycles(8);
        continue;
      end
      case (kind)
        "probe": k = probe_kernel($sformatf("p%0d_probe_%0d", part, launched_mem[MEM_KERNEL_PROBE]++), 15);
        "flood3": k = flood3_kernel($sformatf("p%0d_flood3_%0d", part, rsb.launched_by_part[part]));
        "compute": k = compute_kernel($sformatf("p%0d_compute_%0d", part, rsb.launched_by_part[part]));
        default: k = build($sformatf("p%0d_%s_%0d", part, shape.name(), rsb.launched_by_part[part]), shape,
                           regs, length, 1, part);
      endcase
      launch_single(k, part, regs, 0, item);
      ids.push_back(item.launch.launch_id);
    end
  endtask

  // Loads of three lines each (lane x 12 bytes) into sixteen registers, so a warp keeps many loads in
  // flight and each load keeps its partition's coalescing context busy for more than one turn of the
  // memory arbiter. The warp needs 32 registers.
  function ksc_kernel flood3_kernel(string name);
    ksc_kernel k = start_kernel(name);
    int top;
    void'(k.add(ksc_asm::ri(OP_IMUL, RegLine, RegLane, 12)));
    void'(k.add(ksc_asm::iadd(RegLine, RegLine, RegTemp)));
    void'(k.add(ksc_asm::mov(RegStep, 0)));
    top = k.words.size();
    for (int n = 0; n < 16; n++) void'(k.add(ksc_asm::ldg(RegLoad + n, RegLine, 32'h200 * n)));
    loop_end(k, top, 8);
    for (int n = 0; n < 16; n++) void'(k.add(ksc_asm::stg(RegOut, 32'h4000 + 128 * n, RegLoad + n)));
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Exchange warp w of n: spin, store its word, BAR, copy the next warp's word, BAR, copy the next
  // warp's copy. Warp w's word in lane l is its launch ID x 4l + w.
  function ksc_kernel exchange_kernel(string name, int w, int n, word_t exchange, int spin);
    ksc_kernel k = new(name, CtaCodeBase + CtaCodeStep * cta_code_count++);
    word_t own = exchange + 128 * w;
    word_t next = exchange + 128 * ((w + 1) % n);
    int top;
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::shli(1, 1, 2)));
    void'(k.add(ksc_asm::s2r(2, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::mov(4, w)));
    void'(k.add(ksc_asm::imad(3, 2, 1, 4)));

    // Spin before the first barrier
    void'(k.add(ksc_asm::mov(5, 0)));
    void'(k.add(ksc_asm::movr(6, 1)));
    top = k.words.size();
    void'(k.add(ksc_asm::iadd(6, 6, 5)));
    void'(k.add(ksc_asm::ri(OP_IMUL, 6, 6, 5)));
    void'(k.add(ksc_asm::iaddi(5, 5, 1)));
    void'(k.add(ksc_asm::isetpi(2, 5, spin, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));

    // Exchange across two barriers
    void'(k.add(ksc_asm::mov(7, own)));
    void'(k.add(ksc_asm::iadd(7, 7, 1)));
    void'(k.add(ksc_asm::mov(8, next)));
    void'(k.add(ksc_asm::iadd(8, 8, 1)));
    void'(k.add(ksc_asm::stg(7, 0, 3)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(ksc_asm::ldg(9, 8, 0)));
    void'(k.add(ksc_asm::stg(7, 32'h1000, 9)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(ksc_asm::ldg(10, 8, 32'h1000)));
    void'(k.add(ksc_asm::stg(7, 32'h2000, 10)));
    void'(k.add(ksc_asm::stg(7, 32'h3000, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Build a CTA whose warp w spins spin_first + w x spin_step times before its first barrier. A CTA
  // index of -1 is picked free when the CTA is launched.
  function ksc_sc_cta make_cta(string label, int part, int cta, int warps, int spin_first, int spin_step);
    ksc_sc_cta c = new();
    c.label = label;
    c.part = part;
    c.cta = cta;
    c.warps = warps;
    c.exchange = ExchangeBase + ExchangeStep * ctas.size();
    for (int w = 0; w < warps; w++) begin
      ksc_kernel k = exchange_kernel($sformatf("%s_w%0d", label, w), w, warps, c.exchange,
                                     spin_first + w * spin_step);
      ksc_launch_item item = env.make_launch(k, part, CtaRegs, '1, w);
      item.launch.cta_warps = warps;
      c.items.push_back(item);
    end
    ctas.push_back(c);
    return c;
  endfunction

  // Queue warps [first, last] of a CTA, back to back
  task launch_cta(ksc_sc_cta c, int first = 0, int last = -1);
    if (last < 0) last = c.warps - 1;
    if (c.cta < 0) free_cta(c.part, c.cta);
    for (int w = first; w <= last; w++) begin
      c.items[w].launch.cta = c.cta;
      holders[c.part][c.cta].push_back(c.items[w].launch.launch_id);
      rsb.launched_by_part[c.part]++;
      env.launch(c.items[w]);
    end
    $display("[test] %s: queued warps %0d to %0d of %s, CTA %0d of partition %0d with %0d warps (launches %0d to %0d)",
             name, first, last, c.label, c.cta, c.part, c.warps, c.items[first].launch.launch_id,
             c.items[last].launch.launch_id);
  endtask

  function int done_count(ksc_sc_cta c);
    int count = 0;
    foreach (c.items[w]) if (launch_done(c.items[w].launch.launch_id)) count++;
    return count;
  endfunction

  function int started_count(ksc_sc_cta c);
    int count = 0;
    foreach (c.items[w]) begin
      int id = c.items[w].launch.launch_id;
      if (rsb.records.exists(id) && rsb.records[id].model != null) count++;
    end
    return count;
  endfunction

  task wait_cta_done(ksc_sc_cta c, int limit = 200_000);
    longint start = ksc_clock::cycle;
    while (done_count(c) < c.warps && ksc_clock::cycle - start < limit) wait_cycles(2);
    if (done_count(c) < c.warps)
      env.sb.fail($sformatf("%s: %0d of %0d warps completed after %0d cycles", c.label, done_count(c), c.warps,
                            limit));
  endtask

  task wait_cta_started(ksc_sc_cta c, int count, int limit = 20_000);
    longint start = ksc_clock::cycle;
    while (started_count(c) < count && ksc_clock::cycle - start < limit) wait_cycles(2);
    if (started_count(c) < count)
      env.sb.fail($sformatf("%s: %0d of %0d warps started after %0d cycles", c.label, started_count(c), count,
                            limit));
  endtask

  // Give the cycle of a CTA's first retire, the first acceptance or the last completion, or -1
  function longint first_retire(ksc_sc_cta c);
    longint first = -1;
    foreach (c.items[w]) begin
      int id = c.items[w].launch.launch_id;
      if (rsb.records.exists(id) && rsb.records[id].model != null &&
          (first < 0 || rsb.records[id].first_retire_cycle < first))
        first = rsb.records[id].first_retire_cycle;
    end
    return first;
  endfunction

  function longint first_accept(ksc_sc_cta c);
    longint first = -1;
    foreach (c.items[w])
      if (accepted_at.exists(c.items[w].launch.launch_id) &&
          (first < 0 || accepted_at[c.items[w].launch.launch_id] < first))
        first = accepted_at[c.items[w].launch.launch_id];
    return first;
  endfunction

  function longint last_done(ksc_sc_cta c);
    longint last = -1;
    foreach (c.items[w])
      if (done_at.exists(c.items[w].launch.launch_id) && done_at[c.items[w].launch.launch_id] > last)
        last = done_at[c.items[w].launch.launch_id];
    return last;
  endfunction

  function int done_before(ksc_sc_cta c, longint cycle);
    int count = 0;
    foreach (c.items[w])
      if (done_at.exists(c.items[w].launch.launch_id) && done_at[c.items[w].launch.launch_id] < cycle) count++;
    return count;
  endfunction

  // Give the cycle by which `count` warps of a CTA had completed, or -1
  function longint nth_done(ksc_sc_cta c, int count);
    longint cycles[$];
    foreach (c.items[w])
      if (done_at.exists(c.items[w].launch.launch_id)) cycles.push_back(done_at[c.items[w].launch.launch_id]);
    cycles.sort();
    return cycles.size() >= count ? cycles[count - 1] : -1;
  endfunction

  // Check that every warp of a CTA completed OK in one sub-core and read its neighbours' words across
  // both barriers, and give the sub-core
  function int check_cta(ksc_sc_cta c);
    int subcore = -1;
    int checked = 0;
    int wrong = 0;
    foreach (c.items[w]) begin
      int id = c.items[w].launch.launch_id;
      if (!launch_done(id)) begin
        env.sb.fail($sformatf("%s: warp %0d (launch %0d) has not completed", c.label, w, id));
        continue;
      end
      if (rsb.final_status[id] != DONE_OK)
        env.sb.fail($sformatf("%s: warp %0d (launch %0d) completed %s, expected DONE_OK", c.label, w, id,
                              rsb.final_status[id].name()));
      if (subcore < 0) subcore = rsb.records[id].subcore;
      else if (rsb.records[id].subcore != subcore)
        env.sb.fail($sformatf("%s: warp %0d (launch %0d) ran in sub-core %0d, warp 0 in sub-core %0d", c.label, w,
                              id, rsb.records[id].subcore, subcore));
    end
    for (int w = 0; w < c.warps; w++)
      for (int lane = 0; lane < WarpSize; lane++) begin
        word_t own = c.exchange + 128 * w + 4 * lane;
        for (int step = 1; step <= 2; step++) begin
          int from = (w + step) % c.warps;
          word_t want = word_t'(c.items[from].launch.launch_id) * (4 * lane) + from;
          word_t got = env.mem.read(0, c.part, own + 32'h1000 * step);
          checked++;
          if (got != want) begin
            wrong++;
            if (wrong <= 8)
              env.sb.fail($sformatf("%s: warp %0d lane %0d read %08h after barrier %0d, expected warp %0d's word %08h",
                                    c.label, w, lane, got, step, from, want));
          end
        end
      end
    if (c.expect_subcore >= 0 && subcore != c.expect_subcore)
      env.sb.fail($sformatf("%s: ran in sub-core %0d, placement gives sub-core %0d", c.label, subcore,
                            c.expect_subcore));
    $display("[test] %s: %s (CTA %0d, %0d warps) in sub-core %0d, accepted from cycle %0d, first retire %0d, last completion %0d, %0d exchanged words checked, %0d wrong",
             name, c.label, c.cta, c.warps, subcore, first_accept(c), first_retire(c), last_done(c), checked,
             wrong);
    return subcore;
  endfunction

  // Zero the budgets of unused partitions and give the rest of the window to the ones in use
  task share_budget(int budget[NumParts]);
    for (int p = 0; p < NumParts; p++)
      if (budget[p] < 256) env.apb.write(part_reg(p, PartBudget), budget[p]);
    for (int p = 0; p < NumParts; p++)
      if (budget[p] >= 256) env.apb.write(part_reg(p, PartBudget), budget[p]);
  endtask

  // Read the watchdog flags of a partition and fail on any
  task check_no_watchdog(int part, string when);
    word_t fault;
    env.apb.read(part_reg(part, PartFault), fault);
    $display("[test] %s: partition %0d FAULT %08h %s", name, part, fault, when);
    if ((fault & (FaultStarve | FaultProgress)) != 0)
      env.sb.fail($sformatf("partition %0d FAULT %08h %s: starve %0d progress %0d", part, fault, when,
                            fault[8], fault[9]));
  endtask

  virtual task run();
    int unsigned missed = ksc_cta_order_check::self_test();
    if (TbSubCores < 2) return;
    if (missed != 0) env.sb.fail($sformatf("the launch-order check missed %0d of 7 cases of its self-test", missed));
    fork
      watch_ports();
    join_none
    super.run();
    $display("[test] %s: launch order checked on %0d launches, %0d CTA indices reused, %0d violations", name,
             order.launches, order.reuses, order.violations);

    // Leave time for a second completion of any launch to show
    wait_cycles(1000);
    if (env.monitor.completions != env.sb.expected)
      env.sb.fail($sformatf("%0d completions for %0d launches", env.monitor.completions, env.sb.expected));
  endtask
endclass

// DR-19: a first warp rejected while its partition drains leaves nothing behind, so the same CTA index
// with another size runs whole in one sub-core after the partition is enabled again, with and without
// a change of slot owners while it is DISABLED. A CTA still in progress when the partition reaches
// DISABLED is forgotten too.
class ksc_sc_drain_reuse_test extends ksc_sc_review_test;
  localparam int Part = 1;
  localparam int Spare = 3;
  int budget[NumParts] = '{256, 768, 0, 0};
  bit [1:0] saved_owner[NumSlots];

  function new(ksc_env env);
    super.new("review_sc_drain_reuse", env);
    env.memory.latency_min = 5;
    env.memory.latency_max = 60;
    env.memory.stall_percent = 10;
    env.monitor.done_stall_percent = 10;
  endfunction

  virtual task configure();
    share_budget(budget);
    env.enable(0);
    env.enable(Part);
    watch_part[0] = 1;
    watch_part[Part] = 1;
  endtask

  // Launch a first warp during the drain and expect REJECTED from the distributor, with no CTA left in
  // progress
  task launch_drain_reject(int cta, int cta_warps, output ksc_launch_item item);
    item = env.make_launch(null, Part, CtaRegs, '1, 0);
    item.launch.cta = cta;
    item.launch.cta_warps = cta_warps;
    holders[Part][cta].push_back(item.launch.launch_id);
    rsb.launched_by_part[Part]++;
    env.launch(item);
    item.expect_reject = 1;
    item.expect_dist_reject = 1;
    env.sb.cta_withdraw(Part, cta);
  endtask

  task round(int number, bit move_owners, int rejected_size, int new_size);
    ksc_sc_cta first;
    ksc_sc_cta again;
    ksc_sc_cta after;
    ksc_launch_item rejected[2];
    int waited;
    longint first_end;
    $display("[test] %s: round %0d, CTA 2 of %0d warps rejected in the drain, then CTA 2 of %0d warps%s", name,
             number, rejected_size, new_size, move_owners ? " after sub-core 1's slots of partition 1 move to partition 3" : "");

    // Run three warps of CTA 0 to the barrier, so the fourth is still to come when the drain starts
    first = make_cta($sformatf("r%0d_cta0", number), Part, 0, 4, 20, 0);
    first.items[3] = env.make_launch(exchange_kernel($sformatf("r%0d_cta0_w3_slow", number), 3, 4, first.exchange, 150),
                                     Part, CtaRegs, '1, 3);
    first.items[3].launch.cta_warps = 4;
    first.expect_subcore = 0;
    launch_cta(first, 0, 2);
    wait_cta_started(first, 3);
    wait_cycles(200);
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    expect_state(Part, PART_DRAINING, "right after the drain command");

    // Launch the fourth warp, which follows its CTA in progress, and two first warps of CTA 2
    launch_cta(first, 3, 3);
    for (int n = 0; n < 2; n++) launch_drain_reject(2, rejected_size, rejected[n]);
    while (!launch_done(rejected[0].launch.launch_id) || !launch_done(rejected[1].launch.launch_id))
      wait_cycles(2);
    order.abandon(Part, 2);
    foreach (rejected[n])
      $display("[test] %s: first warp %0d of CTA 2 accepted at cycle %0d during the drain, completed %s at cycle %0d",
               name, rejected[n].launch.launch_id, accepted_at[rejected[n].launch.launch_id],
               rsb.final_status[rejected[n].launch.launch_id].name(), done_at[rejected[n].launch.launch_id]);

    // Let CTA 0 finish and the partition disable itself
    wait_cta_done(first);
    first_end = nth_done(first, 1);
    foreach (rejected[n])
      if (accepted_at[rejected[n].launch.launch_id] >= first_end)
        env.sb.fail($sformatf("round %0d: rejected launch %0d was accepted at cycle %0d, after CTA 0 began to complete at %0d",
                              number, rejected[n].launch.launch_id, accepted_at[rejected[n].launch.launch_id],
                              first_end));
    wait_state(Part, PART_DISABLED, 3000, waited);
    for (int n = 0; n < 20; n++) begin
      @(posedge env.vif.clk);
      if (env.vif.launch_ready[Part] !== 1'b0) begin
        env.sb.fail($sformatf("launch_ready_o[%0d] high while the partition is DISABLED", Part));
        break;
      end
    end
    env.sb.cta_end(Part);
    void'(check_cta(first));

    // Move sub-core 1's slots of the partition to a partition that stays DISABLED
    if (move_owners) begin
      bit [1:0] owner[NumSlots] = env.sb.slot_owner[Second];
      saved_owner = owner;
      for (int s = 0; s < NumSlots; s++) if (owner[s] == Part) owner[s] = Spare;
      env.set_subcore_slot_owners(1, owner);
      env.apb.check(RegSlotOwner2, owner_word(owner, 0));
      env.apb.check(RegSlotOwner3, owner_word(owner, 16));
    end
    env.enable(Part);
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);

    // Launch CTA 2 again with another size, and a CTA behind it that must find room
    again = make_cta($sformatf("r%0d_cta2_%0dwarps", number, new_size), Part, 2, new_size, 30, 25);
    again.expect_subcore = 0;
    launch_cta(again);

    // Sub-core 0 then has too few free slots, so CTA 3 goes to sub-core 1, or waits for CTA 2 to end
    // when sub-core 1 holds no slot of the partition
    after = make_cta($sformatf("r%0d_cta3", number), Part, 3, 2, 10, 10);
    after.expect_subcore = move_owners ? 0 : 1;
    launch_cta(after);
    wait_cta_done(again);
    wait_cta_done(after);
    void'(check_cta(again));
    void'(check_cta(after));
    if (move_owners && first_retire(after) <= nth_done(again, after.warps - (8 - new_size)))
      env.sb.fail($sformatf("round %0d: CTA 3 started at cycle %0d, before CTA 2 left it room (cycle %0d)", number,
                            first_retire(after), nth_done(again, after.warps - (8 - new_size))));
  endtask

  // Mix a few nodes into the accumulators and store them, with no barrier
  function ksc_kernel short_kernel(string name);
    ksc_kernel k = start_kernel(name);
    repeat (12) work(k);
    store_results(k);
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function word_t owner_word(bit [1:0] owner[NumSlots], int first);
    word_t value = '0;
    for (int s = 0; s < 16; s++) value[2*s +: 2] = owner[first + s];
    return value;
  endfunction

  // Leave a CTA in progress in sub-core 1 when the partition drains to DISABLED, then launch its index
  // again with a barrier, which must be placed afresh
  task round_abandoned(int number);
    ksc_sc_cta first;
    ksc_sc_cta again;
    ksc_launch_item part_launched[$];
    int waited;
    $display("[test] %s: round %0d, two of four warps of CTA 5 launched when the partition drains", name, number);

    // Give sub-core 1 its slots of the partition back
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    wait_state(Part, PART_DISABLED, 3000, waited);
    env.sb.cta_end(Part);
    env.set_subcore_slot_owners(1, saved_owner);
    env.apb.check(RegSlotOwner2, owner_word(saved_owner, 0));
    env.apb.check(RegSlotOwner3, owner_word(saved_owner, 16));
    env.enable(Part);
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);

    // Fill half of sub-core 0 with CTA 0, so the first warps of CTA 5 go to sub-core 1
    first = make_cta($sformatf("r%0d_cta0", number), Part, 0, 4, 120, 0);
    first.expect_subcore = 0;
    launch_cta(first);
    for (int w = 0; w < 2; w++) begin
      ksc_launch_item item = env.make_launch(short_kernel($sformatf("r%0d_cta5_w%0d", number, w)), Part, 16, '1,
                                             OutBase + 32'h0001_0000 * kernels_built);
      item.launch.cta = 5;
      item.launch.cta_warps = 4;
      holders[Part][5].push_back(item.launch.launch_id);
      rsb.launched_by_part[Part]++;
      env.launch(item);
      part_launched.push_back(item);
    end
    foreach (part_launched[w])
      while (!launch_done(part_launched[w].launch.launch_id)) wait_cycles(4);
    order.abandon(Part, 5);
    foreach (part_launched[w]) begin
      int id = part_launched[w].launch.launch_id;
      $display("[test] %s: warp %0d of CTA 5 (launch %0d) ran in sub-core %0d and completed %s", name, w, id,
               rsb.records[id].subcore, rsb.final_status[id].name());
      if (rsb.records[id].subcore != 1 || rsb.final_status[id] != DONE_OK)
        env.sb.fail($sformatf("warp %0d of CTA 5 (launch %0d) completed %s in sub-core %0d, expected DONE_OK in sub-core 1",
                              w, id, rsb.final_status[id].name(), rsb.records[id].subcore));
    end

    // Drain while CTA 0 runs, so the partition reaches DISABLED with CTA 5 in progress
    if (done_count(first) > 0) env.sb.fail("CTA 0 began to complete before the drain");
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    wait_cta_done(first);
    wait_state(Part, PART_DISABLED, 3000, waited);
    env.sb.cta_end(Part);
    void'(check_cta(first));

    // Launch CTA 5 again with six warps and barriers
    env.enable(Part);
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);
    again = make_cta($sformatf("r%0d_cta5_6warps", number), Part, 5, 6, 30, 25);
    again.expect_subcore = 0;
    launch_cta(again);
    wait_cta_done(again);
    void'(check_cta(again));
  endtask

  virtual task stimulus();
    fork
      feed(0, "compute", per_core(1));
    join_none
    round(1, 0, 4, 6);
    round(2, 1, 5, 7);
    round_abandoned(3);
    stop_feed = 1;
  endtask
endclass

// DR-20: CTAs of five and six warps with barriers, launched one after another for a partition that owns
// eight slots in each sub-core, so some first warps wait for room. Every CTA runs whole in one sub-core
// and completes, with the progress watchdog armed.
class ksc_sc_placement_test extends ksc_sc_review_test;
  localparam int ProgressLimit = 4096;
  int budget[NumParts] = '{1024, 0, 0, 0};
  int sizes[$] = '{5, 5, 5, 6, 6, 6, 8, 1};

  function new(ksc_env env);
    super.new("review_sc_placement", env);
    env.memory.latency_min = 5;
    env.memory.latency_max = 60;
    env.memory.stall_percent = 10;
    env.monitor.done_stall_percent = 10;
  endfunction

  virtual task configure();
    share_budget(budget);
    env.apb.write(part_reg(0, PartCtrl), CtrlIrqEnable);
    env.apb.write(part_reg(0, PartWdProgress), ProgressLimit);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  virtual task stimulus();
    ksc_sc_cta list[$];
    int subcore[$];
    longint freed;

    // Queue every CTA at once: the launcher offers them in order, one after another
    foreach (sizes[i]) begin
      ksc_sc_cta c = make_cta($sformatf("cta%0d_%0dwarps", i, sizes[i]), 0, i, sizes[i], 10, 15);
      list.push_back(c);
    end
    list[0].expect_subcore = 0;
    list[1].expect_subcore = 1;
    foreach (list[i]) launch_cta(list[i]);
    foreach (list[i]) wait_cta_done(list[i]);
    foreach (list[i]) subcore.push_back(check_cta(list[i]));

    // The third CTA finds no room until two warps of the CTA in its sub-core (the first CTA in sub-core
    // 0, the second in sub-core 1) have completed
    if (subcore[2] == 0 || subcore[2] == 1) begin
      freed = nth_done(list[subcore[2]], 2);
      $display("[test] %s: third CTA first retired at cycle %0d in sub-core %0d, where the second completion of %s came at cycle %0d",
               name, first_retire(list[2]), subcore[2], list[subcore[2]].label, freed);
      if (freed < 0 || first_retire(list[2]) <= freed)
        env.sb.fail($sformatf("third CTA started in sub-core %0d at cycle %0d, before five of its slots were free (cycle %0d)",
                              subcore[2], first_retire(list[2]), freed));
    end

    // The eight-warp CTA needs every slot of the partition in its sub-core
    foreach (list[i])
      if (i < 6 && subcore[i] == subcore[6] && first_retire(list[6]) <= last_done(list[i]) &&
          first_retire(list[i]) < first_retire(list[6]))
        env.sb.fail($sformatf("the eight-warp CTA started at cycle %0d in sub-core %0d before %s there had completed (cycle %0d)",
                              first_retire(list[6]), subcore[6], list[i].label, last_done(list[i])));
    check_no_watchdog(0, "after every CTA completed");
  endtask
endclass

// DR-21: a CTA index reused only after every warp of its previous CTA has completed, in the same sub-core
// because the other one is fuller, with the barrier exchange and results checked
class ksc_sc_cta_reuse_test extends ksc_sc_review_test;
  int budget[NumParts] = '{1024, 0, 0, 0};

  function new(ksc_env env);
    super.new("review_sc_cta_reuse", env);
    env.memory.latency_min = 5;
    env.memory.latency_max = 60;
    env.memory.stall_percent = 10;
    env.monitor.done_stall_percent = 10;
    env.launcher.gap_max = 0;
  endfunction

  virtual task configure();
    share_budget(budget);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // Check the previous CTA of the index was complete when the reuse was accepted
  function void check_reuse(ksc_sc_cta previous, ksc_sc_cta reuse, ksc_sc_cta fuller);
    longint reused = first_accept(reuse);
    $display("[test] %s: CTA %0d reused at cycle %0d, %0d cycles after the last completion of %s; %s had %0d of %0d warps completed then",
             name, reuse.cta, reused, reused - last_done(previous), previous.label, fuller.label,
             done_before(fuller, reused), fuller.warps);
    if (last_done(previous) < 0 || reused <= last_done(previous))
      env.sb.fail($sformatf("%s accepted at cycle %0d, before %s completed (cycle %0d)", reuse.label, reused,
                            previous.label, last_done(previous)));
    if (nth_done(fuller, 1) >= 0 && nth_done(fuller, 1) <= reused)
      env.sb.fail($sformatf("%s began to complete at cycle %0d, before the reuse at %0d, so the other sub-core was not fuller",
                            fuller.label, nth_done(fuller, 1), reused));
  endfunction

  virtual task stimulus();
    ksc_sc_cta cta0 = make_cta("cta0_4warps", 0, 0, 4, 10, 10);
    ksc_sc_cta cta1 = make_cta("cta1_6warps_long", 0, 1, 6, 250, 5);
    ksc_sc_cta cta0_again;
    ksc_sc_cta cta2;
    ksc_sc_cta cta1_again;
    cta0.expect_subcore = 0;
    cta1.expect_subcore = 1;
    launch_cta(cta0);
    launch_cta(cta1);

    // Reuse CTA 0 as soon as it has completed, while CTA 1 fills sub-core 1
    wait_cta_done(cta0);
    cta0_again = make_cta("cta0_again_5warps", 0, 0, 5, 10, 10);
    cta0_again.expect_subcore = 0;
    launch_cta(cta0_again);
    wait_cta_done(cta0_again);

    // Fill sub-core 0, then reuse CTA 1 as soon as it has completed
    cta2 = make_cta("cta2_7warps_long", 0, 2, 7, 450, 5);
    cta2.expect_subcore = 0;
    launch_cta(cta2);
    wait_cta_done(cta1);
    cta1_again = make_cta("cta1_again_3warps", 0, 1, 3, 10, 10);
    cta1_again.expect_subcore = 1;
    launch_cta(cta1_again);
    wait_cta_done(cta1_again);
    wait_cta_done(cta2);

    foreach (ctas[i]) void'(check_cta(ctas[i]));
    check_reuse(cta0, cta0_again, cta1);
    check_reuse(cta1, cta1_again, cta2);
  endtask
endclass

// DR-22: load data for both sub-cores arrives together while partitions 1 to 3 load the banks of
// sub-core 1. The time from the response to the retire of partition 0's probe loads in sub-core 0 is
// measured with and without that load.
class ksc_sc_load_buffer_test extends ksc_sc_review_test;
  localparam int Probes = 160;
  localparam int Near = 4;
  localparam string Phases[3] = '{"solo", "warmup", "loaded"};
  string  phase = "solo";
  bit     probe_tag[int];
  bit     busy_tag[int];
  longint probe_request = -1;
  longint probe_response = -1;
  longint busy_responses[$];
  int     response_latency[string][$];
  int     request_latency[string][$];
  int     overlapped[string];
  longint busy_loads;
  longint busy_answered;
  longint reads_start[NumBanks];
  longint cycles_start;

  function new(ksc_env env);
    super.new("review_sc_load_buffer", env);
    env.memory.latency_min = 20;
    env.memory.latency_max = 20;
    foreach (Phases[i]) begin
      response_latency[Phases[i]] = {};
      request_latency[Phases[i]] = {};
      overlapped[Phases[i]] = 0;
    end
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots];

    // Give partition 0 every slot of sub-core 0, and in sub-core 1 give partition p the slots with slot
    // mod 4 equal to p - 1, so partitions 1 to 3 aim their writes at bank 0 there
    foreach (owner[s]) owner[s] = 0;
    env.set_subcore_slot_owners(0, owner);
    foreach (owner[s]) owner[s] = 2'((s + 1) % 4);
    env.set_subcore_slot_owners(1, owner);
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    env.apb.write(part_reg(0, PartCtrl), 3);
    env.enable(0);
    watch_part[0] = 1;
  endtask

  // Time each probe load from its request and from its response to its retire, and note the loads
  // of partition 2 answered near it
  task time_probes();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1 && !env.vif.mem_req.write) begin
        if (env.vif.mem_req.part == 0) begin
          probe_tag[int'(env.vif.mem_req.tag)] = 1;
          probe_request = ksc_clock::cycle;
        end else if (env.vif.mem_req.part == 2) begin
          busy_tag[int'(env.vif.mem_req.tag)] = 1;
        end
      end
      if (env.vif.mem_rsp_valid === 1'b1 && env.vif.mem_rsp_ready === 1'b1) begin
        int tag = env.vif.mem_rsp.tag;
        if (probe_tag.exists(tag)) begin
          probe_tag.delete(tag);
          probe_response = ksc_clock::cycle;
        end else if (busy_tag.exists(tag)) begin
          busy_tag.delete(tag);
          busy_answered++;
          busy_responses.push_back(ksc_clock::cycle);
          if (busy_responses.size() > 64) void'(busy_responses.pop_front());
        end
      end
      if (env.vif.retire[Second][RetireMem].valid === 1'b1 && env.vif.retire[Second][RetireMem].part == 2) busy_loads++;
      if (env.vif.retire[0][RetireMem].valid === 1'b1 && env.vif.retire[0][RetireMem].part == 0 &&
          probe_pc.exists(env.vif.retire[0][RetireMem].pc) && probe_response >= 0) begin
        bit near = 0;
        foreach (busy_responses[i])
          if (busy_responses[i] >= probe_response - Near && busy_responses[i] <= probe_response + Near) near = 1;
        response_latency[phase].push_back(int'(ksc_clock::cycle - probe_response));
        request_latency[phase].push_back(int'(ksc_clock::cycle - probe_request));
        if (near) overlapped[phase]++;
        probe_response = -1;
      end
    end
  endtask

  task wait_probes(string name_of_phase);
    longint start = ksc_clock::cycle;
    phase = name_of_phase;
    while (response_latency[phase].size() < Probes && ksc_clock::cycle - start < 100_000) wait_cycles(16);
    if (response_latency[phase].size() < Probes)
      env.sb.fail($sformatf("%s: %0d of %0d probe loads timed", phase, response_latency[phase].size(), Probes));
  endtask

  function void figures(string which, output real mean, output int worst, output real request_mean);
    longint sum = 0;
    longint request_sum = 0;
    worst = 0;
    foreach (response_latency[which][i]) begin
      sum += response_latency[which][i];
      if (response_latency[which][i] > worst) worst = response_latency[which][i];
    end
    foreach (request_latency[which][i]) request_sum += request_latency[which][i];
    mean = response_latency[which].size() > 0 ? real'(sum) / response_latency[which].size() : 0.0;
    request_mean = request_latency[which].size() > 0 ? real'(request_sum) / request_latency[which].size() : 0.0;
  endfunction

  virtual task stimulus();
    real mean[2];
    real request_mean[2];
    int worst[2];
    string line = "";
    longint span;
    fork
      time_probes();
      feed(0, "probe", 1);
    join_none

    // Probe alone
    wait_cycles(1000);
    wait_probes("solo");

    // Probe beside bank-0 writers and loads in sub-core 1
    phase = "warmup";
    for (int p = 1; p < NumParts; p++) env.enable(p);
    fork
      feed(1, "shape", 8, 16, SHAPE_BANK0_INT, 240);
      feed(2, "shape", 8, 16, SHAPE_BANK0_LOAD, 240);
      feed(3, "shape", 8, 16, SHAPE_BANK0_INT, 240);
    join_none
    wait_cycles(2000);
    cycles_start = ksc_bank_load::cycles;
    foreach (reads_start[b]) reads_start[b] = ksc_bank_load::reads[b];
    busy_loads = 0;
    busy_answered = 0;
    wait_probes("loaded");
    span = ksc_bank_load::cycles - cycles_start;
    for (int b = 0; b < NumBanks; b++)
      line = {line, $sformatf(" bank%0d=%0.3f", b, span == 0 ? 0.0 : real'(ksc_bank_load::reads[b] - reads_start[b]) / span)};
    stop_feed = 1;

    figures("solo", mean[0], worst[0], request_mean[0]);
    figures("loaded", mean[1], worst[1], request_mean[1]);
    $display("[test] %s: sub-core 1 register reads per cycle in the loaded phase:%s; %0d loads of partition 2 retired there, its responses took %0.3f of the response port's cycles",
             name, line, busy_loads, span == 0 ? 0.0 : real'(busy_answered) / span);
    $display("LOAD_BUFFER response_to_retire solo=%0.2f worst=%0d loaded=%0.2f worst=%0d; request_to_retire solo=%0.2f loaded=%0.2f; probes=%0d/%0d, %0d loaded probes with a load of sub-core 1 answered within %0d cycles",
             mean[0], worst[0], mean[1], worst[1], request_mean[0], request_mean[1], response_latency["solo"].size(), response_latency["loaded"].size(),
             overlapped["loaded"], Near);

    // The premise: sub-core 1 loads while its banks are busy, around the probe's responses
    if (busy_loads == 0) env.sb.fail("partition 2 retired no load in sub-core 1 during the loaded phase");
    if (overlapped["loaded"] < response_latency["loaded"].size() / 4)
      env.sb.fail($sformatf("only %0d of %0d loaded probes had a load of sub-core 1 answered within %0d cycles",
                            overlapped["loaded"], response_latency["loaded"].size(), Near));

    // No worse with the other sub-core loaded
    if (mean[1] > mean[0] || worst[1] > worst[0])
      env.sb.fail($sformatf("probe load in sub-core 0 took %0.2f cycles on average (worst %0d) from response to retire with sub-core 1 loaded, %0.2f (worst %0d) without",
                            mean[1], worst[1], mean[0], worst[0]));
  endtask
endclass

// DR-23: partitions 1 and 2, at levels 2 and 1, flood three-line loads from both sub-cores while
// partition 0 at level 3 runs ALU code. Each flooding partition's loads retire at like rates in both
// sub-cores, with the starvation watchdogs armed.
class ksc_sc_mem_tie_test extends ksc_sc_review_test;
  localparam int Windows = 12;
  localparam real MaxRatio = 2.0;
  localparam int MinLoads = 100;
  localparam int StarveLimit = 2048;
  int     budget[NumParts] = '{256, 384, 384, 0};
  int     level[NumParts] = '{3, 2, 1, 0};
  bit     counting;
  longint loads_of[NumParts][TbSubCores];

  function new(ksc_env env);
    super.new("review_sc_mem_tie", env);
  endfunction

  virtual task configure();
    share_budget(budget);
    env.apb.write(part_reg(3, PartTagQuota), 0);
    for (int p = 1; p < 3; p++) env.apb.write(part_reg(p, PartTagQuota), 24);
    for (int p = 0; p < 3; p++) begin
      env.apb.write(part_reg(p, PartCtrl), level[p] | CtrlIrqEnable);
      env.apb.write(part_reg(p, PartWdStarve), p == 0 ? 8 : StarveLimit);
      env.enable(p);
      watch_part[p] = 1;
    end
  endtask

  // Count loads that complete in each sub-core
  task count_loads();
    forever begin
      @(posedge env.vif.clk);
      if (!counting) continue;
      for (int sc = 0; sc < TbSubCores; sc++) begin
        retire_t r = env.vif.retire[sc][RetireMem];
        inst_word_t word;
        if (r.valid !== 1'b1 || r.cause != TRAP_NONE) continue;
        word = env.code.get(r.pc);
        if (word[63:58] == OP_LDG) loads_of[r.part][sc]++;
      end
    end
  endtask

  virtual task stimulus();
    fork
      count_loads();
      feed(0, "compute", per_core(4));
      feed(1, "flood3", per_core(4), 32);
      feed(2, "flood3", per_core(4), 32);
    join_none
    wait_cycles(3000);
    counting = 1;
    wait_cycles(1024 * Windows);
    counting = 0;
    stop_feed = 1;
    for (int p = 1; p <= 2; p++) begin
      longint low = loads_of[p][0] < loads_of[p][Second] ? loads_of[p][0] : loads_of[p][Second];
      longint high = loads_of[p][0] < loads_of[p][Second] ? loads_of[p][Second] : loads_of[p][0];
      real ratio = low == 0 ? 0.0 : real'(high) / low;
      $display("MEM_TIE part=%0d level=%0d loads_sc0=%0d loads_sc1=%0d ratio=%0.3f limit=%0.1f cycles=%0d result=%s", p,
               level[p], loads_of[p][0], loads_of[p][Second], ratio, MaxRatio, 1024 * Windows,
               low >= MinLoads && ratio <= MaxRatio ? "MET" : "MISSED");
      if (low < MinLoads)
        env.sb.fail($sformatf("partition %0d retired %0d and %0d loads in sub-cores 0 and 1, fewer than %0d in one",
                              p, loads_of[p][0], loads_of[p][Second], MinLoads));
      else if (ratio > MaxRatio)
        env.sb.fail($sformatf("partition %0d retired %0d and %0d loads in sub-cores 0 and 1, a ratio of %0.2f above %0.1f",
                              p, loads_of[p][0], loads_of[p][Second], ratio, MaxRatio));
    end
    $display("[test] %s: %0.3f loads of partitions 1 and 2 per cycle, of at most 0.5 memory instructions per cycle; partition 0 retired %0d loads",
             name, real'(loads_of[1][0] + loads_of[1][Second] + loads_of[2][0] + loads_of[2][Second]) / (1024 * Windows),
             loads_of[0][0] + loads_of[0][Second]);
  endtask

  virtual task run();
    super.run();
    for (int p = 0; p < 3; p++) check_no_watchdog(p, "at the end");
  endtask
endclass

// DR-24: a distributor REJECTED waits on done_o under a long done_ready_i stall while its partition is
// killed, or halted by an INJECT_MASK write aimed at a sub-core. The waiting completion is kept, every
// launch completes exactly once, and done_o holds still while it waits.
class ksc_sc_reject_stall_test extends ksc_sc_review_test;
  localparam int Part = 1;
  localparam int StallBefore = 1500;
  localparam int StallAfter = 1500;
  bit           halt;
  longint       held_cycles;
  longint       held_changes;

  function new(ksc_env env, string name);
    super.new(name, env);
    halt = name == "review_sc_reject_halt";
    env.memory.latency_min = 5;
    env.memory.latency_max = 40;
    env.monitor.done_stall_percent = 10;
    compute_length = 2000;
  endfunction

  virtual task configure();
    env.enable(0);
    if (halt) begin
      env.apb.write(part_reg(Part, PartCtrl), CtrlIrqEnable);
      expect_faults(Part);
    end
    env.enable(Part);
    watch_part[0] = 1;
  endtask

  // Check done_o holds a launch's completion, unchanged, for a number of cycles
  task hold_check(int id, int cycles, string when);
    done_t held = env.vif.done;
    for (int n = 0; n < cycles; n++) begin
      @(posedge env.vif.clk);
      held_cycles++;
      if (env.vif.done_valid !== 1'b1 || env.vif.done !== held || env.vif.done_ready !== 1'b0) begin
        held_changes++;
        env.sb.fail($sformatf("%s: done_valid_o %b done_ready_i %b, done_o launch %0d %s, while launch %0d's completion waited",
                              when, env.vif.done_valid, env.vif.done_ready, env.vif.done.launch_id,
                              env.vif.done.status.name(), id));
        break;
      end
    end
  endtask

  virtual task stimulus();
    ksc_launch_item resident[$];
    ksc_launch_item item;
    ksc_launch_item rejected;
    ksc_launch_item queued;
    ksc_sc_cta after;
    int waited;
    int cta;
    int latency;
    longint start;
    done_status_e ends[$];
    if (halt) ends = '{DONE_FAULTED, DONE_KILLED};
    else ends = '{DONE_KILLED};

    // Long warps: two in each partition
    for (int n = 0; n < 2; n++) begin
      launch_single(compute_kernel($sformatf("p0_long_%0d", n)), 0, 16, 0, item);
      launch_single(compute_kernel($sformatf("p%0d_long_%0d", Part, n)), Part, 16, 1, item);
      resident.push_back(item);
    end
    while (rsb.started_in(Part) < 2 || rsb.started_in(0) < 2) wait_cycles(4);

    // Hold done_ready_i low, then launch the first warp of a twelve-warp CTA, which no sub-core holds
    env.monitor.done_stall_percent = 100;
    wait_cycles(4);
    rejected = env.make_launch(null, Part, 16, '1, 0);
    free_cta(Part, cta);
    rejected.launch.cta = cta;
    rejected.launch.cta_warps = 12;
    holders[Part][cta].push_back(rejected.launch.launch_id);
    rsb.launched_by_part[Part]++;
    env.launch(rejected);
    if (!rejected.expect_dist_reject)
      env.sb.fail("the scoreboard does not predict a distributor rejection of a twelve-warp CTA");
    while (!accepted_at.exists(rejected.launch.launch_id)) wait_cycles(1);
    order.abandon(Part, rejected.launch.cta);

    // Queue one more launch behind it, which the kill or halt must complete KILLED or FAULTED
    launch_single(compute_kernel($sformatf("p%0d_queued", Part)), Part, 16, 1, queued);

    // Wait for the rejection on done_o and hold it there
    start = ksc_clock::cycle;
    while (!(env.vif.done_valid === 1'b1 && env.vif.done.launch_id == rejected.launch.launch_id) &&
           ksc_clock::cycle - start < 2000)
      @(posedge env.vif.clk);
    if (env.vif.done_valid !== 1'b1 || env.vif.done.launch_id != rejected.launch.launch_id) begin
      env.sb.fail($sformatf("launch %0d's REJECTED never showed on done_o (done_valid_o %b, launch %0d)",
                            rejected.launch.launch_id, env.vif.done_valid, env.vif.done.launch_id));
    end else begin
      $display("[test] %s: launch %0d shows %s on done_o from sub-core %0d slot %0d at cycle %0d", name,
               rejected.launch.launch_id, env.vif.done.status.name(), env.vif.done.subcore, env.vif.done.slot,
               ksc_clock::cycle);
      hold_check(rejected.launch.launch_id, StallBefore, "before the kill");
    end

    // Kill the partition, or halt it through the active-mask parity of a resident warp
    if (halt) begin
      ksc_warp_record victim = rsb.records[resident[0].launch.launch_id];
      word_t target;
      foreach (resident[i])
        if (rsb.records[resident[i].launch.launch_id].subcore == 1) victim = rsb.records[resident[i].launch.launch_id];
      target = inject_mask(victim.slot, victim.subcore);
      $display("[test] %s: INJECT_MASK %08h on the warp of launch %0d, sub-core %0d slot %0d", name, target,
               victim.item.launch.launch_id, target[10], target[4:0]);
      if (victim.subcore != 1) env.sb.fail("no warp of the partition runs in sub-core 1 for the injection");
      timed_fault_write(RegInjectMask, target, Part, FAULT_MASK_PARITY, latency);
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("mask-parity injection reported after %0d cycles", latency));
    end else begin
      env.apb.write(part_reg(Part, PartCmd), CmdKill);
    end
    env.sb.cta_end(Part);
    if (env.vif.done_valid === 1'b1) hold_check(rejected.launch.launch_id, StallAfter, "after the kill or halt");
    expect_state(Part, halt ? PART_HALTING : PART_KILLING, "with its completions waiting on done_o");

    // Release the port and let every completion out
    env.monitor.done_stall_percent = 10;
    start = ksc_clock::cycle;
    while (rsb.done_by_part[Part] < rsb.launched_by_part[Part] && ksc_clock::cycle - start < 5000) wait_cycles(4);
    if (halt) begin
      wait_state(Part, PART_HALTED, 3000, waited);
      env.apb.write(part_reg(Part, PartFault), FaultClearAll);
    end
    wait_state(Part, PART_DISABLED, 3000, waited);
    check_completions(Part, ends, halt ? "halt with a rejection waiting" : "kill with a rejection waiting");
    if (rsb.final_status[rejected.launch.launch_id] != DONE_REJECTED)
      env.sb.fail($sformatf("launch %0d completed %s, expected to keep its REJECTED", rejected.launch.launch_id,
                            rsb.final_status[rejected.launch.launch_id].name()));
    $display("[test] %s: done_o held for %0d cycles with %0d changes; launch %0d %s, queued launch %0d %s", name,
             held_cycles, held_changes, rejected.launch.launch_id,
             rsb.final_status[rejected.launch.launch_id].name(), queued.launch.launch_id,
             rsb.final_status[queued.launch.launch_id].name());

    // Run a full CTA on the partition again
    env.enable(Part);
    after = make_cta("after_8warps", Part, -1, 8, 20, 10);
    after.expect_subcore = 0;
    launch_cta(after);
    wait_cta_done(after);
    void'(check_cta(after));

  endtask
endclass

// A first warp that the distributor placed before a drain began, and that waited there for room in its
// sub-core's launch queue, is handed to that sub-core during the drain and rejected by its slot manager,
// because its CTA has no launched warp in the partition. The partition owns slots in sub-core 0 only, and
// its region holds two 64-register warps, so two later warps of a resident CTA fill the launch queue.
class ksc_sc_drain_orphan_test extends ksc_sc_review_test;
  localparam int Part = 1;
  localparam int Spare = 3;
  localparam int WideRegs = 64;
  localparam int HeldWarps = 4;

  ksc_launch_item held[HeldWarps];
  ksc_launch_item orphan;
  done_t          orphan_done;
  bit             orphan_seen;

  function new(ksc_env env);
    super.new("review_sc_drain_orphan", env);
    env.memory.latency_min = 5;
    env.memory.latency_max = 40;
    env.monitor.done_stall_percent = 10;
    compute_length = 1200;
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots] = env.sb.slot_owner[Second];

    // Move sub-core 1's slots of the partition to a partition that stays DISABLED
    for (int s = 0; s < NumSlots; s++) if (owner[s] == Part) owner[s] = Spare;
    env.set_subcore_slot_owners(Second, owner);
    env.enable(0);
    env.enable(Part);
    watch_part[0] = 1;
    $display("[test] %s: partition %0d owns %0d slots in sub-core 0 and %0d in sub-core 1, region of %0d blocks",
             name, Part, env.sb.owned_slots(Part, 0), env.sb.owned_slots(Part, Second), env.sb.region_blocks[Part]);
  endtask

  // Keep the completion of the orphan launch as it leaves the port
  task watch_orphan();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1 &&
          env.vif.done.launch_id == orphan.launch.launch_id) begin
        orphan_done = env.vif.done;
        orphan_seen = 1;
        return;
      end
    end
  endtask

  virtual task stimulus();
    int cta;
    int waited;
    longint drain_at;
    longint second_done;
    longint held_done[$];

    fork
      feed(0, "compute", per_core(1));
    join_none

    // Launch a CTA of four 64-register warps, two of which wait in the launch queue for blocks
    free_cta(Part, cta);
    for (int w = 0; w < HeldWarps; w++) begin
      ksc_kernel k = compute_kernel($sformatf("p%0d_held_w%0d", Part, w));
      held[w] = env.make_launch(k, Part, WideRegs, '1, OutBase + 32'h0001_0000 * kernels_built);
      held[w].launch.cta = cta;
      held[w].launch.cta_warps = HeldWarps;
      holders[Part][cta].push_back(held[w].launch.launch_id);
      rsb.launched_by_part[Part]++;
      env.launch(held[w]);
    end
    $display("[test] %s: CTA %0d of partition %0d, %0d warps of %0d registers (launches %0d to %0d)", name, cta, Part,
             HeldWarps, WideRegs, held[0].launch.launch_id, held[HeldWarps-1].launch.launch_id);

    // Launch the first warp of a new CTA, which finds free slots but no room in the launch queue
    free_cta(Part, cta);
    orphan = env.make_launch(null, Part, 16, '1, 0);
    orphan.launch.cta = cta;
    orphan.launch.cta_warps = 1;
    holders[Part][cta].push_back(orphan.launch.launch_id);
    rsb.launched_by_part[Part]++;
    env.launch(orphan);
    orphan.expect_reject = 1;
    fork
      watch_orphan();
    join_none
    while (!accepted_at.exists(orphan.launch.launch_id)) wait_cycles(1);
    while (rsb.started_in(Part) < 2) wait_cycles(2);
    wait_cycles(50);

    // Drain while the first two warps run and the orphan launch waits in the distributor
    for (int w = 0; w < HeldWarps; w++)
      if (launch_done(held[w].launch.launch_id))
        env.sb.fail($sformatf("launch %0d completed before the drain", held[w].launch.launch_id));
    if (launch_done(orphan.launch.launch_id))
      env.sb.fail($sformatf("launch %0d completed before the drain", orphan.launch.launch_id));
    if (rsb.started_in(Part) != 2)
      env.sb.fail($sformatf("%0d warps of partition %0d started before the drain, expected 2", rsb.started_in(Part), Part));
    drain_at = ksc_clock::cycle;
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    expect_state(Part, PART_DRAINING, "right after the drain command");
    $display("[test] %s: drain at cycle %0d, orphan launch %0d accepted at cycle %0d", name, drain_at,
             orphan.launch.launch_id, accepted_at[orphan.launch.launch_id]);

    // Let the CTA finish and the partition disable itself
    for (int w = 0; w < HeldWarps; w++)
      while (!launch_done(held[w].launch.launch_id)) wait_cycles(4);
    while (!orphan_seen) wait_cycles(2);
    wait_state(Part, PART_DISABLED, 3000, waited);
    env.sb.cta_end(Part);
    stop_feed = 1;

    // Check the CTA ran whole in sub-core 0
    for (int w = 0; w < HeldWarps; w++) begin
      int id = held[w].launch.launch_id;
      $display("[test] %s: warp %0d (launch %0d) completed %s in sub-core %0d slot %0d at cycle %0d", name, w, id,
               rsb.final_status[id].name(), rsb.records[id].subcore, rsb.records[id].slot, done_at[id]);
      if (rsb.final_status[id] != DONE_OK || rsb.records[id].subcore != 0)
        env.sb.fail($sformatf("warp %0d (launch %0d) completed %s in sub-core %0d, expected DONE_OK in sub-core 0", w,
                              id, rsb.final_status[id].name(), rsb.records[id].subcore));
      if (w < 2) held_done.push_back(done_at[id]);
    end
    held_done.sort();
    second_done = held_done[1];

    // Check the slot manager rejected the orphan once both queued warps had their blocks
    $display("[test] %s: orphan launch %0d completed %s from sub-core %0d slot %0d cause %s pc %08h at cycle %0d",
             name, orphan.launch.launch_id, orphan_done.status.name(), orphan_done.subcore, orphan_done.slot,
             orphan_done.cause.name(), orphan_done.pc, done_at[orphan.launch.launch_id]);
    if (orphan_done.status != DONE_REJECTED || orphan_done.subcore != 0 || orphan_done.slot != 0 ||
        orphan_done.cause != TRAP_NONE || orphan_done.pc != 0)
      env.sb.fail($sformatf("orphan launch %0d completed %s sub-core %0d slot %0d cause %s pc %08h, expected DONE_REJECTED 0/0/TRAP_NONE/0",
                            orphan.launch.launch_id, orphan_done.status.name(), orphan_done.subcore,
                            orphan_done.slot, orphan_done.cause.name(), orphan_done.pc));
    if (done_at[orphan.launch.launch_id] <= second_done)
      env.sb.fail($sformatf("orphan launch %0d completed at cycle %0d, before the second of the first two warps at %0d left room for it in the launch queue",
                            orphan.launch.launch_id, done_at[orphan.launch.launch_id], second_done));
  endtask
endclass

// Build a review test of the second sub-core by name, or return null
function automatic ksc_test subcore_review_test(string name, ksc_env env);
  case (name)
    "review_sc_drain_reuse": begin
      automatic ksc_sc_drain_reuse_test t = new(env);
      return t;
    end
    "review_sc_placement": begin
      automatic ksc_sc_placement_test t = new(env);
      return t;
    end
    "review_sc_cta_reuse": begin
      automatic ksc_sc_cta_reuse_test t = new(env);
      return t;
    end
    "review_sc_load_buffer": begin
      automatic ksc_sc_load_buffer_test t = new(env);
      return t;
    end
    "review_sc_mem_tie": begin
      automatic ksc_sc_mem_tie_test t = new(env);
      return t;
    end
    "review_sc_reject_kill", "review_sc_reject_halt": begin
      automatic ksc_sc_reject_stall_test t = new(env, name);
      return t;
    end
    "review_sc_drain_orphan": begin
      automatic ksc_sc_drain_orphan_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
