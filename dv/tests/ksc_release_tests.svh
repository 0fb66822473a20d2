// Reset, kill and register-map tests

// Shared checks of the reset, kill and register-map tests
class ksc_release_test extends ksc_review_test;
  localparam int ReleaseEdges = 3;
  localparam int InitCycles = 128;
  localparam int ClearRows = 32;

  // End of the global registers, and STATUS with its init sweep done
  localparam bit [11:0] GlobalEnd = TbSubCores > 1 ? 12'h02C : 12'h024;
  localparam word_t StatusDone = TbSubCores > 1 ? 32'h3 : 32'h1;

  // Result of an APB access started while the core is in reset
  word_t       held_rdata;
  bit          held_slverr;
  bit          held_done;
  int unsigned probes;

  // Edges since rst_ni last rose, counted at falling edges so that a read at a rising edge sees no race
  int          release_edge_count;

  function new(string name, ksc_env env);
    super.new(name, env);
    env.memory.keep_over_reset = 1;
    env.icache.keep_over_reset = 1;
  endfunction

  task count_release_edges();
    forever begin
      @(negedge env.vif.clk);
      release_edge_count++;
    end
  endtask

  // Fail on any transfer or offer at an edge at which rst_ni is low
  task watch_reset();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b0) continue;
      if (env.vif.pready !== 1'b0 || env.vif.mem_rsp_ready !== 1'b0 || env.vif.icache_rsp_ready !== '0 ||
          env.vif.launch_ready !== '0 || env.vif.done_valid !== 1'b0)
        env.sb.fail($sformatf("a port is open in reset at cycle %0d: pready %b mem_rsp_ready %b icache_rsp_ready %b launch_ready %b done_valid %b",
                              ksc_clock::cycle, env.vif.pready, env.vif.mem_rsp_ready,
                              env.vif.icache_rsp_ready, env.vif.launch_ready, env.vif.done_valid));
    end
  endtask

  // Queue a memory and a fetch response due at once, so that both response ports are offered one
  // through the reset and in the cycles after it. Call it in reset, because a core out of reset would
  // take them at once.
  function void offer_stale_responses();
    ksc_mem_model::pending_t    mem_entry;
    ksc_icache_model::pending_t fetch_entry;
    mem_entry.rsp = '0;
    mem_entry.rsp.tag = $urandom_range(0, NumMemTags - 1);
    for (int w = 0; w < LineWords; w++) mem_entry.rsp.data[32 * w +: 32] = $urandom();
    mem_entry.due = ksc_clock::cycle;
    mem_entry.order = env.memory.accepted_order++;
    env.memory.pending.push_back(mem_entry);
    for (int sc = 0; sc < TbSubCores; sc++) begin
      fetch_entry.rsp = '0;
      fetch_entry.rsp.tag = $urandom_range(0, 63);
      fetch_entry.rsp.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      fetch_entry.due = ksc_clock::cycle;
      env.icache.pending[sc].push_back(fetch_entry);
    end
    $display("[test] %s: stale memory response on tag %0d and fetch response on tag %0d offered",
             name, mem_entry.rsp.tag, fetch_entry.rsp.tag);
  endfunction

  // Run one APB access that starts while the core is in reset and note its result
  task held_access(bit write, bit [11:0] addr, word_t data);
    held_done = 0;
    env.apb.access(write, addr, data, 4'hF, 3'b001, held_rdata, held_slverr);
    held_done = 1;
  endtask

  // Drop every warp, launch and expectation that a reset cuts
  function void abandon_traffic();
    ksc_launch_item item;
    while (env.launcher.todo.try_get(item) != 0) item = null;
    env.sb.abandon_all();
    rsb.lossy.delete();
    rsb.lossy_seq.delete();
    env.model_mem.copy_from(env.mem);
    for (int p = 0; p < NumParts; p++) env.sb.region_blocks[p] = 16;
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int s = 0; s < NumSlots; s++) env.sb.slot_owner[sc][s] = s / 8;
  endfunction

  // Check every port from the rise of rst_ni, which the caller has just made: closed up to the units'
  // release edge, the APB and memory response ports open in the first cycle after it, the I-cache
  // response port in the second, and a launch held valid for a partition taken in the first cycle in
  // which its ready bit is high, not before the init sweep has ended
  task probe_release(string what, int part, bit apb_held, output int launch_edge);
    int apb_edge = -1;
    int mem_edge = -1;
    int fetch_edge = -1;
    int fetch_edge_of[TbSubCores] = '{default: -1};
    int ready_edge = -1;
    launch_edge = -1;
    release_edge_count = 0;
    probes++;
    for (int edge_count = 1; edge_count <= 600 && launch_edge < 0; edge_count++) begin
      @(posedge env.vif.clk);

      // Check the cycles before the units' release
      if (edge_count <= ReleaseEdges &&
          (env.vif.pready !== 1'b0 || env.vif.mem_rsp_ready !== 1'b0 || env.vif.icache_rsp_ready !== '0 ||
           env.vif.launch_ready !== '0 || env.vif.done_valid !== 1'b0 || env.vif.icache_req_valid !== '0 ||
           env.vif.mem_req_valid !== 1'b0))
        env.sb.fail($sformatf("%s: a port is open at edge %0d after rst_ni rose: pready %b mem_rsp_ready %b icache_rsp_ready %b launch_ready %b done_valid %b",
                              what, edge_count, env.vif.pready, env.vif.mem_rsp_ready,
                              env.vif.icache_rsp_ready, env.vif.launch_ready, env.vif.done_valid));

      // Check the first and second cycles out of reset
      if (edge_count == ReleaseEdges + 1) begin
        if (env.vif.pready !== 1'b1 || env.vif.mem_rsp_ready !== 1'b1 || env.vif.icache_rsp_ready !== '0)
          env.sb.fail($sformatf("%s: first cycle out of reset shows pready %b mem_rsp_ready %b icache_rsp_ready %b, expected 1 1 0",
                                what, env.vif.pready, env.vif.mem_rsp_ready, env.vif.icache_rsp_ready));
        if (env.vif.mem_rsp_valid !== 1'b1)
          env.sb.fail($sformatf("%s: no memory response offered in the first cycle out of reset", what));
      end
      if (edge_count == ReleaseEdges + 2) begin
        if (env.vif.icache_rsp_ready !== '1)
          env.sb.fail($sformatf("%s: icache_rsp_ready_o %b in the second cycle out of reset", what,
                                env.vif.icache_rsp_ready));
        if (env.vif.icache_rsp_valid !== '1)
          env.sb.fail($sformatf("%s: no fetch response offered on every port in the second cycle out of reset",
                                what));
      end

      // Note the first transfer of every port
      if (apb_edge < 0 && env.vif.psel && env.vif.penable && env.vif.pready) apb_edge = edge_count;
      if (mem_edge < 0 && env.vif.mem_rsp_valid && env.vif.mem_rsp_ready) mem_edge = edge_count;
      for (int sc = 0; sc < TbSubCores; sc++)
        if (fetch_edge_of[sc] < 0 && env.vif.icache_rsp_valid[sc] && env.vif.icache_rsp_ready[sc])
          fetch_edge_of[sc] = edge_count;
      if (ready_edge < 0 && env.vif.launch_ready[part]) ready_edge = edge_count;
      if (env.vif.launch_valid && env.vif.launch.part == part && env.vif.launch_ready[part])
        launch_edge = edge_count;
      if (env.vif.done_valid === 1'b1)
        env.sb.fail($sformatf("%s: completion of launch %0d offered at edge %0d, before any launch after the reset",
                              what, env.vif.done.launch_id, edge_count));
    end

    // Take the edge of the port that missed the second cycle, if any
    fetch_edge = fetch_edge_of[0];
    foreach (fetch_edge_of[sc]) if (fetch_edge_of[sc] != ReleaseEdges + 2) fetch_edge = fetch_edge_of[sc];
    $display("[test] %s: %s, first transfers after rst_ni rose: APB edge %0d, memory response edge %0d, fetch response edge %0d, launch_ready_o[%0d] edge %0d, launch edge %0d",
             name, what, apb_edge, mem_edge, fetch_edge, part, ready_edge, launch_edge);
    if (apb_held && apb_edge != ReleaseEdges + 1)
      env.sb.fail($sformatf("%s: the APB access held from reset completed at edge %0d, expected %0d", what,
                            apb_edge, ReleaseEdges + 1));
    if (mem_edge != ReleaseEdges + 1)
      env.sb.fail($sformatf("%s: memory response taken at edge %0d, expected %0d", what, mem_edge,
                            ReleaseEdges + 1));
    if (fetch_edge != ReleaseEdges + 2)
      env.sb.fail($sformatf("%s: fetch response taken at edge %0d, expected %0d", what, fetch_edge,
                            ReleaseEdges + 2));
    if (ready_edge < ReleaseEdges + InitCycles)
      env.sb.fail($sformatf("%s: launch_ready_o[%0d] high at edge %0d, before the %0d-cycle init sweep", what,
                            part, ready_edge, InitCycles));
    if (launch_edge < 0 || launch_edge != ready_edge)
      env.sb.fail($sformatf("%s: the held launch was taken at edge %0d, launch_ready_o[%0d] first high at edge %0d",
                            what, launch_edge, part, ready_edge));
  endtask

  // Give the reset value of a register, or 0 for a write-only one
  function word_t reset_value(bit [11:0] addr);
    int part = (int'(addr) - int'(PartBase)) / int'(PartStride);
    bit [11:0] offset = addr >= PartBase ? (addr - PartBase) % PartStride : addr;
    if (addr < PartBase)
      case (addr)
        RegId: return IdValue;
        RegScrubInterval: return 256;
        RegSlotOwner0, RegSlotOwner2: return 32'h5555_0000;
        RegSlotOwner1, RegSlotOwner3: return 32'hFFFF_AAAA;
        default: return 0;
      endcase
    case (offset)
      PartBudget: return 256;
      PartCuMin: return 2;
      PartTagQuota: return 16;
      PartRegion: return word_t'(16 * part) | (word_t'(16 * part + 16) << 16);
      default: return 0;
    endcase
  endfunction

  // Give whether an address is in the register map
  function bit mapped(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (word < GlobalEnd) return 1;
    if (word < PartBase || word >= PartBase + NumParts * PartStride) return 0;
    return (word - PartBase) % PartStride < 12'h38;
  endfunction

  // Read every register but WINDOW, STATUS and those given, and compare with its reset value
  task check_reset_values(string what, bit [11:0] skip[$] = {});
    int errors_before = env.apb.errors;
    skip.push_back(RegWindow);
    skip.push_back(RegStatus);
    for (bit [11:0] addr = 0; addr < GlobalEnd; addr += 4)
      if (!(addr inside {skip})) env.apb.check(addr, reset_value(addr));
    for (int p = 0; p < NumParts; p++)
      for (bit [11:0] offset = 0; offset < 12'h38; offset += 4)
        if (!(part_reg(p, offset) inside {skip}))
          env.apb.check(part_reg(p, offset), reset_value(part_reg(p, offset)));
    $display("[test] %s: %s, %0d registers differ from their reset values", name, what,
             env.apb.errors - errors_before);
  endtask
endclass

// Each reset alone, in mid-traffic, with an access on every input port in the first cycle that the
// interface allows after it
class ksc_release_reset_test extends ksc_release_test;
  function new(ksc_env env);
    super.new("release_reset", env);
    env.memory.latency_max = 200;
    env.icache.latency_max = 40;
  endfunction

  // Write values other than the reset values into every writable register
  task write_non_reset();
    bit [1:0] owner[NumSlots];
    for (int s = 0; s < NumSlots; s++) owner[s] = s / 8;
    owner[16] = 2'd3;
    env.set_slot_owners(owner);
    env.apb.write(RegScrubInterval, 32'h0000_0040);
    for (int p = 1; p < NumParts; p++) begin
      env.set_region(p, 16 * p, 16 * p + 12);
      env.apb.write(part_reg(p, PartCuMin), 1);
      env.apb.write(part_reg(p, PartTagQuota), 12);
    end
    for (int p = 0; p < NumParts; p++) begin
      env.apb.write(part_reg(p, PartCtrl), 32'h0000_0012);
      env.apb.write(part_reg(p, PartBudget), 200);
      env.apb.write(part_reg(p, PartWdStarve), 32'h0000_FFFF);
      env.apb.write(part_reg(p, PartWdProgress), 32'h0000_FFFF);
    end
  endtask

  // Start memory traffic on every partition, then hold completions back so one waits at the reset
  task load_traffic();
    for (int p = 0; p < NumParts; p++) begin
      launch_shape(p, SHAPE_NOISE, 16, 200, 3, 1);
      launch_shape(p, SHAPE_ALU, 16, 30, 1, 1);
    end
    while (env.sb.started() < 6) wait_cycles(4);
    wait_cycles($urandom_range(100, 300));
    env.monitor.done_stall_percent = 100;
    for (int n = 0; n < 4000 && !env.vif.done_valid; n++) wait_cycles(1);

    // Stall both request ports, so the reset also meets requests presented and not taken
    env.memory.hold_cycles = 40;
    env.icache.hold_cycles = 40;
    wait_cycles($urandom_range(8, 20));
    $display("[test] %s: reset at cycle %0d with %0d memory and %0d fetch responses outstanding, done_valid_o %b, requests presented %b %b",
             name, ksc_clock::cycle, env.memory.pending.size(), env.icache.pending_count(),
             env.vif.done_valid, env.vif.mem_req_valid, env.vif.icache_req_valid);
    if (!env.vif.done_valid) env.sb.fail("no completion was offered when the reset came");
    if (env.memory.pending.size() == 0) env.sb.fail("no memory response was outstanding when the reset came");
    if (!env.vif.mem_req_valid) env.sb.fail("no memory request was presented when the reset came");
  endtask

  // Set up the release: completions taken at once, a launch of partition 0 held valid and the APB
  // accesses that follow the held one back to back
  task after_release(string what, bit [11:0] held_addr, word_t held_expect, bit held_write,
                     bit [11:0] next_addr, word_t next_expect);
    ksc_launch_item item;
    int launch_edge;
    env.monitor.done_stall_percent = 0;
    env.launcher.gap_max = 0;
    launch_kernel(build($sformatf("after_%s", what), SHAPE_ALU, 16, 60, 1), 0, 16, 0, item);
    fork
      begin
        word_t data;
        wait (held_done);
        if (held_slverr) env.sb.fail($sformatf("%s: the APB access held from reset was refused", what));
        if (!held_write && held_rdata != held_expect)
          env.sb.fail($sformatf("%s: read %03h held from reset returned %08h, expected %08h", what,
                                held_addr, held_rdata, held_expect));
        env.apb.read(next_addr, data);
        if (data != next_expect)
          env.sb.fail($sformatf("%s: read %03h right after the held access returned %08h, expected %08h",
                                what, next_addr, data, next_expect));
        env.apb.write(part_reg(0, PartCmd), CmdEnable);
        env.apb.read(RegStatus, data);
        if (data[0])
          env.sb.fail($sformatf("%s: STATUS.init_done set in the first cycles out of reset", what));
        env.apb.check(part_reg(0, PartState), PART_RUNNING);

        // Check STATUS.init_done rises at the end of the 128-cycle sweep
        do env.apb.read(RegStatus, data); while (!data[0] && release_edge_count < 600);
        $display("[test] %s: %s, STATUS.init_done first read set at edge %0d after rst_ni rose", name,
                 what, release_edge_count);
        if (release_edge_count < ReleaseEdges + InitCycles ||
            release_edge_count > ReleaseEdges + InitCycles + 3)
          env.sb.fail($sformatf("%s: STATUS.init_done first read set at edge %0d, expected %0d to %0d", what,
                                release_edge_count, ReleaseEdges + InitCycles,
                                ReleaseEdges + InitCycles + 3));
      end
    join_none
    probe_release(what, 0, 1, launch_edge);
    env.launcher.gap_max = 4;
    env.monitor.done_stall_percent = 10;
  endtask

  // Assert reset between edges, and check it closes the ports at once
  task assert_reset();
    @(posedge env.vif.clk);
    #3 env.vif.rst_n = 0;
    #1 abandon_traffic();
    if (env.vif.pready !== 1'b0 || env.vif.mem_rsp_ready !== 1'b0 || env.vif.icache_rsp_ready !== '0)
      env.sb.fail($sformatf("1 ns after rst_ni fell: pready %b mem_rsp_ready %b icache_rsp_ready %b",
                            env.vif.pready, env.vif.mem_rsp_ready, env.vif.icache_rsp_ready));
  endtask

  virtual task run();
    word_t data;
    env.start();
    fork
      watch_faults();
      watch_reset();
      count_release_edges();
    join_none

    // Release the first reset at an edge, with a WINDOW read held from reset
    $display("[test] %s: first reset", name);
    wait_cycles(2);
    offer_stale_responses();
    fork
      held_access(0, RegWindow, 0);
    join_none
    wait_cycles(8);
    env.vif.rst_n <= 1;
    after_release("first reset", RegWindow, 0, 0, RegWindow, 2);
    env.wait_init();
    env.wait_done();

    // Cut traffic with an asynchronous reset of five cycles released between edges, with a CTRL write
    // held from reset
    write_non_reset();
    for (int p = 1; p < NumParts; p++) env.enable(p);
    load_traffic();
    assert_reset();
    offer_stale_responses();
    fork
      held_access(1, part_reg(0, PartCtrl), 32'h0000_0101);
    join_none
    wait_cycles(5);
    #3 env.vif.rst_n = 1;
    after_release("reset of five cycles", part_reg(0, PartCtrl), 0, 1, part_reg(0, PartCtrl), 32'h0000_0101);
    check_reset_values("after the reset of five cycles",
                       '{part_reg(0, PartCtrl), part_reg(0, PartState), part_reg(0, PartTags)});
    env.wait_init();
    env.wait_done();

    // Cut traffic again with a reset that covers one edge and falls in the access phase of an ID read
    write_non_reset();
    for (int p = 1; p < NumParts; p++) env.enable(p);
    load_traffic();
    @(posedge env.vif.clk);
    fork
      held_access(0, RegId, 0);
    join_none
    assert_reset();
    offer_stale_responses();
    @(posedge env.vif.clk);
    #3 env.vif.rst_n = 1;
    after_release("reset of one edge", RegId, IdValue, 0, RegStatus, StatusDone & ~32'h1);
    check_reset_values("after the reset of one edge", '{part_reg(0, PartState), part_reg(0, PartTags)});
    env.wait_init();

    // Run traffic on every partition to the end
    for (int p = 1; p < NumParts; p++) env.enable(p);
    for (int p = 0; p < NumParts; p++) launch_shape(p, SHAPE_NOISE, 16, 120, 2);
    env.wait_done();
    env.wait_ports_idle();
    env.final_checks();
    $display("[test] %s: %0d releases probed", name, probes);
    if (probes != 3) env.sb.fail($sformatf("%0d releases probed, expected 3", probes));
  endtask
endclass

// A kill as a partial reset: ports and commands while KILLING, and an access on every port in the first
// cycle in which the partition is DISABLED again
class ksc_release_kill_test extends ksc_release_test;
  localparam int Victim = 1;
  localparam int Rounds = 2;

  int unsigned rounds_done;

  function new(ksc_env env);
    super.new("release_kill", env);
  endfunction

  virtual task configure();
    for (int p = 0; p < NumParts; p++) env.enable(p);
    for (int p = 0; p < NumParts; p++) if (p != Victim) watch_part[p] = 1;
  endtask

  // Check a write is refused and leaves the register as it was
  task refused_write(bit [11:0] addr, word_t data, string what);
    word_t old_value;
    env.apb.read(addr, old_value);
    env.apb.write(addr, data, 1);
    env.apb.check(addr, old_value);
    $display("[test] %s: %s refused", name, what);
  endtask

  // Check every command and set-up write that the state table refuses outside DISABLED
  task refusals(part_state_e state);
    string in_state = state.name();
    refused_write(part_reg(Victim, PartCmd), CmdDrain, {"drain in ", in_state});
    refused_write(part_reg(Victim, PartCmd), CmdEnable, {"enable in ", in_state});
    if (state == PART_KILLING) refused_write(part_reg(Victim, PartCmd), CmdKill, {"kill in ", in_state});
    refused_write(part_reg(Victim, PartRegion), 32'h0018_0010, {"REGION in ", in_state});
    refused_write(part_reg(Victim, PartCuMin), 1, {"CU_MIN in ", in_state});
    refused_write(part_reg(Victim, PartTagQuota), 8, {"TAG_QUOTA in ", in_state});
    refused_write(RegSlotOwner0, 32'h5554_0000, {"a slot owner change in ", in_state});
    if (TbSubCores > 1)
      refused_write(RegSlotOwner2, 32'h5554_0000, {"a slot owner change of sub-core 1 in ", in_state});
    expect_state(Victim, state, "after the refused writes");
  endtask

  task kill_round(int round);
    ksc_launch_item item;
    ksc_launch_item held;
    ksc_launch_item first;
    int ids[$];
    bit done_before[int];
    word_t data;
    bit refused;
    longint kill_edge;
    longint enable_cycle;
    longint ready_cycle = -1;
    longint taken_cycle = -1;
    int first_cycle_launch = -1;
    int earlier = rsb.started_in(Victim);
    int waited = 0;
    int killed_count = 0;
    bit closed = 1;

    // Fill the victim with warps that load, beside traffic on the other partitions
    stop_feed = 0;
    for (int p = 0; p < NumParts; p++)
      if (p != Victim) begin
        automatic int part = p;
        fork
          keep_fed(part, SHAPE_NOISE, 16, 100, 2);
        join_none
      end
    env.memory.latency_min = 100;
    env.memory.latency_max = 400;
    for (int n = 0; n < 6; n++) begin
      launch_kernel(build($sformatf("victim_r%0d_%0d", round, n), SHAPE_LOSSY, 16, 400, 0), Victim, 16, 1,
                    item);
      ids.push_back(item.launch.launch_id);
    end
    while (rsb.started_in(Victim) < earlier + 4) wait_cycles(4);
    do begin
      env.apb.read(part_reg(Victim, PartTags), data);
      waited++;
    end while (data[6:0] == 0 && waited < 1000);
    if (data[6:0] == 0) env.sb.fail($sformatf("round %0d: the victim never held a memory tag", round));
    stop_feed = 1;
    while (env.launcher.todo.num() > 0 || env.launcher.busy) wait_cycles(1);
    foreach (ids[i]) done_before[ids[i]] = rsb.records[ids[i]].done;

    // Make a launch of a victim's CTA for the first cycle of the kill, so a drain cannot reject it
    first = env.make_launch(build($sformatf("first_cycle_r%0d", round), SHAPE_ALU, 16, 40, 0), Victim, 16);
    first.launch.cta = rsb.records[ids[0]].item.launch.cta;
    rsb.lossy[first.launch.launch_id] = 1;
    rsb.launched_by_part[Victim]++;
    env.launcher.gap_max = 0;

    // Hold completions back, so the victim stays resident while its ports and commands are probed
    env.monitor.hold_cycles = 600;
    if (round == 1) begin
      env.apb.write(part_reg(Victim, PartCmd), CmdDrain);
      wait_cycles(2);
      if (env.vif.launch_ready[Victim] !== 1'b1)
        env.sb.fail("launch_ready_o low while DRAINING with warps resident and room in the queue");
      refusals(PART_DRAINING);
    end
    env.apb.access(1, part_reg(Victim, PartCmd), CmdKill, 4'hF, 3'b001, data, refused);
    if (refused) env.sb.fail($sformatf("round %0d: kill refused", round));
    kill_edge = ksc_clock::cycle;
    env.launch(first);
    $display("[test] %s: round %0d, kill at cycle %0d with %0d memory responses outstanding", name,
             round, kill_edge, env.memory.pending.size());

    // Check the state shows in the next cycle, and that the launch port is closed from the cycle after
    fork
      begin
        @(posedge env.vif.clk);
        if (env.vif.fault_status[Victim].state !== PART_KILLING)
          env.sb.fail($sformatf("round %0d: fault_status_o shows %s in the cycle after the kill", round,
                                env.vif.fault_status[Victim].state.name()));
        if (env.vif.launch_valid && env.vif.launch.part == Victim && env.vif.launch_ready[Victim])
          first_cycle_launch = env.vif.launch.launch_id;
        while (closed) begin
          @(posedge env.vif.clk);
          if (closed && env.vif.launch_ready[Victim] !== 1'b0)
            env.sb.fail($sformatf("round %0d: launch_ready_o[%0d] high at cycle %0d, after the first cycle of the kill",
                                  round, Victim, ksc_clock::cycle));
          if (closed && env.vif.done_valid && env.vif.done.part == Victim &&
              env.vif.fault_status[Victim].state == PART_DISABLED)
            env.sb.fail($sformatf("round %0d: completion of launch %0d offered while the victim is DISABLED",
                                  round, env.vif.done.launch_id));
        end
      end
    join_none
    refusals(PART_KILLING);
    expect_state(Victim, PART_KILLING, "with its completions held");

    // Offer a launch of the victim, which must wait until it runs again, then let completions go
    launch_kernel(build($sformatf("held_r%0d", round), SHAPE_ALU, 16, 80, 1), Victim, 16, 0, held);
    wait_cycles(20);
    env.monitor.hold_cycles = 0;

    // Enable with a setup phase in the first cycle that shows DISABLED
    waited = 0;
    do begin
      @(negedge env.vif.clk);
      waited++;
    end while (env.vif.fault_status[Victim].state !== PART_DISABLED && waited < 6000);
    if (waited >= 6000) begin
      env.sb.fail($sformatf("round %0d: the kill did not end", round));
      return;
    end
    if (env.vif.launch_ready[Victim] !== 1'b0)
      env.sb.fail($sformatf("round %0d: launch_ready_o[%0d] high in the first DISABLED cycle", round,
                            Victim));
    if (!env.vif.launch_valid || env.vif.launch.launch_id != held.launch.launch_id)
      env.sb.fail($sformatf("round %0d: the held launch is not offered when the kill ends", round));
    $display("[test] %s: round %0d, DISABLED at cycle %0d, %0d cycles after the kill", name, round,
             ksc_clock::cycle + 1, ksc_clock::cycle + 1 - kill_edge);
    env.apb.access(1, part_reg(Victim, PartCmd), CmdEnable, 4'hF, 3'b001, data, refused);
    enable_cycle = ksc_clock::cycle;
    closed = 0;
    if (refused) env.sb.fail($sformatf("round %0d: enable refused in the first DISABLED cycle", round));
    env.apb.check(part_reg(Victim, PartState), PART_RUNNING);
    env.apb.check(part_reg(Victim, PartTags), 0);

    // Check the held launch is taken in the first ready cycle, after the region clear
    while (taken_cycle < 0 && ksc_clock::cycle - enable_cycle < 1000) begin
      @(posedge env.vif.clk);
      if (ready_cycle < 0 && env.vif.launch_ready[Victim]) ready_cycle = ksc_clock::cycle;
      if (env.vif.launch_valid && env.vif.launch.launch_id == held.launch.launch_id &&
          env.vif.launch_ready[Victim])
        taken_cycle = ksc_clock::cycle;
    end
    $display("[test] %s: round %0d, launch_ready_o[%0d] rose %0d cycles after the enable, held launch taken %0d cycles after it",
             name, round, Victim, ready_cycle - enable_cycle, taken_cycle - enable_cycle);
    if (ready_cycle < 0 || taken_cycle != ready_cycle)
      env.sb.fail($sformatf("round %0d: held launch taken at cycle %0d, ready first at cycle %0d", round,
                            taken_cycle, ready_cycle));
    if (ready_cycle >= 0 && ready_cycle - enable_cycle < 2 * ClearRows - 2)
      env.sb.fail($sformatf("round %0d: launch_ready_o rose %0d cycles after the enable, before the region clear of %0d rows",
                            round, ready_cycle - enable_cycle, ClearRows));
    env.launcher.gap_max = 4;

    // Check the warps of the victim ended KILLED, or OK once the model finished them, and a launch of
    // the kill's first cycle KILLED
    while (!rsb.records[held.launch.launch_id].done) wait_cycles(4);
    foreach (ids[i]) begin
      int id = ids[i];
      if (!rsb.records[id].done)
        env.sb.fail($sformatf("round %0d: launch %0d never completed", round, id));
      else if (!done_before[id] && !(rsb.final_status[id] inside {DONE_KILLED, DONE_OK}))
        env.sb.fail($sformatf("round %0d: launch %0d completed %s, expected DONE_KILLED", round, id,
                              rsb.final_status[id].name()));
      else if (rsb.final_status[id] == DONE_KILLED) killed_count++;
    end
    $display("[test] %s: round %0d, %0d of %0d victim warps completed KILLED", name, round,
             killed_count, ids.size());
    if (killed_count == 0) env.sb.fail($sformatf("round %0d: no victim warp was killed", round));
    if (first_cycle_launch != first.launch.launch_id) begin
      env.sb.fail($sformatf("round %0d: launch %0d offered in the first cycle of the kill was not taken then",
                            round, first.launch.launch_id));
    end else begin
      $display("[test] %s: round %0d, launch %0d taken in the first cycle of the kill completed %s", name,
               round, first_cycle_launch, rsb.final_status[first_cycle_launch].name());
      if (rsb.final_status[first_cycle_launch] != DONE_KILLED)
        env.sb.fail($sformatf("round %0d: launch %0d of the kill's first cycle completed %s", round,
                              first_cycle_launch, rsb.final_status[first_cycle_launch].name()));
    end
    rounds_done++;
  endtask

  virtual task stimulus();
    for (int round = 0; round < Rounds; round++) kill_round(round);
    if (rounds_done != Rounds) env.sb.fail($sformatf("%0d of %0d kill rounds ran", rounds_done, Rounds));
  endtask
endclass

// Register map against the tables of the interface: every address, reset values, reserved bits,
// privilege, strobes, write-one-to-clear flags, refusals and reads at once after writes
class ksc_release_apb_test extends ksc_release_test;
  localparam int Victim = 0;

  int unsigned writes_checked;

  function new(ksc_env env);
    super.new("release_apb", env);
  endfunction

  // Give the fields of a writable register, or 0 for any other
  function word_t field_mask(bit [11:0] addr);
    bit [11:0] offset = (addr - PartBase) % PartStride;
    if (addr < PartBase)
      case (addr)
        RegScrubInterval: return 32'h0000_FFFF;
        RegSlotOwner0, RegSlotOwner1: return 32'hFFFF_FFFF;
        RegSlotOwner2, RegSlotOwner3: return TbSubCores > 1 ? 32'hFFFF_FFFF : 0;
        default: return 0;
      endcase
    case (offset)
      PartCtrl: return 32'h0000_0113;
      PartBudget: return 32'h0000_07FF;
      PartCuMin: return 32'h0000_000F;
      PartTagQuota: return 32'h0000_007F;
      PartRegion: return 32'h007F_007F;
      PartWdStarve, PartWdProgress: return 32'h0000_FFFF;
      default: return 0;
    endcase
  endfunction

  // Write, read back at once, and check only the listed fields took the value
  task write_read(bit [11:0] addr, word_t data, bit [3:0] strb = 4'hF, bit [2:0] prot = 3'b001);
    word_t old_value;
    word_t merged;
    env.apb.read(addr, old_value);
    env.apb.write(addr, data, 0, strb, prot);
    for (int b = 0; b < 4; b++) merged[8 * b +: 8] = strb[b] ? data[8 * b +: 8] : old_value[8 * b +: 8];
    env.apb.check(addr, merged & field_mask(addr));
    writes_checked++;
  endtask

  // Check a write is refused and changes nothing
  task refused_write(bit [11:0] addr, word_t data, bit [3:0] strb = 4'hF, bit [2:0] prot = 3'b001);
    word_t old_value;
    env.apb.read(addr, old_value);
    env.apb.write(addr, data, 1, strb, prot);
    env.apb.check(addr, old_value);
    writes_checked++;
  endtask

  // Read every writable register, so a sweep can be checked to have changed none
  task snapshot(output word_t values[bit [11:0]]);
    values.delete();
    for (bit [11:0] addr = 0; addr < PartBase + NumParts * PartStride; addr += 4)
      if (mapped(addr) && field_mask(addr) != 0) env.apb.read(addr, values[addr]);
  endtask

  // Wait for a flag of UNOWNED or FAULT to show, and give the cycles from the write's access phase
  task wait_flag(bit [11:0] addr, word_t flag, longint access, string what);
    word_t data;
    do env.apb.read(addr, data); while ((data & flag) == 0 && ksc_clock::cycle - access < 40);
    $display("[test] %s: %s seen %0d cycles after the access phase of its write", name, what,
             ksc_clock::cycle - access);
    if ((data & flag) == 0)
      env.sb.fail($sformatf("%s not set in 40 cycles: %03h reads %08h", what, addr, data));
    else if (ksc_clock::cycle - access > FaultLimit + 2)
      env.sb.fail($sformatf("%s seen %0d cycles after the write, limit %0d", what, ksc_clock::cycle - access,
                            FaultLimit));
  endtask

  task check_quiet(string what);
    for (int p = 0; p < NumParts; p++) env.apb.check(part_reg(p, PartFault), 0);
    env.apb.check(RegUnowned, 0);
    if (env.vif.irq !== '0) env.sb.fail($sformatf("%s: irq_o %b", what, env.vif.irq));
  endtask

  task sweep_addresses();
    word_t old_values[bit [11:0]];
    word_t after[bit [11:0]];
    word_t data;
    int unmapped_count = 0;
    $display("[test] %s: every word address, and the low address bits", name);
    snapshot(old_values);
    for (int word = 0; word < 1024; word++) begin
      bit [11:0] addr = 12'(4 * word);
      if (mapped(addr)) begin
        env.apb.read(addr, data);
      end else begin
        unmapped_count++;
        env.apb.read(addr, data, 1);
        env.apb.write(addr, 32'hFFFF_FFFF, 1);
        env.apb.write(addr | 12'h3, 32'h0000_0000, 1);
      end
    end
    snapshot(after);
    foreach (old_values[addr])
      if (after[addr] != old_values[addr])
        env.sb.fail($sformatf("register %03h changed from %08h to %08h in the sweep of unmapped addresses",
                              addr, old_values[addr], after[addr]));
    $display("[test] %s: %0d unmapped word addresses refused", name, unmapped_count);
    if (unmapped_count != 1024 - GlobalEnd / 4 - NumParts * 14)
      env.sb.fail($sformatf("%0d unmapped addresses counted", unmapped_count));

    // Check paddr[1:0] is ignored
    for (int low = 1; low < 4; low++) env.apb.check(RegId | 12'(low), IdValue);
    env.apb.write(RegScrubInterval | 12'h2, 32'h0000_0020);
    env.apb.check(RegScrubInterval, 32'h0000_0020);
    env.apb.check(part_reg(2, PartBudget) | 12'h1, 256);
    env.apb.write(RegScrubInterval, 0);
  endtask

  task fields_and_privilege();
    word_t data;
    bit    slverr;
    bit [11:0] read_only[$];
    $display("[test] %s: reserved bits, privilege, read-only and write-only registers", name);

    // Check writes of all ones land in the listed fields only
    write_read(RegScrubInterval, 32'hFFFF_FFFF);
    write_read(RegScrubInterval, 32'h0000_0000);
    for (int p = 0; p < NumParts; p++) begin
      write_read(part_reg(p, PartCtrl), 32'hFFFF_FFFF);
      write_read(part_reg(p, PartCtrl), 32'h0000_0000);
      write_read(part_reg(p, PartWdStarve), 32'hFFFF_FFFF);
      write_read(part_reg(p, PartWdStarve), 32'h0000_0000);
      write_read(part_reg(p, PartWdProgress), 32'hFFFF_FFFF);
      write_read(part_reg(p, PartWdProgress), 32'h0000_0000);
      write_read(part_reg(p, PartBudget), 32'hFFFF_F800 | 32'd200);
      write_read(part_reg(p, PartCuMin), 32'hFFFF_FFF0 | 32'd1);
      write_read(part_reg(p, PartTagQuota), 32'hFFFF_FF80 | 32'd12);
      write_read(part_reg(p, PartRegion), 32'hFF80_FF80 | word_t'(16 * p) | (word_t'(16 * p + 14) << 16));
    end
    for (int p = 0; p < NumParts; p++) begin
      write_read(part_reg(p, PartBudget), 256);
      write_read(part_reg(p, PartCuMin), 2);
      write_read(part_reg(p, PartTagQuota), 16);
      write_read(part_reg(p, PartRegion), word_t'(16 * p) | (word_t'(16 * p + 16) << 16));
    end

    // Check an unprivileged write is refused whatever the other pprot bits, and a read is not
    for (int p = 0; p < NumParts; p++) begin
      refused_write(part_reg(p, PartCtrl), 32'h0000_0001, 4'hF, 3'b000);
      refused_write(part_reg(p, PartBudget), 32'd100, 4'hF, 3'b110);
      refused_write(part_reg(p, PartRegion), 32'h0000_0000, 4'hF, 3'b010);
      refused_write(part_reg(p, PartWdStarve), 32'd5, 4'hF, 3'b100);
      refused_write(part_reg(p, PartCmd), CmdEnable, 4'hF, 3'b000);
      env.apb.check(part_reg(p, PartState), PART_DISABLED);
    end
    refused_write(RegScrubInterval, 32'd9, 4'hF, 3'b110);
    refused_write(RegSlotOwner1, 32'hFFFF_AAAB, 4'hF, 3'b000);
    if (TbSubCores > 1) refused_write(RegSlotOwner3, 32'hFFFF_AAAB, 4'hF, 3'b000);
    refused_write(RegUnowned, 32'h3, 4'hF, 3'b000);
    write_read(part_reg(3, PartCtrl), 32'h0000_0002, 4'hF, 3'b111);
    write_read(part_reg(3, PartCtrl), 32'h0000_0000, 4'hF, 3'b101);
    env.apb.access(0, RegId, '0, '0, 3'b000, data, slverr);
    if (slverr || data != IdValue)
      env.sb.fail($sformatf("unprivileged read of ID: pslverr %b data %08h", slverr, data));
    env.apb.access(0, part_reg(2, PartBudget), '0, '0, 3'b110, data, slverr);
    if (slverr || data != 256)
      env.sb.fail($sformatf("unprivileged read of BUDGET: pslverr %b data %08h", slverr, data));

    // Check every read-only register refuses a write, and every write-only one reads 0
    read_only = '{RegId, RegStatus};
    for (int p = 0; p < NumParts; p++) begin
      read_only.push_back(part_reg(p, PartState));
      read_only.push_back(part_reg(p, PartIssued));
      read_only.push_back(part_reg(p, PartReclaimed));
      read_only.push_back(part_reg(p, PartTags));
    end
    foreach (read_only[i]) refused_write(read_only[i], 32'hFFFF_FFFF);
    env.apb.write(RegWindow, 32'h0000_0000, 1);
    env.apb.check(RegId, IdValue);
    for (int p = 0; p < NumParts; p++) env.apb.check(part_reg(p, PartCmd), 0);
    env.apb.check(RegInjectRf, 0);
    env.apb.check(RegInjectMask, 0);

    // Check two reads of WINDOW back to back are two cycles apart
    env.apb.read(RegWindow, data);
    env.apb.check(RegWindow, (data + 2) % 1024);
  endtask

  task strobes_and_refusals();
    word_t data;
    $display("[test] %s: strobes and refusal rules", name);

    // Check bytes merge, and that refusals judge the merged value
    write_read(RegScrubInterval, 32'h0000_1234, 4'b0010);
    write_read(RegScrubInterval, 32'h0000_0056, 4'b0001);
    write_read(RegScrubInterval, 32'hFFFF_FFFF, 4'b0000);
    write_read(part_reg(1, PartCtrl), 32'h0000_0100, 4'b0010);
    write_read(part_reg(1, PartCtrl), 32'h0000_0003, 4'b1110);
    write_read(part_reg(1, PartCtrl), 32'h0000_0000);
    refused_write(part_reg(Victim, PartBudget), 32'h0000_0400, 4'b0010);
    write_read(part_reg(Victim, PartBudget), 32'h0000_0000, 4'b0010);
    write_read(part_reg(Victim, PartBudget), 32'h0000_0100, 4'b0010);
    refused_write(part_reg(Victim, PartRegion), 32'h0000_0020, 4'b0001);
    refused_write(part_reg(Victim, PartRegion), 32'h0030_0000, 4'b0100);
    write_read(part_reg(Victim, PartRegion), 32'h0008_0000, 4'b0100);
    write_read(part_reg(Victim, PartRegion), 32'h0010_0000, 4'b0100);
    write_read(RegSlotOwner1, 32'hFFFF_AAAB, 4'b0001);
    write_read(RegSlotOwner1, 32'hFFFF_AAAA, 4'b0001);
    if (TbSubCores > 1) begin
      write_read(RegSlotOwner3, 32'hFFFF_AAAB, 4'b0001);
      write_read(RegSlotOwner3, 32'hFFFF_AAAA, 4'b0001);
      write_read(RegSlotOwner2, 32'hFFFF_0000, 4'b1000);
      write_read(RegSlotOwner2, 32'h5555_0000);
      env.apb.check(RegSlotOwner0, 32'h5555_0000);
    end
    write_read(RegScrubInterval, 32'h0000_0000);

    // Check the sums at and just past their limits
    write_read(part_reg(1, PartBudget), 0);
    write_read(part_reg(Victim, PartBudget), 512);
    refused_write(part_reg(Victim, PartBudget), 513);
    write_read(part_reg(Victim, PartBudget), 256);
    write_read(part_reg(1, PartBudget), 256);
    write_read(part_reg(Victim, PartCuMin), 2);
    refused_write(part_reg(1, PartCuMin), 3);
    write_read(part_reg(Victim, PartTagQuota), 0);
    write_read(part_reg(1, PartTagQuota), 32);
    refused_write(part_reg(2, PartTagQuota), 17);
    write_read(part_reg(1, PartTagQuota), 16);
    write_read(part_reg(Victim, PartTagQuota), 16);
    refused_write(part_reg(3, PartRegion), 32'h007F_0030);
    write_read(part_reg(3, PartRegion), 32'h0040_0040);
    write_read(part_reg(3, PartRegion), 32'h0040_0030);

    // Check an empty region overlaps nothing
    write_read(part_reg(1, PartRegion), 32'h0028_0028);

    // Check the command rules in DISABLED, where unstrobed command bytes count as zero
    refused_write(part_reg(Victim, PartCmd), 32'h5);
    refused_write(part_reg(Victim, PartCmd), 32'h6);
    refused_write(part_reg(Victim, PartCmd), 32'h7);
    refused_write(part_reg(Victim, PartCmd), 32'h3, 4'b0001);
    env.apb.write(part_reg(Victim, PartCmd), 32'hFFFF_FFF8);
    env.apb.write(part_reg(Victim, PartCmd), CmdEnable, 0, 4'b1110);
    env.apb.check(part_reg(Victim, PartState), PART_DISABLED);
    env.apb.write(part_reg(Victim, PartCmd), 32'hFFFF_FFF9);
    env.apb.check(part_reg(Victim, PartState), PART_RUNNING);

    // Check a slot owner change is refused when the new owner runs, in either sub-core
    refused_write(RegSlotOwner1, 32'hFFFF_AAA8);
    if (TbSubCores > 1) refused_write(RegSlotOwner3, 32'hFFFF_AAA8);
  endtask

  task flags_and_counters();
    word_t data;
    int waited;
    longint access;
    ksc_launch_item item;
    $display("[test] %s: write-one-to-clear flags and the correction counter", name);
    while (!env.vif.launch_ready[Victim]) wait_cycles(1);
    check_quiet("before the injections");

    // Check a mask injection into a slot never launched is reported nowhere. With one sub-core a
    // write that names sub-core 1 is refused.
    if (TbSubCores == 1) begin
      env.apb.write(RegInjectMask, 32'hFFFF_FC00 | 32'd20, 1);
      env.apb.write(RegInjectMask, 32'hFFFF_F800 | 32'd20);
    end else begin
      env.apb.write(RegInjectMask, 32'hFFFF_FC00 | 32'd20);
      env.apb.write(RegInjectMask, 32'hFFFF_F800 | 32'd21);
    end
    wait_cycles(30);
    check_quiet("after a mask injection into slot 20");

    // Check UNOWNED[0] from a response on a tag that is not outstanding, and its clear
    begin
      ksc_mem_model::pending_t entry;
      entry.rsp = '0;
      entry.rsp.tag = 7;
      entry.due = ksc_clock::cycle;
      entry.order = env.memory.accepted_order++;
      env.memory.pending.push_back(entry);
    end
    access = ksc_clock::cycle;
    wait_flag(RegUnowned, 32'h1, access, "UNOWNED[0]");
    env.apb.check(RegUnowned, 32'h1);
    env.apb.write(RegUnowned, 32'h0);
    env.apb.check(RegUnowned, 32'h1);
    env.apb.write(RegUnowned, 32'h1, 0, 4'b0000);
    env.apb.check(RegUnowned, 32'h1);
    env.apb.write(RegUnowned, 32'h2);
    env.apb.check(RegUnowned, 32'h1);
    env.apb.write(RegUnowned, 32'hFFFF_FFFF);
    env.apb.check(RegUnowned, 0);
    for (int p = 0; p < NumParts; p++) env.apb.check(part_reg(p, PartFault), 0);

    // Check UNOWNED[1] from a verified double-bit error in the region of a DISABLED partition. With one
    // sub-core a write that names sub-core 1 is refused first.
    if (TbSubCores == 1) begin
      env.apb.write(RegInjectRf, 32'hF000_0000 | inject_rf(2, 100, 3, 4, 9, 1, 1), 1);
      env.apb.check(RegUnowned, 0);
      env.apb.write(RegInjectRf, 32'hE000_0000 | inject_rf(2, 100, 3, 4, 9, 1, 1));
    end else begin
      env.apb.write(RegInjectRf, 32'hF000_0000 | inject_rf(2, 100, 3, 4, 9, 1, 1, 1));
    end
    access = ksc_clock::cycle;
    wait_flag(RegUnowned, 32'h2, access, "UNOWNED[1]");
    env.apb.check(RegUnowned, 32'h2);
    env.apb.write(RegUnowned, 32'h1);
    env.apb.check(RegUnowned, 32'h2);
    env.apb.write(RegUnowned, 32'h2);
    env.apb.check(RegUnowned, 0);
    env.apb.check(part_reg(3, PartFault), 0);
    env.apb.check(part_reg(3, PartState), PART_DISABLED);
    write_inject(inject_rf(2, 100, 3, 4, 9, 1, 0, TbSubCores - 1));

    // Check ECC_CORRECTED counts a verified single-bit error of the partition, and any write clears it
    write_inject(inject_rf(1, 6, 2, 7, 0, 0, 1));
    access = ksc_clock::cycle;
    wait_flag(part_reg(Victim, PartEccCorrected), 32'hFFFF, access, "ECC_CORRECTED");
    env.apb.check(part_reg(Victim, PartEccCorrected), 1);
    env.apb.write(part_reg(Victim, PartEccCorrected), 32'h1, 1, 4'hF, 3'b000);
    env.apb.check(part_reg(Victim, PartEccCorrected), 1);
    env.apb.write(part_reg(Victim, PartEccCorrected), 32'h0, 0, 4'b0000);
    env.apb.check(part_reg(Victim, PartEccCorrected), 0);
    write_inject(inject_rf(1, 6, 2, 7, 0, 0, 0));
    check_quiet("after the single-bit injection");

    // Check FAULT, STATE and irq_o after a verified double-bit error of the running partition
    expect_faults(Victim);
    env.apb.write(part_reg(Victim, PartCtrl), 32'h0);
    write_inject(inject_rf(0, 5, 3, 4, 9, 1, 1));
    access = ksc_clock::cycle;
    wait_flag(part_reg(Victim, PartFault), 32'h1, access, "FAULT.ecc_double");
    wait_state(Victim, PART_HALTED, 200, waited);
    env.apb.check(part_reg(Victim, PartFault), 32'h1);
    env.apb.check(part_reg(Victim, PartState), 32'h0000_001D | (word_t'(rf_subcore) << 7));
    if (env.vif.fault_status[Victim].state !== PART_HALTED || env.vif.fault_status[Victim].halted !== 1'b1 ||
        env.vif.fault_status[Victim].fault !== FAULT_ECC_DOUBLE || env.vif.irq[Victim] !== 1'b0 ||
        env.vif.fault_status[Victim].fault_subcore !== rf_subcore)
      env.sb.fail($sformatf("fault_status_o[%0d] state %0d halted %b class %0d irq %b after the halt, irq_en clear",
                            Victim, env.vif.fault_status[Victim].state, env.vif.fault_status[Victim].halted,
                            env.vif.fault_status[Victim].fault, env.vif.irq[Victim]));
    env.apb.write(part_reg(Victim, PartCtrl), CtrlIrqEnable);
    wait_cycles(3);
    if (env.vif.irq[Victim] !== 1'b1) env.sb.fail("irq_o low with irq_en and FAULT.ecc_double set");
    env.apb.write(part_reg(Victim, PartCmd), CmdEnable, 1);
    env.apb.write(part_reg(Victim, PartCmd), CmdKill, 1);
    env.apb.write(part_reg(Victim, PartCmd), CmdDrain, 1);
    env.apb.write(part_reg(Victim, PartFault), 32'h0);
    env.apb.write(part_reg(Victim, PartFault), 32'h2);
    env.apb.write(part_reg(Victim, PartFault), 32'h1, 0, 4'b0000);
    env.apb.write(part_reg(Victim, PartFault), 32'h1, 1, 4'hF, 3'b000);
    env.apb.check(part_reg(Victim, PartFault), 32'h1);
    env.apb.check(part_reg(Victim, PartState), 32'h0000_001D | (word_t'(rf_subcore) << 7));
    env.apb.write(part_reg(Victim, PartFault), 32'h1);
    env.apb.check(part_reg(Victim, PartFault), 0);
    wait_cycles(2);
    env.apb.check(part_reg(Victim, PartState), PART_DISABLED);
    if (env.vif.irq[Victim] !== 1'b0) env.sb.fail("irq_o high after FAULT was cleared");
    env.apb.write(part_reg(Victim, PartCtrl), 32'h0);

    // Run a warp on the recovered partition, and check a launch into the empty region is rejected
    env.enable(Victim);
    launch_kernel(build("recovered", SHAPE_ALU, 16, 80, 1), Victim, 16, 0, item);
    env.set_region(1, 40, 40);
    env.enable(1);
    launch_kernel(build("empty_region", SHAPE_ALU, 8, 20, 1), 1, 8, 0, item);
    if (!item.expect_reject) env.sb.fail("a launch into an empty region is not predicted REJECTED");
  endtask

  virtual task configure();
    check_reset_values("after the first reset");
    env.apb.check(RegStatus, StatusDone);
  endtask

  virtual task stimulus();
    sweep_addresses();
    fields_and_privilege();
    strobes_and_refusals();
    flags_and_counters();
    $display("[test] %s: %0d writes checked by a read right after them", name, writes_checked);
  endtask
endclass

// Build a test of this file by name, or return null
function automatic ksc_test release_test(string name, ksc_env env);
  case (name)
    "release_reset": begin
      automatic ksc_release_reset_test t = new(env);
      return t;
    end
    "release_kill": begin
      automatic ksc_release_kill_test t = new(env);
      return t;
    end
    "release_apb": begin
      automatic ksc_release_apb_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
