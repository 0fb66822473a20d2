// Testbench environment

// APB register offsets
localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegStatus = 12'h004;
localparam bit [11:0] RegScrubInterval = 12'h008;
localparam bit [11:0] RegSlotOwner0 = 12'h00C;
localparam bit [11:0] RegSlotOwner1 = 12'h010;
localparam bit [11:0] RegWindow = 12'h020;
localparam bit [11:0] RegSlotOwner2 = 12'h024;
localparam bit [11:0] RegSlotOwner3 = 12'h028;
localparam bit [11:0] PartBase = 12'h100;
localparam bit [11:0] PartStride = 12'h040;
localparam bit [11:0] PartCtrl = 12'h00;
localparam bit [11:0] PartCmd = 12'h04;
localparam bit [11:0] PartState = 12'h08;
localparam bit [11:0] PartFault = 12'h0C;
localparam bit [11:0] PartBudget = 12'h10;
localparam bit [11:0] PartCuMin = 12'h14;
localparam bit [11:0] PartTagQuota = 12'h18;
localparam bit [11:0] PartRegion = 12'h1C;
localparam bit [11:0] PartIssued = 12'h2C;
localparam word_t IdValue = 32'h4B53_4301;
localparam word_t CmdEnable = 32'h1;

function automatic bit [11:0] part_reg(int part, bit [11:0] offset);
  return PartBase + PartStride * part + offset;
endfunction

