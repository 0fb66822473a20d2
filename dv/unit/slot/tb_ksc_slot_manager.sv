// Slot manager testbench

module tb_ksc_slot_manager;

  import ksc_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam int unsigned MaxLaunches = 4096;
  localparam int unsigned MaxInflight = 256;
  localparam int unsigned RandomLaunches = 400;
  localparam int unsigned WatchdogCycles = 400000;

  // Warp behaviour chosen per launch
  typedef enum int {
    ProgExit,
    ProgTrap,
    ProgForever,
    ProgBarrier
  } prog_e;

  typedef struct {
    launch_t      launch;
    prog_e        prog;
    int           length;
    int           trap_at;
    trap_cause_e  trap_cause;
    bit           expect_reject;
    bit           allow_killed;
    bit           pushed;
    int           push_cycle;
    bit           started;
    int           init_cycle;
    int           slot;
    bit           done;
    bit           dropped;
    done_status_e status;
  } launch_rec_t;

  // One instruction in flight
  typedef struct {
    int          slot;
    int          due;
    trap_cause_e cause;
    logic [31:0] pc;
    bit          is_exit;
    bit          is_bar;
  } flight_t;

  // Warp model of one slot
  typedef struct {
    bit active;
    int lid;
    int issued;
    bit stopped;
    bit bar_wait;
    int bar_arrive_at;
    bit bar_sent;
    int exit_at;
    int fetch_hold;
    bit clear_exit;
  } warp_t;

  logic clk;
  logic rst_n;
  logic launch_valid;
  launch_t launch;
  logic [NumParts-1:0] launch_ready;
  logic done_valid;
  done_t done;
  logic done_ready;
  part_cfg_t [NumParts-1:0] part_cfg;
  core_cfg_t core_cfg;
  logic rf_init_done;
  warp_init_t warp_init;
  slot_info_t [NumSlots-1:0] slot_info;
  block_table_t [NumSlots-1:0] block_table;
  logic [NumSlots-1:0] warp_ready;
  clr_req_t [NumBanks-1:0] clr_req;
  logic [NumBanks-1:0] clr_ready;
  issue_t issue;
  retire_t [NumRetire-1:0] retire;
  logic [NumSlots-1:0] warp_exited;
  logic [NumSlots-1:0] fetch_busy;
  logic [NumSlots-1:0] store_pending;
  bar_arrive_t bar_arrive;
  logic [NumSlots-1:0] bar_release;
  logic [NumParts-1:0] part_resident;
  logic [NumParts-1:0] region_zeroed;
  logic [NumParts-1:0][SlotCountW-1:0] free_slots;

  ksc_slot_manager dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .launch_valid_i (launch_valid),
      .launch_i       (launch),
      .launch_ready_o (launch_ready),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .done_ready_i   (done_ready),
      .part_cfg_i     (part_cfg),
      .core_cfg_i     (core_cfg),
      .rf_init_done_i (rf_init_done),
      .warp_init_o    (warp_init),
      .slot_info_o    (slot_info),
      .block_table_o  (block_table),
      .warp_ready_o   (warp_ready),
      .clr_req_o      (clr_req),
      .clr_ready_i    (clr_ready),
      .issue_i        (issue),
      .retire_i       (retire),
      .warp_exited_i  (warp_exited),
      .fetch_busy_i   (fetch_busy),
      .store_pending_i(store_pending),
      .bar_arrive_i   (bar_arrive),
      .bar_release_o  (bar_release),
      .part_resident_o(part_resident),
      .region_zeroed_o(region_zeroed),
      .free_slots_o   (free_slots)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Testbench state
  launch_rec_t recs[MaxLaunches];
  int next_lid = 1;
  flight_t flights[$];
  warp_t warps[NumSlots];
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int completions = 0;

  // Environment knobs
  int done_ready_pct = 100;
  int clr_ready_pct = 100;
  int fetch_busy_pct = 0;
  int issue_pct = 70;
  bit hold_fetch_busy[NumSlots];

  // Launch source: one pending launch at a time
  bit src_valid = 1'b0;
  int src_lid;
  int src_queue[$];

  // Register clears seen: cycle of the last clear per bank and row
  int last_clear[NumBanks][BankRows];
  int clear_count = 0;

  // Blocks held by started warps
  int block_owner[NumBlocks];

  // Completion events seen at the port, by launch id
  int done_order[$];

  // warp_ready_o as the scheduler and fetch see it, two cycles late
  localparam int unsigned ReadyLatency = 2;
  logic [NumSlots-1:0] ready_seen[ReadyLatency];

  // Cycle each completion record was made, read from the design to check the port order
  localparam int unsigned NumSources = NumSlots + NumParts;
  int record_cycle[NumSources];
  int last_taken_cycle = -1;
  int last_taken_source = -1;

  // Barrier observations
  int release_cycle[NumSlots];
  bit released_once[NumSlots];

  task automatic check(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("[%0d] %s: got %0d, expected %0d", cycle, what, got, want);
    end
  endtask

  task automatic expect_true(string what, bit cond);
    checks++;
    if (!cond) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endtask

  function automatic int blocks_needed(int reg_count);
    return (reg_count + BlockRegs - 1) / BlockRegs;
  endfunction

  function automatic bit launch_invalid(launch_t l);
    int size;
    size = int'(part_cfg[l.part].reg_limit) - int'(part_cfg[l.part].reg_base);
    return (l.reg_count == 0) || (l.reg_count > MaxRegs) || (l.mask == '0) ||
           (l.cta_warps == 0) || (blocks_needed(
        int'(l.reg_count)
    ) > size);
  endfunction

  // Create a launch record and queue it at the source
  function automatic int add_launch(int part, int reg_count, logic [31:0] mask, int cta,
                                    int cta_warps, prog_e prog, int length, int trap_at = -1,
                                    trap_cause_e cause = TRAP_ILLEGAL);
    int lid;
    lid = next_lid++;
    recs[lid] = '{prog: ProgExit, trap_cause: TRAP_NONE, status: DONE_OK, default: 0};
    recs[lid].launch.part = part_t'(part);
    recs[lid].launch.launch_id = LaunchIdW'(lid);
    recs[lid].launch.pc = 32'h1000 * lid;
    recs[lid].launch.mask = mask;
    recs[lid].launch.reg_count = RegCountW'(reg_count);
    recs[lid].launch.cta = CtaW'(cta);
    recs[lid].launch.cta_warps = CtaWarpsW'(cta_warps);
    recs[lid].launch.arg = 32'(lid * 3);
    recs[lid].prog = prog;
    recs[lid].length = length;
    recs[lid].trap_at = trap_at;
    recs[lid].trap_cause = cause;
    recs[lid].slot = -1;
    src_queue.push_back(lid);
    return lid;
  endfunction

  // Instruction PC of a warp
  function automatic logic [31:0] inst_pc(int lid, int index);
    return recs[lid].launch.pc + 32'(8 * index);
  endfunction

  // Start the model of a warp announced by warp_init
  task automatic start_warp(int slot);
    int lid;
    int part;
    int need;
    lid  = int'(slot_info[slot].launch_id);
    part = int'(slot_info[slot].part);
    check("warp_init part", int'(warp_init.part), int'(recs[lid].launch.part));
    check("warp_init pc", warp_init.pc, recs[lid].launch.pc);
    check("warp_init mask", warp_init.mask, recs[lid].launch.mask);
    check("slot_info cta", slot_info[slot].cta, recs[lid].launch.cta);
    check("slot_info arg", slot_info[slot].arg, recs[lid].launch.arg);
    check("slot_info reg_count", slot_info[slot].reg_count, recs[lid].launch.reg_count);
    check("slot owner", int'(core_cfg.slot_owner[slot]), part);
    expect_true($sformatf("launch %0d started but should be rejected", lid),
                !recs[lid].expect_reject);
    expect_true($sformatf("launch %0d started twice", lid), !recs[lid].started);
    expect_true($sformatf("slot %0d started while still held", slot), !warps[slot].active);
    expect_true($sformatf("slot %0d started while fetch busy", slot), !fetch_busy[slot]);
    recs[lid].started = 1'b1;
    recs[lid].init_cycle = cycle;
    recs[lid].slot = slot;

    // Blocks inside the region, not held by any other warp, cleared after the push
    need = blocks_needed(int'(recs[lid].launch.reg_count));
    for (int k = 0; k < need; k++) begin
      int b;
      b = int'(block_table[slot][k]);
      expect_true($sformatf("block %0d of slot %0d outside region", b, slot),
                  b >= int'(part_cfg[part].reg_base) && b < int'(part_cfg[part].reg_limit));
      expect_true($sformatf("block %0d held twice", b), block_owner[b] == -1);
      block_owner[b] = slot;
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int half = 0; half < 2; half++) begin
          expect_true($sformatf(
                      "row %0d bank %0d of launch %0d not cleared", 2 * b + half, bank, lid),
                      last_clear[bank][2*b+half] > recs[lid].push_cycle);
        end
      end
    end
    warps[slot] = '{default: 0};
    warps[slot].active = 1'b1;
    warps[slot].lid = lid;
    warps[slot].exit_at = -1;
    warps[slot].clear_exit = 1'b1;
  endtask

  // Check a completion taken at the port
  task automatic take_done();
    int lid;
    lid = int'(done.launch_id);
    completions++;

    // Records leave oldest first, ties by source index
    begin
      int source;
      source = int'(dut.done_src_q);
      expect_true($sformatf("completion of launch %0d out of order", lid),
                  record_cycle[source] > last_taken_cycle ||
                  (record_cycle[source] == last_taken_cycle && source > last_taken_source));
      last_taken_cycle  = record_cycle[source];
      last_taken_source = source;
    end
    done_order.push_back(lid);
    expect_true($sformatf("completion for unknown launch %0d", lid),
                lid > 0 && lid < next_lid && recs[lid].pushed);
    expect_true($sformatf("second completion for launch %0d", lid), !recs[lid].done);
    recs[lid].done   = 1'b1;
    recs[lid].status = done.status;
    check($sformatf("done part of %0d", lid), done.part, recs[lid].launch.part);
    if (recs[lid].expect_reject) begin
      check($sformatf("status of rejected launch %0d", lid), done.status, DONE_REJECTED);
    end else if (recs[lid].allow_killed && (done.status inside {DONE_KILLED, DONE_FAULTED})) begin
      if (recs[lid].started) begin
        check($sformatf("killed slot of %0d", lid), done.slot, recs[lid].slot);
      end
    end else begin
      expect_true($sformatf("launch %0d completed without start", lid), recs[lid].started);
      check($sformatf("slot of %0d", lid), done.slot, recs[lid].slot);
      if (recs[lid].prog == ProgTrap) begin
        check($sformatf("status of %0d", lid), done.status, DONE_TRAP);
        check($sformatf("cause of %0d", lid), done.cause, recs[lid].trap_cause);
        check($sformatf("trap pc of %0d", lid), done.pc, inst_pc(lid, recs[lid].trap_at));
      end else begin
        check($sformatf("status of %0d", lid), done.status, DONE_OK);
        check($sformatf("cause of %0d", lid), done.cause, TRAP_NONE);
      end
    end

    // Release the slot in the model
    if (recs[lid].started) begin
      int slot;
      slot = recs[lid].slot;
      expect_true($sformatf("slot %0d still has work in flight", slot),
                  !warps[slot].active || !has_flight(slot));
      warps[slot].active = 1'b0;
      for (int b = 0; b < NumBlocks; b++) begin
        if (block_owner[b] == slot) begin
          block_owner[b] = -1;
        end
      end
    end
  endtask

  function automatic bit has_flight(int slot);
    foreach (flights[i]) begin
      if (flights[i].slot == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drive the next cycle's inputs from the model
  task automatic step();
    int candidates[$];
    int lanes;
    flight_t item;
    bit exit_now[NumSlots];

    // Observe registered outputs of this cycle
    for (int s = 0; s < NumSlots; s++) begin
      if (warps[s].clear_exit) begin
        warp_exited[s] = 1'b0;
        warps[s].clear_exit = 1'b0;
      end
    end
    if (warp_init.valid) begin
      start_warp(int'(warp_init.slot));
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (bar_release[s]) begin
        expect_true($sformatf("release of slot %0d not waiting", s), warps[s].bar_wait);
        release_cycle[s] = cycle;
        released_once[s] = 1'b1;
      end
    end

    // Exited level: cleared the cycle after warp_init, raised after the exit retires
    for (int s = 0; s < NumSlots; s++) begin
      exit_now[s] = 1'b0;
    end

    // Retire due instructions on up to four lanes
    retire = '0;
    lanes  = 0;
    for (int i = 0; i < flights.size() && lanes < NumRetire; i++) begin
      if (flights[i].due <= cycle) begin
        item = flights[i];
        if (item.is_bar && warps[item.slot].bar_wait) begin
          continue;
        end
        retire[lanes].valid = 1'b1;
        retire[lanes].slot = slot_t'(item.slot);
        retire[lanes].part = slot_info[item.slot].part;
        retire[lanes].launch_id = slot_info[item.slot].launch_id;
        retire[lanes].pc = item.pc;
        retire[lanes].cause = item.cause;
        if (part_cfg[slot_info[item.slot].part].state inside {PART_KILLING, PART_HALTING}) begin
          retire[lanes].cause = TRAP_KILLED;
        end
        if (item.cause != TRAP_NONE) begin
          warps[item.slot].stopped = 1'b1;
        end
        if (item.is_exit && (retire[lanes].cause == TRAP_NONE)) begin
          warps[item.slot].exit_at = cycle + 1;
        end
        flights.delete(i);
        i--;
        lanes++;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (warps[s].active && warps[s].exit_at >= 0 && cycle >= warps[s].exit_at) begin
        warp_exited[s] = 1'b1;
      end
    end

    // Barrier arrival after a delay
    bar_arrive = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (warps[s].active && warps[s].bar_wait && !warps[s].bar_sent &&
          cycle >= warps[s].bar_arrive_at && !bar_arrive.valid) begin
        bar_arrive.valid  = 1'b1;
        bar_arrive.slot   = slot_t'(s);
        warps[s].bar_sent = 1'b1;
      end
      if (bar_release[s] && warps[s].bar_wait) begin
        warps[s].bar_wait = 1'b0;
        warps[s].bar_sent = 1'b0;
      end
    end

    // Issue one instruction of a ready warp
    issue = '0;
    for (int s = 0; s < NumSlots; s++) begin
      int lid;
      lid = warps[s].lid;
      if (ready_seen[ReadyLatency-1][s] && warps[s].active && !warps[s].bar_wait &&
          (recs[lid].prog == ProgForever || warps[s].issued < recs[lid].length)) begin
        candidates.push_back(s);
      end
    end
    if (candidates.size() != 0 && $urandom_range(99) < issue_pct) begin
      int s;
      int lid;
      int index;
      flight_t f;
      s = candidates[$urandom_range(candidates.size()-1)];
      lid = warps[s].lid;
      index = warps[s].issued;
      issue.valid = 1'b1;
      issue.slot = slot_t'(s);
      issue.part = slot_info[s].part;
      issue.seq = SeqW'(index);
      f.slot = s;
      f.due = cycle + 1 + $urandom_range(12);
      f.pc = inst_pc(lid, index);
      f.cause = (recs[lid].prog == ProgTrap && index == recs[lid].trap_at) ?
          recs[lid].trap_cause : TRAP_NONE;
      f.is_exit = (recs[lid].prog != ProgForever) && (index == recs[lid].length - 1);
      f.is_bar = (recs[lid].prog == ProgBarrier) && (index == recs[lid].trap_at);
      if (f.is_bar) begin
        warps[s].bar_wait = 1'b1;
        warps[s].bar_arrive_at = cycle + 2 + $urandom_range(6);
      end
      flights.push_back(f);
      warps[s].issued++;
    end

    // Fetch busy noise and held bits
    for (int s = 0; s < NumSlots; s++) begin
      if (warps[s].fetch_hold > 0) begin
        warps[s].fetch_hold--;
      end else if (warps[s].active && ready_seen[ReadyLatency-1][s] && $urandom_range(
              99
          ) < fetch_busy_pct) begin
        warps[s].fetch_hold = 1 + $urandom_range(5);
      end
      fetch_busy[s] = (warps[s].fetch_hold > 0) || hold_fetch_busy[s];
    end

    // Age the ready history
    for (int i = ReadyLatency - 1; i > 0; i--) begin
      ready_seen[i] = ready_seen[i-1];
    end
    ready_seen[0] = warp_ready;

    // Launch source
    if (!src_valid && src_queue.size() != 0) begin
      src_lid   = src_queue.pop_front();
      src_valid = 1'b1;
    end
    launch_valid = src_valid;
    launch = src_valid ? recs[src_lid].launch : '0;
    if (src_valid && launch_ready[launch.part]) begin
      recs[src_lid].pushed = 1'b1;
      recs[src_lid].push_cycle = cycle;
      src_valid = 1'b0;
    end

    // Completion and clear ports
    done_ready = ($urandom_range(99) < done_ready_pct);
    if (done_valid && done_ready) begin
      take_done();
    end
    for (int b = 0; b < NumBanks; b++) begin
      clr_ready[b] = ($urandom_range(99) < clr_ready_pct);
      if (clr_req[b].valid && clr_ready[b]) begin
        last_clear[b][clr_req[b].row] = cycle;
        clear_count++;
      end
    end

    // Note records made in this cycle, once the inputs have settled
    #1;
    for (int i = 0; i < NumSources; i++) begin
      if (dut.source_enq[i]) begin
        record_cycle[i] = cycle;
      end
    end

  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      step();
    end
  end

  // Free slots by the testbench's own count: the owned slots less every launch taken at the port and
  // not yet completed, which sits either in the launch queue or in a slot
  int outstanding[NumParts];
  int free_expect[NumParts];
  bit free_armed = 1'b0;
  int free_checks = 0;
  int free_zero_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_armed <= 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        outstanding[p] = 0;
      end
    end else begin
      // Compare the output with the count made at the previous edge
      if (free_armed) begin
        for (int p = 0; p < NumParts; p++) begin
          check($sformatf("free_slots_o[%0d]", p), free_slots[p], free_expect[p]);
          free_checks++;
          if (free_expect[p] == 0) free_zero_seen++;
        end
      end

      // Count what the slot manager registers at this edge
      for (int p = 0; p < NumParts; p++) begin
        int owned;
        owned = 0;
        for (int s = 0; s < NumSlots; s++) begin
          if (int'(core_cfg.slot_owner[s]) == p) owned++;
        end
        free_expect[p] = (owned > outstanding[p]) ? owned - outstanding[p] : 0;
      end
      free_armed <= 1'b1;

      // Take this edge's launches and completions into the count
      if (launch_valid && launch_ready[launch.part]) begin
        outstanding[launch.part]++;
      end
      if (done_valid && done_ready) begin
        outstanding[done.part]--;
        expect_true($sformatf("completion of partition %0d with nothing outstanding", done.part),
                    outstanding[done.part] >= 0);
      end
    end
  end

  // Partition state helpers
  task automatic set_state(int part, part_state_e state);
    @(negedge clk);
    part_cfg[part].state = state;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until every pushed launch has completed
  task automatic wait_all_done(string what, int limit = 20000);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit pending;
      pending = (src_queue.size() != 0) || src_valid;
      for (int lid = 1; lid < next_lid; lid++) begin
        if (!recs[lid].done && !recs[lid].dropped) begin
          pending = 1'b1;
        end
      end
      if (!pending) begin
        break;
      end
      @(negedge clk);
      waited++;
    end
    expect_true($sformatf("%s: launches still open after %0d cycles", what, limit), waited < limit);
  endtask

  // Withdraw launches of a partition that were never taken
  task automatic purge_source(int part);
    int keep[$];
    if (src_valid && int'(recs[src_lid].launch.part) == part) begin
      recs[src_lid].dropped = 1'b1;
      src_valid = 1'b0;
    end
    foreach (src_queue[i]) begin
      if (int'(recs[src_queue[i]].launch.part) == part) begin
        recs[src_queue[i]].dropped = 1'b1;
      end else begin
        keep.push_back(src_queue[i]);
      end
    end
    src_queue = keep;
  endtask

  // Enable a partition and check the region clear count_at_start launch_ready_o
  task automatic enable_part(int part);
    int start;
    int seen  [NumBanks][BankRows];
    int base;
    int limit;
    int zeroed_at;
    int last_write;
    base  = int'(part_cfg[part].reg_base);
    limit = int'(part_cfg[part].reg_limit);
    set_state(part, PART_RUNNING);
    expect_true($sformatf("partition %0d region_zeroed_o high in the first cycle of RUNNING", part),
                !region_zeroed[part]);
    start = cycle;
    zeroed_at = -1;
    while (!launch_ready[part]) begin
      @(negedge clk);
      if (zeroed_at < 0 && region_zeroed[part]) zeroed_at = cycle;
      expect_true($sformatf("partition %0d not ready after enable", part), cycle - start < 5000);
      if (cycle - start >= 5000) begin
        break;
      end
    end
    if (clr_ready_pct == 100) begin
      check($sformatf("region clear cycles of partition %0d", part), cycle - start,
            2 * (limit - base) + 4);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 2 * base; row < 2 * limit; row++) begin
        expect_true($sformatf(
                    "partition %0d row %0d bank %0d not cleared at enable", part, row, bank),
                    last_clear[bank][row] >= start);
      end
    end

    // Expect the flag one cycle after the last clear handshake by the testbench's count, which is
    // the cycle after that write reaches the register file
    last_write = -1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 2 * base; row < 2 * limit; row++) begin
        if (last_clear[bank][row] > last_write) last_write = last_clear[bank][row];
      end
    end
    $display("[%0d] partition %0d region zeroed %0d cycles after the last clear handshake", cycle, part,
             zeroed_at - last_write);
    check($sformatf("region_zeroed_o of partition %0d after the last clear", part),
          zeroed_at - last_write, 1);
  endtask

  // Random traffic on all partitions
  task automatic test_random();
    $display("[%0d] random launches on four partitions with backpressure", cycle);
    done_ready_pct = 60;
    clr_ready_pct  = 50;
    fetch_busy_pct = 5;
    for (int i = 0; i < RandomLaunches; i++) begin
      int part;
      int regs;
      int kind;
      logic [31:0] mask;
      int lid;
      part = $urandom_range(NumParts - 1);
      regs = 1 + $urandom_range(MaxRegs - 1);
      mask = $urandom();
      kind = $urandom_range(99);
      if (kind < 4) begin
        regs = 0;
      end else if (kind < 8) begin
        regs = 65 + $urandom_range(60);
      end else if (kind < 11) begin
        mask = '0;
      end
      if (mask == '0 && kind >= 11) begin
        mask = 32'h1;
      end
      if ($urandom_range(99) < 20) begin
        lid = add_launch(
            part,
            regs,
            mask,
            $urandom_range(
                7
            ),
            (kind < 13) ? 0 : 1,
            ProgTrap,
            2 + $urandom_range(
                20
            ),
            0,
            trap_cause_e'(1 + $urandom_range(
                6))
        );
        recs[lid].trap_at = $urandom_range(recs[lid].length - 1);
      end else begin
        lid = add_launch(
            part,
            regs,
            mask,
            $urandom_range(
                7
            ),
            (kind < 13) ? 0 : 1,
            ProgExit,
            1 + $urandom_range(
                30)
        );
      end
      recs[lid].expect_reject = launch_invalid(recs[lid].launch);
    end
    wait_all_done("random");
    done_ready_pct = 100;
    clr_ready_pct  = 100;
    fetch_busy_pct = 0;
    $display("[%0d] random: %0d completions, %0d row clears", cycle, completions, clear_count);
  endtask

  // Long completion stall with rejected launches and short kernels on every partition
  task automatic test_completion_stall();
    int count_at_start;
    int lids[$];
    $display("[%0d] completion stall with rejected and short launches", cycle);
    count_at_start = completions;
    done_ready_pct = 0;
    for (int i = 0; i < 60; i++) begin
      int part;
      int lid;
      part = i % NumParts;
      if (i % 3 == 0) begin
        lid = add_launch(part, 0, 32'hFFFF_FFFF, 0, 1, ProgExit, 1);
        recs[lid].expect_reject = 1'b1;
      end else begin
        lid = add_launch(part, 8, 32'hFFFF_FFFF, 0, 1, ProgExit, 1);
      end
      lids.push_back(lid);
    end
    wait_cycles(3000);
    check("no completion during stall", completions, count_at_start);
    done_ready_pct = 100;
    wait_all_done("completion stall");
    foreach (lids[i]) begin
      expect_true($sformatf("launch %0d of the stall lost", lids[i]), recs[lids[i]].done);
    end
  endtask

  // Drain with a partly launched CTA
  task automatic test_drain();
    int first;
    int late  [$];
    int other;
    $display("[%0d] drain with a partly launched CTA", cycle);
    first = add_launch(1, 16, 32'hFFFF_FFFF, 3, 3, ProgForever, 0);
    wait_cycles(100);
    expect_true("first warp of the CTA started", recs[first].started);
    set_state(1, PART_DRAINING);
    wait_cycles(2);
    expect_true("launch_ready stays high while draining", launch_ready[1]);
    late.push_back(add_launch(1, 16, 32'hFFFF_FFFF, 3, 3, ProgExit, 5));
    other = add_launch(1, 16, 32'hFFFF_FFFF, 4, 1, ProgExit, 5);
    recs[other].expect_reject = 1'b1;
    late.push_back(add_launch(1, 16, 32'hFFFF_FFFF, 3, 3, ProgExit, 5));
    wait_cycles(300);
    foreach (late[i]) begin
      expect_true($sformatf("remaining CTA warp %0d launched while draining", late[i]),
                  recs[late[i]].started);
    end
    check("new CTA rejected while draining", recs[other].status, DONE_REJECTED);
    expect_true("partition resident while a warp runs", part_resident[1]);
    recs[first].prog   = ProgExit;
    recs[first].length = warps[recs[first].slot].issued + 1;
    wait_all_done("drain");
    wait_cycles(2);
    expect_true("partition not resident after drain", !part_resident[1]);
    set_state(1, PART_DISABLED);
    enable_part(1);
  endtask

  // Kill and halt with work in flight and launches queued
  task automatic test_kill(part_state_e how);
    int lids  [$];
    int others[$];
    $display("[%0d] %s with resident warps and queued launches", cycle, how.name());
    for (int i = 0; i < 10; i++) begin
      lids.push_back(add_launch(2, 24, 32'hFFFF_FFFF, i % 8, 1, ProgForever, 0));
      recs[lids[$]].allow_killed = 1'b1;
    end
    wait_cycles(200);
    done_ready_pct = 0;
    set_state(2, how);
    wait_cycles(5);
    expect_true("launch_ready low while flushing", !launch_ready[2]);
    purge_source(2);

    // Other partitions keep completing while the port is stalled
    for (int i = 0; i < 12; i++) begin
      others.push_back(add_launch((i % 2 == 0) ? 0 : 3, 8, 32'hFFFF_FFFF, 0, 1, ProgExit, 2));
    end
    wait_cycles(500);
    done_ready_pct = 100;
    wait_all_done(how.name());
    foreach (lids[i]) begin
      if (recs[lids[i]].dropped) begin
        continue;
      end
      expect_true($sformatf("flushed launch %0d status %s", lids[i], recs[lids[i]].status.name()),
                  recs[lids[i]].status == ((how == PART_HALTING) ? DONE_FAULTED : DONE_KILLED) ||
                  (!recs[lids[i]].started && recs[lids[i]].status == DONE_KILLED));
    end
    foreach (others[i]) begin
      check($sformatf("completion of launch %0d during flush", others[i]), recs[others[i]].status,
            DONE_OK);
    end
    wait_cycles(2);
    expect_true("partition not resident after flush", !part_resident[2]);
    set_state(2, PART_DISABLED);
    enable_part(2);
  endtask

  // Kill while a claimed launch is still clearing its registers
  task automatic test_kill_mid_launch();
    int lid;
    $display("[%0d] kill during the register clear of a launch", cycle);
    clr_ready_pct = 3;
    lid = add_launch(2, 64, 32'hFFFF_FFFF, 0, 1, ProgExit, 4);
    recs[lid].allow_killed = 1'b1;
    wait_cycles(30);
    expect_true("launch claimed and clearing",
                recs[lid].pushed && !recs[lid].started && dut.g_launch[2].u_launch.state_q != 0);
    set_state(2, PART_KILLING);
    clr_ready_pct = 100;
    wait_all_done("kill mid launch");
    check("mid-launch kill status", recs[lid].status, DONE_KILLED);
    expect_true("killed launch never announced", !recs[lid].started);
    wait_cycles(2);
    expect_true("partition not resident after mid-launch kill", !part_resident[2]);
    set_state(2, PART_DISABLED);
    enable_part(2);
  endtask

  // No relaunch into a slot with a busy fetch tag
  task automatic test_fetch_busy();
    int first;
    int second;
    int slot;
    int held_at;
    $display("[%0d] relaunch held while fetch busy", cycle);
    set_state(3, PART_DISABLED);
    for (int s = 24; s < NumSlots - 1; s++) begin
      core_cfg.slot_owner[s] = 2'd1;
    end
    enable_part(3);
    first = add_launch(3, 8, 32'h1, 0, 1, ProgExit, 3);
    wait_all_done("fetch busy first");
    slot = recs[first].slot;
    check("single slot of partition 3", slot, 31);
    hold_fetch_busy[slot] = 1'b1;
    second = add_launch(3, 8, 32'h1, 0, 1, ProgExit, 3);
    held_at = cycle;
    wait_cycles(200);
    expect_true("slot relaunched while fetch busy", !recs[second].started);
    hold_fetch_busy[slot] = 1'b0;
    wait_all_done("fetch busy second");
    check("relaunch into the freed slot", recs[second].slot, slot);
    set_state(3, PART_DISABLED);
    for (int s = 24; s < NumSlots; s++) begin
      core_cfg.slot_owner[s] = 2'd3;
    end
    enable_part(3);
  endtask

  // Launch latency on an idle core: claim, one block per cycle, two clear rows per bank and block
  task automatic test_latency();
    int regs[3] = '{8, 24, 64};
    $display("[%0d] launch latency without backpressure", cycle);
    foreach (regs[i]) begin
      int lid;
      int blocks;
      lid = add_launch(0, regs[i], 32'hFFFF_FFFF, 0, 1, ProgExit, 1);
      wait_all_done("latency");
      blocks = blocks_needed(regs[i]);
      check($sformatf("warp_init cycle after launch of %0d registers", regs[i]),
            recs[lid].init_cycle - recs[lid].push_cycle, 5 + 3 * blocks);
    end
  endtask

  // CTA barrier with a trapped warp and a store pending at arrival
  task automatic test_barrier();
    int a;
    int b;
    int c;
    int slot_a;
    int slot_c;
    int open_at;
    $display("[%0d] CTA barrier with a trap and a pending store", cycle);
    a = add_launch(0, 8, 32'hFFFF_FFFF, 5, 3, ProgBarrier, 4, 1);
    b = add_launch(0, 8, 32'hFFFF_FFFF, 5, 3, ProgTrap, 4, 0, TRAP_MEM_ERR);
    wait_cycles(150);
    slot_a = recs[a].slot;
    expect_true("barrier warp a waiting", warps[slot_a].bar_wait && warps[slot_a].bar_sent);
    expect_true("no release count_at_start the CTA is complete", !released_once[slot_a]);
    c = add_launch(0, 8, 32'hFFFF_FFFF, 5, 3, ProgBarrier, 4, 2);
    while (!recs[c].started) begin
      @(negedge clk);
    end
    slot_c = recs[c].slot;
    store_pending[slot_c] = 1'b1;
    while (!warps[slot_c].bar_sent) begin
      @(negedge clk);
    end
    wait_cycles(40);
    expect_true("release held while a store is pending",
                !released_once[slot_a] && !released_once[slot_c]);
    store_pending[slot_c] = 1'b0;
    open_at = cycle;
    wait_cycles(10);
    expect_true("warp a released", released_once[slot_a]);
    expect_true("warp c released", released_once[slot_c]);
    check("release together", release_cycle[slot_a], release_cycle[slot_c]);
    expect_true("release within three cycles", release_cycle[slot_a] - open_at <= 3);
    wait_all_done("barrier");
  endtask

  // CTA barrier with a store that appears in the first waiting cycle of its last warp
  task automatic test_barrier_late_store();
    int d;
    int e;
    int slot_d;
    int slot_e;
    int last;
    int open_at;
    $display("[%0d] CTA barrier with a store raised as the last warp arrives", cycle);
    d = add_launch(0, 8, 32'hFFFF_FFFF, 6, 2, ProgBarrier, 4, 1);
    e = add_launch(0, 8, 32'hFFFF_FFFF, 6, 2, ProgBarrier, 4, 2);
    while (!(recs[d].started && recs[e].started)) begin
      @(negedge clk);
    end
    slot_d = recs[d].slot;
    slot_e = recs[e].slot;
    released_once[slot_d] = 1'b0;
    released_once[slot_e] = 1'b0;

    // Find the arrival that completes the CTA
    last = -1;
    while (last < 0) begin
      @(posedge clk);
      if (bar_arrive.valid && (int'(bar_arrive.slot) == slot_d) && warps[slot_e].bar_sent) begin
        last = slot_d;
      end
      if (bar_arrive.valid && (int'(bar_arrive.slot) == slot_e) && warps[slot_d].bar_sent) begin
        last = slot_e;
      end
    end

    // Raise the store in the cycle the warp first waits
    @(negedge clk);
    store_pending[last] = 1'b1;
    wait_cycles(10);
    expect_true("release held by a store raised in the first waiting cycle",
                !released_once[slot_d] && !released_once[slot_e]);
    store_pending[last] = 1'b0;
    open_at = cycle;
    wait_cycles(10);
    expect_true("warp d released", released_once[slot_d]);
    expect_true("warp e released", released_once[slot_e]);
    check("release together", release_cycle[slot_d], release_cycle[slot_e]);
    expect_true("release within three cycles", release_cycle[slot_d] - open_at <= 3);
    wait_all_done("late store barrier");
  endtask

  initial begin
    rst_n = 1'b0;
    launch_valid = 1'b0;
    launch = '0;
    done_ready = 1'b0;
    rf_init_done = 1'b0;
    clr_ready = '0;
    issue = '0;
    retire = '0;
    warp_exited = '1;
    fetch_busy = '0;
    store_pending = '0;
    bar_arrive = '0;
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '0;
      part_cfg[p].state = PART_DISABLED;
      part_cfg[p].reg_base = BlockCountW'(16 * p);
      part_cfg[p].reg_limit = BlockCountW'(16 * p + 16);
    end
    for (int s = 0; s < NumSlots; s++) begin
      core_cfg.slot_owner[s] = part_t'(s / 8);
      warps[s] = '{default: 0};
      hold_fetch_busy[s] = 1'b0;
      release_cycle[s] = -1;
      released_once[s] = 1'b0;
    end
    core_cfg.scrub_interval = 16'd256;
    for (int i = 0; i < ReadyLatency; i++) begin
      ready_seen[i] = '0;
    end
    for (int b = 0; b < NumBlocks; b++) begin
      block_owner[b] = -1;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < BankRows; row++) begin
        last_clear[bank][row] = -1;
      end
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Partitions wait for the init sweep
    @(negedge clk);
    part_cfg[0].state = PART_RUNNING;
    wait_cycles(20);
    check("no launch count_at_start init done", launch_ready[0], 0);
    check("no clear count_at_start init done", clr_req[0].valid, 0);
    part_cfg[0].state = PART_DISABLED;
    rf_init_done = 1'b1;
    wait_cycles(2);
    for (int p = 0; p < NumParts; p++) begin
      enable_part(p);
    end
    $display("[%0d] partitions enabled, region clears checked", cycle);

    test_latency();
    test_barrier();
    test_barrier_late_store();
    test_completion_stall();
    test_drain();
    test_kill(PART_KILLING);
    test_kill(PART_HALTING);
    test_kill_mid_launch();
    test_fetch_busy();
    test_random();

    wait_cycles(10);
    check("nothing left in flight", flights.size(), 0);
    $display("[%0d] free_slots_o checked %0d times, %0d of them at zero", cycle, free_checks,
             free_zero_seen);
    expect_true("free_slots_o checked at zero", free_zero_seen > 0);
    $display("[%0d] %0d completions, %0d checks, %0d errors", cycle, completions, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_ksc_slot_manager FAILED");
    end
    $display("tb_ksc_slot_manager PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ksc_slot_manager timed out at cycle %0d", cycle);
  end

endmodule