class ksc_env;
  ksc_vif_t          vif;
  ksc_code_image     code;
  ksc_memory         mem;
  ksc_memory         model_mem;
  ksc_icache_model   icache;
  ksc_mem_model      memory;
  ksc_launch_driver  launcher;
  ksc_apb_driver     apb;
  ksc_core_monitor   monitor;
  ksc_scoreboard     sb;
  ksc_window_checker window;
  int                subcores = TbSubCores;
  longint            watchdog_cycles = 200_000;
  bit [15:0]         next_launch_id = 1;

  function new(ksc_vif_t vif, bit [31:0] seed);
    this.vif = vif;
    code = new();
    mem = new(seed);
    model_mem = new(seed);
    icache = new(vif, code);
    memory = new(vif, mem);
    launcher = new(vif);
    apb = new(vif);
    monitor = new(vif);
    sb = new(code, model_mem);
    window = new(vif, code, memory);
    sb.verbose = $test$plusargs("VERBOSE");
    launcher.verbose = sb.verbose;
  endfunction

  task start();
    apb.idle();

    // Assert reset with a falling edge so the asynchronous reset acts from any start state
    vif.rst_n = 1;
    #1 vif.rst_n = 0;
    fork
      count_cycles();
      icache.run();
      memory.run();
      launcher.run();
      monitor.run();
      window.run();
      score();
    join_none
  endtask

  task count_cycles();
    forever begin
      @(posedge vif.clk);
      ksc_clock::cycle++;
      if (ksc_clock::cycle > watchdog_cycles) begin
        $display("[env] watchdog: %0d cycles, %0d of %0d launches completed", ksc_clock::cycle,
                 sb.completed, sb.expected);
        show_ports();
        sb.check_all_done();

        // Check the windows up to here, treating what is still in flight as lost at a reset
        window.close();
        window.evaluate();
        $fatal(1, "watchdog expired after %0d cycles", watchdog_cycles);
      end
    end
  endtask

  // Print the port state of every partition, so a hang can be placed without a waveform
  function void show_ports();
    for (int p = 0; p < NumParts; p++)
      $display("[env] partition %0d: state %s halted %b fault %s irq %b launch_ready %b", p,
               vif.fault_status[p].state.name(), vif.fault_status[p].halted,
               vif.fault_status[p].fault.name(), vif.irq[p], vif.launch_ready[p]);
    $display("[env] launch_valid %b (partition %0d, launch %0d), done_valid %b done_ready %b, %0d memory and %0d fetch requests pending, idle %b %b",
             vif.launch_valid, vif.launch.part, vif.launch.launch_id, vif.done_valid, vif.done_ready,
             memory.pending.size(), icache.pending_count(), vif.mem_idle, vif.icache_idle);
  endfunction

  task score();
    ksc_event ev;
    forever begin
      monitor.events.get(ev);
      sb.retire_window = ev.window;
      sb.handle(ev);
    end
  endtask

  // Hold reset for some cycles and release it at a clock edge
  task reset(int cycles = 10);
    vif.rst_n <= 0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1;
  endtask

  // Wait for the register init sweep through STATUS
  task wait_init(int limit = 2000);
    word_t status;
    int waited = 0;
    do begin
      apb.read(RegStatus, status);
      waited += 2;
      if (waited > limit) begin
        sb.fail("STATUS.init_done never set");
        return;
      end
    end while (!status[0]);
  endtask

  task enable(int part);
    word_t state;
    apb.write(part_reg(part, PartCmd), CmdEnable);
    apb.read(part_reg(part, PartState), state);
    if (state[2:0] != PART_RUNNING)
      sb.fail($sformatf("partition %0d state %0d after enable, expected RUNNING", part, state[2:0]));
  endtask

  task set_region(int part, int base, int limit);
    apb.write(part_reg(part, PartRegion), word_t'(base) | (word_t'(limit) << 16));
    sb.region_blocks[part] = limit - base;
  endtask

  // Give the slot owners of one sub-core
  task set_subcore_slot_owners(int subcore, bit [1:0] owner[NumSlots]);
    word_t low = '0;
    word_t high = '0;
    for (int s = 0; s < 16; s++) begin
      low[2*s +: 2] = owner[s];
      high[2*s +: 2] = owner[s+16];
    end
    apb.write(subcore == 0 ? RegSlotOwner0 : RegSlotOwner2, low);
    apb.write(subcore == 0 ? RegSlotOwner1 : RegSlotOwner3, high);
    sb.slot_owner[subcore] = owner;
  endtask

  // Give every sub-core the same slot owners
  task set_slot_owners(bit [1:0] owner[NumSlots]);
    for (int c = 0; c < TbSubCores; c++) set_subcore_slot_owners(c, owner);
  endtask

  // Queue a launch of a kernel
  function ksc_launch_item make_launch(ksc_kernel kernel, int part, int reg_count,
                                       mask_t mask = '1, word_t arg = 32'h1000_0000);
    ksc_launch_item item = new();
    item.kernel = kernel;
    item.launch = '0;
    item.launch.part = part;
    item.launch.launch_id = next_launch_id++;
    item.launch.pc = kernel == null ? 32'h0 : kernel.base;
    item.launch.mask = mask;
    item.launch.reg_count = reg_count;
    item.launch.cta = $urandom_range(0, 7);
    item.launch.cta_warps = 1;
    item.launch.arg = arg;
    return item;
  endfunction

  task launch(ksc_launch_item item);
    if (item.kernel != null) item.kernel.place(code);
    sb.expect_launch(item);
    launcher.todo.put(item);
  endtask

  // Wait until every expected launch completed
  task wait_done();
    while (sb.completed < sb.expected || launcher.todo.num() > 0 || launcher.busy)
      @(posedge vif.clk);
    repeat (50) @(posedge vif.clk);
  endtask

  task wait_ports_idle(int limit = 2000);
    int waited = 0;
    while (!(vif.mem_idle && vif.icache_idle == '1 && !vif.mem_req_valid && vif.icache_req_valid == '0)) begin
      @(posedge vif.clk);
      if (++waited > limit) begin
        sb.fail($sformatf("ports not idle %0d cycles after the last completion", limit));
        return;
      end
    end
  endtask

  function void final_checks();
    sb.check_all_done();
    sb.check_memory(mem);
    window.evaluate();
    if (window.errors > 0) sb.fail($sformatf("window checker: %0d errors", window.errors));
  endfunction

  function void summary(string name);
    $display("[env] %s: %0d launches, %0d completed, %0d retires checked, %0d cycles",
             name, sb.expected, sb.completed, sb.checked_retires, ksc_clock::cycle);
    $display("[env] memory model: %0d loads, %0d stores, %0d errors, up to %0d outstanding",
             memory.loads, memory.stores, memory.errors_sent, memory.max_outstanding);
    $display("[env] icache model: %0d requests, %0d errors; APB errors %0d",
             icache.requests, icache.errors_sent, apb.errors);
    for (int c = 0; c < TbSubCores; c++)
      $display("[env] sub-core %0d: %0d retires, %0d fetch requests", c, monitor.retires_of[c],
               icache.requests_of[c]);
    if (sb.dist_rejects > 0) $display("[env] %0d launches rejected by the distributor", sb.dist_rejects);
    for (int p = 0; p < NumParts; p++) begin
      int placed[TbSubCores] = '{default: 0};
      string text = "";
      foreach (sb.records[id])
        if (sb.records[id].item.launch.part == p && sb.records[id].subcore >= 0) placed[sb.records[id].subcore]++;
      foreach (placed[c]) text = {text, $sformatf(" %0d", placed[c])};
      $display("[env] partition %0d: warps run per sub-core%s", p, text);
    end
    $display("[env] retires by lane: INT %0d, FMA %0d, memory %0d, control %0d",
             sb.lane_count[RetireInt], sb.lane_count[RetireFma], sb.lane_count[RetireMem],
             sb.lane_count[RetireCtrl]);
    $display("[env] divergent branches %0d, retires after a trap %0d", sb.divergent_branches,
             sb.after_trap_retires);
    $display("[env] window tags: longest lag from issue to retire %0d windows", sb.longest_window_lag);
    $display("[env] totals: %0d retires, %0d divergent branches, deepest stack %0d, most tags held %0d, most resident warps %0d",
             sb.checked_retires, sb.divergent_branches, sb.deepest_stack, memory.max_outstanding,
             sb.max_resident);
    foreach (sb.cause_count[c]) $display("[env] trapped with %s: %0d", c.name(), sb.cause_count[c]);
  endfunction
endclass
