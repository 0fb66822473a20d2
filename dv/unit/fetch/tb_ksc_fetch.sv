// Fetch and instruction buffer testbench

module tb_ksc_fetch;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned RandomWarps = 24;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned ResetAt0 = 4000;
  localparam int unsigned ResetAt1 = 8000;
  localparam int unsigned StallLimit = 3000;
  localparam int unsigned LeakLimit = 4;

  // ------------------------------------------------------------------
  // Device under test
  // ------------------------------------------------------------------

  logic                                     clk;
  logic                                     rst_n;
  logic                                     icache_req_valid;
  icache_req_t                              icache_req;
  logic                                     icache_req_ready;
  logic                                     icache_rsp_valid;
  icache_rsp_t                              icache_rsp;
  logic                                     icache_rsp_ready;
  logic                                     icache_idle;
  warp_init_t                               warp_init;
  slot_info_t  [NumSlots-1:0]               slot_info;
  logic        [NumSlots-1:0]               warp_ready;
  rank_t                                    rank;
  logic        [NumSlots-1:0][NumSlots-1:0] age_older;
  issue_t                                   issue;
  ctrl_done_t                               ctrl_done;
  logic        [NumParts-1:0]               part_flush;
  logic        [NumSlots-1:0]               head_valid;
  dec_t        [NumSlots-1:0]               head;
  dec_t        [NumSlots-1:0]               head_next;
  dec_t        [NumSlots-1:0]               head_after_pop;
  logic        [NumSlots-1:0]               fetch_busy;
  logic        [NumParts-1:0]               part_busy;

  ksc_fetch u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .icache_req_valid_o(icache_req_valid),
      .icache_req_o      (icache_req),
      .icache_req_ready_i(icache_req_ready),
      .icache_rsp_valid_i(icache_rsp_valid),
      .icache_rsp_i      (icache_rsp),
      .icache_rsp_ready_o(icache_rsp_ready),
      .icache_idle_i     (icache_idle),
      .warp_init_i       (warp_init),
      .slot_info_i       (slot_info),
      .warp_ready_i      (warp_ready),
      .rank_i            (rank),
      .age_older_i       (age_older),
      .issue_i           (issue),
      .ctrl_done_i       (ctrl_done),
      .part_flush_i      (part_flush),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .head_next_o       (head_next),
      .head_after_pop_o  (head_after_pop),
      .fetch_busy_o      (fetch_busy),
      .part_busy_o       (part_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle++;

  // Report a mismatch and keep going
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, msg);
  endtask

  // Check every valid head against the next head given a cycle before
  dec_t        [NumSlots-1:0] head_expect;
  logic        [NumSlots-1:0] head_popped;
  logic                       head_expect_on;
  int unsigned                next_checks;
  int unsigned                pop_checks;

  always @(posedge clk) begin
    for (int w = 0; w < NumSlots; w++) begin
      head_popped[w] <= issue.valid && (issue.slot == slot_t'(w));
      head_expect[w] <= (issue.valid && (issue.slot == slot_t'(w))) ? head_after_pop[w] : head_next[w];
    end
    head_expect_on <= rst_n;
  end

  always @(negedge clk) begin
    if (rst_n && head_expect_on) begin
      for (int w = 0; w < NumSlots; w++) begin
        if (head_valid[w]) begin
          next_checks++;
          if (head_popped[w]) pop_checks++;
          if (head[w] !== head_expect[w]) begin
            fail($sformatf("slot %0d head pc %h differs from the next head given before (pc %h, pop %b)",
                           w, head[w].pc, head_expect[w].pc, head_popped[w]));
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Program image
  // ------------------------------------------------------------------

  // A PC names the partition, slot and launch generation of its warp
  function automatic logic [31:0] make_pc(int part, int slot, int gen, int off);
    return {2'(part), 5'(slot), 5'(gen), 20'(off)};
  endfunction

  function automatic int pc_slot(logic [31:0] a);
    return int'(a[29:25]);
  endfunction

  function automatic int pc_part(logic [31:0] a);
    return int'(a[31:30]);
  endfunction

  function automatic logic [31:0] mix(logic [31:0] a);
    logic [31:0] h;
    h = a ^ (a >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    return h ^ (h >> 15);
  endfunction

  bit errors_on;

  function automatic bit line_bad(logic [31:0] a);
    logic [31:0] h;
    h = mix({a[31:4], 4'h0} ^ 32'h5A5A_0000);
    return errors_on && (h[6:0] == 7'd0);
  endfunction

  function automatic bit is_branch(logic [31:0] a);
    logic [31:0] h;
    h = mix(a);
    return h[2:0] == 3'd0;
  endfunction

  function automatic logic [31:0] branch_target(logic [31:0] a);
    logic [31:0] h;
    h = mix(a);
    return {a[31:20], 5'd0, h[19:8], 3'd0};
  endfunction

  function automatic logic [5:0] src_a(logic [31:0] a);
    logic [31:0] h;
    h = mix(a);
    return (h[5:3] == 3'd0) ? 6'd40 : 6'd2;
  endfunction

  // Instruction word at an address
  function automatic logic [63:0] code(logic [31:0] a);
    if (is_branch(a)) begin
      return {OP_BRA, 1'b0, 1'b0, 2'd0, 6'd0, 6'd0, 6'd0, 1'b0, 3'd0, branch_target(a)};
    end
    return {OP_IADD, 1'b0, 1'b0, 2'd0, 6'd1, src_a(a), 6'd3, 1'b0, 3'd0, a};
  endfunction

  // Warp bookkeeping
  bit                 resident       [NumSlots];
  bit                 ready_q        [NumSlots];
  bit                 ctrl_wait      [NumSlots];
  logic        [31:0] exp_pc         [NumSlots];
  int unsigned        launch_seq     [NumSlots];
  int unsigned        gen            [NumSlots];
  int unsigned        issued         [NumSlots];
  int unsigned        last_issue     [NumSlots];
  int unsigned        relaunch_at    [NumSlots];
  int unsigned        seq_count;
  int unsigned        total_issued;
  int unsigned        seen_fetch_err;
  int unsigned        seen_range;
  int unsigned        seen_taken;
  int unsigned        seen_not_taken;
  int unsigned        kept_count;

  // ------------------------------------------------------------------
  // Instruction-cache model, not reset with the device
  // ------------------------------------------------------------------

  typedef struct {
    logic [5:0]  tag;
    logic [31:0] addr;
    int unsigned due;
    int unsigned life;
  } pend_t;

  pend_t       outq            [       $];
  bit          presenting;
  pend_t       shown;
  int unsigned life;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned req_ready_pct;
  int          ready_force;
  int unsigned hold_slots;
  bit          idle_seen;
  int unsigned delivered;
  int unsigned stale_delivered;
  int unsigned accepted;
  int          accept_log      [       $];
  int unsigned leak            [NumSlots];
  int unsigned part_leak       [NumParts];

  // Accept requests, retire responses and check tag ownership
  always @(posedge clk) begin
    int outstanding[NumSlots];
    int part_outstanding[NumParts];
    pend_t e;

    // Check busy flags against what is really in flight
    outstanding = '{default: 0};
    part_outstanding = '{default: 0};
    foreach (outq[i]) begin
      if (outq[i].life == life) begin
        outstanding[pc_slot(outq[i].addr)]++;
        part_outstanding[pc_part(outq[i].addr)]++;
      end
    end
    if (presenting && shown.life == life) begin
      outstanding[pc_slot(shown.addr)]++;
      part_outstanding[pc_part(shown.addr)]++;
    end
    if (rst_n && icache_req_valid) begin
      outstanding[pc_slot(icache_req.addr)]++;
      part_outstanding[pc_part(icache_req.addr)]++;
    end
    if (rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (outstanding[s] > 1)
          fail($sformatf("slot %0d has %0d fetches in flight", s, outstanding[s]));
        if (outstanding[s] > 0 && !fetch_busy[s]) fail($sformatf("slot %0d fetch_busy low", s));
        leak[s] = (fetch_busy[s] && outstanding[s] == 0) ? leak[s] + 1 : 0;
        if (leak[s] > LeakLimit) fail($sformatf("slot %0d fetch_busy stuck high", s));
      end
      for (int p = 0; p < NumParts; p++) begin
        if (part_outstanding[p] > 0 && !part_busy[p]) fail($sformatf("part %0d busy low", p));
        part_leak[p] = (part_busy[p] && part_outstanding[p] == 0) ? part_leak[p] + 1 : 0;
        if (part_leak[p] > LeakLimit) fail($sformatf("part %0d part_busy stuck high", p));
      end
    end

    // No request while the warp waits for a control instruction
    if (rst_n && icache_req_valid && ctrl_wait[pc_slot(icache_req.addr)]) begin
      fail($sformatf(
           "slot %0d fetches while a control instruction is unresolved", pc_slot(icache_req.addr)));
    end

    // No request before the I-cache has been idle since reset
    if (rst_n && icache_req_valid && !idle_seen) fail("request before the I-cache was idle");
    if (rst_n && icache_idle) idle_seen = 1;

    // Take a request
    if (rst_n && icache_req_valid && icache_req_ready) begin
      foreach (outq[i]) begin
        if (outq[i].tag == icache_req.tag)
          fail($sformatf("tag %0d reused while busy", icache_req.tag));
      end
      if (presenting && shown.tag == icache_req.tag) fail("tag reused before its response");
      if (icache_req.addr[3:0] != 0) fail("unaligned request");
      e.tag  = icache_req.tag;
      e.addr = icache_req.addr;
      e.due  = cycle + $urandom_range(lat_min, lat_max);
      e.life = life;
      outq.push_back(e);
      accept_log.push_back(pc_slot(e.addr));
      accepted++;
    end

    // Retire a response
    if (icache_rsp_valid && icache_rsp_ready && rst_n) begin
      presenting = 0;
      delivered++;
      if (shown.life != life) stale_delivered++;
    end
  end

  // Check that a partition past its budget never gets a request loaded while an in-budget warp has
  // wanted a fetch for the two cycles before. The arbiter sees wants and rank a cycle late, so only
  // wants and budget flags held over both cycles are judged.
  logic [NumSlots-1:0] want_seen  [2];
  logic [NumParts-1:0] budget_seen[2];
  bit                  req_held;
  int unsigned         budget_loads;
  int unsigned         budget_waits;

  always @(posedge clk) begin
    logic [NumSlots-1:0] want_now;
    int s;
    int p;
    for (int w = 0; w < NumSlots; w++) begin
      want_now[w] = rst_n && resident[w] && ready_q[w] && !head_valid[w] && !fetch_busy[w] &&
                    !ctrl_wait[w] && !part_flush[slot_info[w].part];
    end
    if (rst_n && icache_req_valid && !req_held) begin
      s = pc_slot(icache_req.addr);
      p = int'(slot_info[s].part);
      if (!budget_seen[0][p] && !budget_seen[1][p]) begin
        budget_loads++;
        for (int w = 0; w < NumSlots; w++) begin
          int q;
          q = int'(slot_info[w].part);
          if (w != s && want_seen[0][w] && want_seen[1][w] && budget_seen[0][q] && budget_seen[1][q]) begin
            budget_waits++;
            fail($sformatf("slot %0d of partition %0d, past its budget, fetched ahead of slot %0d of in-budget partition %0d",
                           s, p, w, q));
          end
        end
      end
    end
    req_held = rst_n && icache_req_valid && !icache_req_ready;
    want_seen[1] <= want_seen[0];
    want_seen[0] <= want_now;
    budget_seen[1] <= budget_seen[0];
    budget_seen[0] <= rank.in_budget;
  end

  // Present a response and the ready and idle levels
  always @(negedge clk) begin
    int pick;
    int count;
    if (ready_force >= 0) icache_req_ready <= 1'(ready_force);
    else icache_req_ready <= ($urandom_range(1, 100) <= req_ready_pct);
    if (!presenting) begin
      count = 0;
      pick  = -1;
      foreach (outq[i]) begin
        if (outq[i].due <= cycle && !hold_slots[pc_slot(outq[i].addr)]) begin
          count++;
          if ($urandom_range(1, count) == 1) pick = i;
        end
      end
      if (pick >= 0) begin
        shown = outq[pick];
        outq.delete(pick);
        presenting = 1;
      end
    end
    icache_rsp_valid <= presenting;
    icache_rsp.tag   <= shown.tag;
    icache_rsp.data  <= {code(shown.addr + 8), code(shown.addr)};
    icache_rsp.err   <= line_bad(shown.addr);
    icache_idle      <= (outq.size() == 0) && !presenting;
  end

  // ------------------------------------------------------------------
  // Warp bookkeeping shared by directed and random phases
  // ------------------------------------------------------------------


  typedef struct {
    int          slot;
    int unsigned due;
    logic        redirect;
    logic [31:0] pc;
  } ctrl_ev_t;

  ctrl_ev_t doneq[$];

  // Age order from launch order
  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      for (int j = 0; j < NumSlots; j++) begin
        age_older[i][j] = resident[i] && resident[j] && (launch_seq[i] < launch_seq[j]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) warp_ready[s] = ready_q[s];
  end

  // Clear all warp state, as at a reset of the slot manager
  task automatic clear_warps();
    for (int s = 0; s < NumSlots; s++) begin
      resident[s]  = 0;
      ready_q[s]   = 0;
      ctrl_wait[s] = 0;
      issued[s]    = 0;
      last_issue[s] = cycle;
      relaunch_at[s] = cycle + $urandom_range(0, 20);
    end
    doneq.delete();
    issue      = '0;
    ctrl_done  = '0;
    warp_init  = '0;
    part_flush = '0;
  endtask

  // Drive a launch for one cycle, called just after a falling edge
  task automatic start_warp(input int slot, input int part, input logic [31:0] pc, input int regs,
                            input bit ready_now);
    warp_init.valid           = 1'b1;
    warp_init.slot            = slot_t'(slot);
    warp_init.part            = part_t'(part);
    warp_init.pc              = pc;
    warp_init.mask            = '1;
    slot_info[slot].part      = part_t'(part);
    slot_info[slot].reg_count = RegCountW'(regs);
    slot_info[slot].launch_id = 16'(slot);
    resident[slot]            = 1;
    ready_q[slot]             = ready_now;
    ctrl_wait[slot]           = 0;
    exp_pc[slot]              = pc;
    launch_seq[slot]          = ++seq_count;
    last_issue[slot]          = cycle;
    for (int i = doneq.size() - 1; i >= 0; i--) begin
      if (doneq[i].slot == slot) doneq.delete(i);
    end
  endtask

  // Expected entry at the warp's next PC
  task automatic check_head(input int slot);
    logic [31:0] a;
    logic [63:0] w;
    trap_cause_e want_trap;
    a = exp_pc[slot];
    w = code(a);
    if (head[slot].pc !== a) begin
      fail($sformatf("slot %0d head pc %h, expected %h", slot, head[slot].pc, a));
      return;
    end
    if (line_bad(a)) begin
      want_trap = TRAP_FETCH_ERR;
    end else if (!is_branch(a) && (int'(src_a(a)) >= int'(slot_info[slot].reg_count))) begin
      want_trap = TRAP_REG_RANGE;
    end else begin
      want_trap = TRAP_NONE;
    end
    if (head[slot].trap !== want_trap) begin
      fail($sformatf(
           "slot %0d pc %h trap %s, expected %s", slot, a, head[slot].trap.name(), want_trap.name()
           ));
    end
    if (want_trap != TRAP_FETCH_ERR && head[slot].imm !== w[31:0]) begin
      fail($sformatf("slot %0d pc %h imm %h, expected %h", slot, a, head[slot].imm, w[31:0]));
    end
    if (want_trap == TRAP_NONE && head[slot].opcode !== opcode_e'(w[63:58])) begin
      fail($sformatf("slot %0d pc %h opcode %h", slot, a, head[slot].opcode));
    end
  endtask

  // Issue the head of a warp, called just after a falling edge
  task automatic issue_warp(input int slot);
    logic     [31:0] a;
    ctrl_ev_t        d;
    bit              taken;
    check_head(slot);
    a = exp_pc[slot];
    issue.valid = 1'b1;
    issue.slot = slot_t'(slot);
    issue.part = slot_info[slot].part;
    issue.inst = head[slot];
    issued[slot]++;
    total_issued++;
    last_issue[slot] = cycle;
    d.slot = slot;
    d.due = cycle + $urandom_range(1, 12);
    if (head[slot].trap == TRAP_FETCH_ERR) begin
      seen_fetch_err++;
      d.redirect = 0;
      d.pc = 0;
      exp_pc[slot] = {a[31:4], 4'h0} + 16;
    end else if (head[slot].trap != TRAP_NONE) begin
      seen_range++;
      d.redirect = 0;
      d.pc = 0;
      exp_pc[slot] = a + 8;
    end else if (head[slot].pipe == PIPE_CTRL) begin
      taken = 1'($urandom);
      if (taken) seen_taken++;
      else seen_not_taken++;
      d.redirect = 1;
      d.pc = taken ? branch_target(a) : a + 8;
      exp_pc[slot] = d.pc;
    end else begin
      exp_pc[slot] = a + 8;
    end
    if (head[slot].pipe == PIPE_CTRL) begin
      ctrl_wait[slot] = 1;
      doneq.push_back(d);
    end
  endtask

  // Buffer level expected in the cycle after a resolution
  int keep_slot;
  bit keep_valid;

  // Check the buffer was kept or flushed as the resolution asked
  task automatic check_kept();
    if (keep_slot >= 0 && head_valid[keep_slot] !== keep_valid) begin
      fail($sformatf(
           "slot %0d head_valid %b after its resolution, expected %b",
           keep_slot,
           head_valid[keep_slot],
           keep_valid
           ));
    end
    keep_slot = -1;
  endtask

  // Send due control resolutions, one a cycle
  task automatic drive_done();
    int pick;
    ctrl_done = '0;
    pick = -1;
    foreach (doneq[i]) begin
      if (pick < 0 && doneq[i].due <= cycle) pick = i;
    end
    if (pick >= 0) begin
      ctrl_done.valid = 1'b1;
      ctrl_done.slot = slot_t'(doneq[pick].slot);
      ctrl_done.redirect = doneq[pick].redirect;
      ctrl_done.pc = doneq[pick].pc;
      ctrl_wait[doneq[pick].slot] = 0;
      keep_slot = doneq[pick].slot;
      keep_valid = head_valid[keep_slot]
                && (!doneq[pick].redirect || head[keep_slot].pc == doneq[pick].pc);
      if (keep_valid) kept_count++;
      doneq.delete(pick);
    end
  endtask

  // Wait a number of falling edges with idle control inputs
  task automatic idle_cycles(input int n);
    repeat (n) begin
      @(negedge clk);
      check_kept();
      warp_init = '0;
      issue     = '0;
      drive_done();
    end
  endtask

  task automatic set_rank(input int p0, input int p1, input int p2, input int p3,
                         input logic [NumParts-1:0] in_budget = '1);
    rank.pos[0] = 2'(p0);
    rank.pos[1] = 2'(p1);
    rank.pos[2] = 2'(p2);
    rank.pos[3] = 2'(p3);
    rank.in_budget = in_budget;
  endtask

  // Reset the device while the I-cache model keeps its requests
  task automatic reset_dut(input int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    life++;
    idle_seen = 0;
    clear_warps();
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until the model holds a request of a slot
  task automatic wait_accepted(input int slot, input int limit);
    int n;
    bit found;
    n = 0;
    found = 0;
    while (!found && n < limit) begin
      idle_cycles(1);
      n++;
      foreach (outq[i]) if (pc_slot(outq[i].addr) == slot && outq[i].life == life) found = 1;
    end
    if (!found) fail($sformatf("no request of slot %0d within %0d cycles", slot, limit));
  endtask

  // Wait until a warp shows a head and check it
  task automatic wait_head(input int slot, input int limit);
    int n;
    n = 0;
    while (!head_valid[slot] && n < limit) begin
      idle_cycles(1);
      n++;
    end
    if (!head_valid[slot]) fail($sformatf("slot %0d has no head after %0d cycles", slot, limit));
    else check_head(slot);
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  // A response from before a reset must not fill a request made after it
  task automatic test_stale_after_reset();
    logic [31:0] old_pc;
    logic [31:0] new_pc;
    logic [ 5:0] old_tag;
    int          stale_before;

    $display("tb_ksc_fetch: stale response after reset");
    hold_slots = '1;
    old_pc = make_pc(0, 0, 1, 'h100);
    @(negedge clk);
    start_warp(0, 0, old_pc, 64, 1);
    wait_accepted(0, 50);
    old_tag = outq[0].tag;

    // Reset with the old request still in the I-cache
    stale_before = stale_delivered;
    reset_dut(3);

    // Launch again in the first cycle after reset, at another PC
    new_pc = make_pc(0, 0, 2, 'h240);
    start_warp(0, 0, new_pc, 64, 1);
    for (int n = 0; n < 30; n++) begin
      idle_cycles(1);
      if (icache_req_valid) fail("request sent while a stale response is outstanding");
    end

    // Let the stale response return; it must be dropped
    hold_slots = '0;
    for (int n = 0; n < 40 && stale_delivered == stale_before; n++) idle_cycles(1);
    if (stale_delivered != stale_before + 1) fail("stale response was not delivered");

    // The new request reuses the stale tag and gets the new code
    for (int n = 0; n < 40 && !icache_req_valid; n++) idle_cycles(1);
    if (!icache_req_valid) fail("no request after the I-cache became idle");
    else if (icache_req.tag != old_tag)
      fail($sformatf("new tag %0d, expected reuse of %0d", icache_req.tag, old_tag));
    wait_head(0, 60);
    $display("tb_ksc_fetch: stale tag %0d dropped, reused for pc %h", old_tag, new_pc);
  endtask

  // A slow response across an exit and a relaunch of its slot
  task automatic test_slow_across_relaunch();
    logic [31:0] pc0;
    int          n;

    $display("tb_ksc_fetch: slow response across exit and relaunch");
    reset_dut(2);
    idle_cycles(5);

    // Exit with the fetch in flight; the slot stays busy until the response
    hold_slots = 1 << 5;
    pc0 = make_pc(1, 5, 1, 'h80);
    start_warp(5, 1, pc0, 64, 1);
    wait_accepted(5, 50);
    ready_q[5] = 0;
    for (n = 0; n < 120; n++) begin
      idle_cycles(1);
      if (!fetch_busy[5]) fail("fetch_busy fell with a response outstanding");
      if (!part_busy[1]) fail("part_busy fell with a response outstanding");
    end
    hold_slots = 0;
    for (n = 0; n < 40 && fetch_busy[5]; n++) idle_cycles(1);
    if (fetch_busy[5]) fail("fetch_busy stuck after the slow response");
    if (part_busy[1]) fail("part_busy stuck after the slow response");

    // Relaunch and check the old line is gone
    @(negedge clk);
    start_warp(5, 1, make_pc(1, 5, 2, 'h318), 32, 1);
    @(negedge clk);
    warp_init = '0;
    if (head_valid[5]) fail("old line survived the relaunch");
    wait_head(5, 60);

    // Relaunch while busy, which the slot manager never does, must still drop the old line
    hold_slots = 1 << 6;
    start_warp(6, 2, make_pc(2, 6, 1, 'h400), 64, 1);
    wait_accepted(6, 50);
    idle_cycles(10);
    start_warp(6, 2, make_pc(2, 6, 2, 'h508), 64, 1);
    for (n = 0; n < 60; n++) begin
      idle_cycles(1);
      if (!fetch_busy[6]) fail("fetch_busy fell before the old response");
      if (head_valid[6]) fail("head appeared before the old response returned");
    end
    hold_slots = 0;
    wait_head(6, 80);

    // Exit while a control instruction is unresolved; the relaunch must fetch again
    begin
      bit waiting;
      waiting = 0;
      for (n = 0; n < 400 && !waiting; n++) begin
        wait_head(6, 80);
        @(negedge clk);
        check_kept();
        warp_init = '0;
        waiting   = (head[6].pipe == PIPE_CTRL);
        issue_warp(6);
        drive_done();
        idle_cycles(1);
      end
      if (!waiting) fail("no control instruction reached slot 6");
      for (int i = doneq.size() - 1; i >= 0; i--) begin
        if (doneq[i].slot == 6) doneq.delete(i);
      end
      ready_q[6] = 0;
      idle_cycles(3);
      start_warp(6, 2, make_pc(2, 6, 3, 'h600), 64, 1);
      wait_head(6, 80);
    end
    ready_q[5] = 0;
    ready_q[6] = 0;
    idle_cycles(40);
  endtask

  // A partition flush empties buffers and holds busy tags until their responses
  task automatic test_part_flush();
    int n;

    $display("tb_ksc_fetch: partition flush");
    reset_dut(2);
    idle_cycles(5);
    start_warp(8, 0, make_pc(0, 8, 1, 'h10), 64, 1);
    idle_cycles(1);
    start_warp(9, 2, make_pc(2, 9, 1, 'h20), 64, 1);
    idle_cycles(1);
    hold_slots = 1 << 10;
    start_warp(10, 2, make_pc(2, 10, 1, 'h30), 64, 1);
    wait_accepted(10, 50);
    for (n = 0; n < 50 && !(head_valid[8] && head_valid[9]); n++) idle_cycles(1);
    if (!(head_valid[8] && head_valid[9])) fail("buffers did not fill before the flush");

    // Flush partition 2
    @(negedge clk);
    part_flush = 4'b0100;
    for (n = 0; n < 30; n++) begin
      idle_cycles(1);
      if (head_valid[9] || head_valid[10]) fail("flushed partition still shows a head");
      if (!head_valid[8]) fail("flush of partition 2 emptied partition 0");
      if (!part_busy[2]) fail("part_busy fell with a tag in flight");
      if (icache_req_valid && pc_part(icache_req.addr) == 2) fail("flushed partition fetches");
    end
    hold_slots = 0;
    for (n = 0; n < 40 && part_busy[2]; n++) begin
      idle_cycles(1);
      if (head_valid[10]) fail("flushed response entered the buffer");
    end
    if (part_busy[2]) fail("part_busy stuck after the flush");
    idle_cycles(5);
    if (head_valid[10]) fail("flushed response entered the buffer");

    // Partition 0 keeps fetching behind a higher-ranked partition under flush
    set_rank(1, 2, 0, 3);
    idle_cycles(2);
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      warp_init = '0;
      issue_warp(8);
      idle_cycles(1);
      wait_head(8, 60);
    end
    set_rank(0, 1, 2, 3);

    // End the flush and launch again
    part_flush  = '0;
    ready_q[9]  = 0;
    ready_q[10] = 0;
    @(negedge clk);
    start_warp(9, 2, make_pc(2, 9, 2, 'h48), 64, 1);
    wait_head(9, 60);
    check_head(8);

    // A one-cycle flush drops the line in flight, so the warp fetches it again
    hold_slots = 1 << 11;
    start_warp(11, 3, make_pc(3, 11, 1, 'h58), 64, 1);
    wait_accepted(11, 50);
    n = accepted;
    @(negedge clk);
    part_flush = 4'b1000;
    @(negedge clk);
    part_flush = '0;
    hold_slots = 0;
    wait_head(11, 80);
    if (accepted != n + 1)
      fail($sformatf("%0d requests after a short flush, expected 1", accepted - n));
    ready_q[8]  = 0;
    ready_q[9]  = 0;
    ready_q[11] = 0;
    idle_cycles(40);
  endtask

  // Requests leave in partition rank order, then oldest first
  // A want registered in the cycle before a flush or an exit must not load a request
  task automatic late_cancel(input int slot, input int part, input bit by_flush);
    // Hold the request register with a warp of partition 0
    @(posedge clk);
    ready_force = 0;
    @(negedge clk);
    start_warp(13, 0, make_pc(0, 13, slot, 'h60), 64, 1);
    idle_cycles(4);
    if (!icache_req_valid) fail("request of slot 13 not presented");

    // Let the other warp want a fetch behind it
    start_warp(slot, part, make_pc(part, slot, 1, 'h70), 64, 1);
    idle_cycles(4);

    // Free the register in the cycle the warp is flushed or exits
    accept_log.delete();
    @(posedge clk);
    ready_force = 1;
    @(negedge clk);
    if (by_flush) part_flush = 4'(1 << part);
    else ready_q[slot] = 0;
    idle_cycles(10);
    foreach (accept_log[i]) begin
      if (accept_log[i] == slot)
        fail($sformatf("slot %0d fetched in the cycle it was stopped", slot));
    end
    if (accept_log.size() == 0 || accept_log[0] != 13) fail("slot 13 request not accepted");
    @(posedge clk);
    ready_force = -1;
    part_flush = '0;
    ready_q[slot] = 0;
    ready_q[13] = 0;
    hold_slots = 0;
    idle_cycles(60);
    hold_slots = '1;
  endtask

  task automatic test_late_cancel();
    $display("tb_ksc_fetch: flush and exit in the cycle the request register frees");
    reset_dut(2);
    idle_cycles(5);
    hold_slots = '1;
    late_cancel(12, 2, 1);
    late_cancel(14, 1, 0);
    hold_slots = 0;
  endtask

  // Let eight warps want a fetch in the same cycle and compare the order of their requests
  task automatic run_arbitration(input int pos[NumParts], input logic [NumParts-1:0] in_budget,
                                 input int order[8]);
    // Launch order runs against slot number inside each partition
    int slots[8] = '{12, 15, 20, 9, 7, 1, 4, 3};
    int parts[8] = '{2, 1, 0, 3, 2, 0, 3, 1};
    int got  [$];
    int n;

    reset_dut(2);
    idle_cycles(5);
    set_rank(pos[0], pos[1], pos[2], pos[3], in_budget);
    hold_slots = '1;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      start_warp(slots[i], parts[i], make_pc(parts[i], slots[i], 1, 'h100 + 16 * i), 64, 0);
    end
    idle_cycles(2);

    accept_log.delete();
    req_ready_pct = 100;
    for (int i = 0; i < 8; i++) ready_q[slots[i]] = 1;
    for (n = 0; n < 100 && accept_log.size() < 8; n++) idle_cycles(1);
    got = accept_log;
    for (int i = 0; i < 8; i++) begin
      if (i >= got.size() || got[i] != order[i]) begin
        fail($sformatf(
             "request %0d from slot %0d, expected slot %0d",
             i,
             (i < got.size()) ? got[i] : -1,
             order[i]
             ));
      end
    end
    $display("tb_ksc_fetch: order %p", got);
    req_ready_pct = 80;
    hold_slots = 0;
    for (int i = 0; i < 8; i++) ready_q[slots[i]] = 0;
    idle_cycles(60);
    set_rank(0, 1, 2, 3);
  endtask

  task automatic test_arbitration();
    $display("tb_ksc_fetch: arbitration order");
    // Rank: partition 2 first, then 0, 3 and 1; launch order breaks ties
    run_arbitration('{1, 3, 0, 2}, '1, '{12, 7, 20, 1, 9, 4, 15, 3});

    // Partitions 1 and 3 rank first but are past their budget, so they come after 0 and 2
    $display("tb_ksc_fetch: arbitration order with partitions 1 and 3 past their budget");
    run_arbitration('{2, 0, 3, 1}, 4'b0101, '{20, 1, 12, 7, 15, 3, 9, 4});
  endtask

  // ------------------------------------------------------------------
  // Random traffic
  // ------------------------------------------------------------------

  task automatic test_random();
    int cand [$];
    int slot;
    int part;

    $display("tb_ksc_fetch: random traffic, %0d warps, %0d cycles", RandomWarps, RandomCycles);
    reset_dut(2);
    errors_on = 1;
    lat_min = 1;
    lat_max = 30;
    req_ready_pct = 70;
    for (int c = 0; c < RandomCycles; c++) begin
      @(negedge clk);
      check_kept();
      warp_init = '0;
      issue = '0;

      // Reset in mid-traffic
      if (c == ResetAt0 || c == ResetAt1) begin
        $display("tb_ksc_fetch: reset in mid-traffic at cycle %0d, %0d requests in the model",
                 cycle, outq.size());
        lat_max = 60;
        reset_dut(2);
        lat_max = 30;
      end

      // Change the partition rank now and then
      if ($urandom_range(0, 99) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: set_rank(0, 1, 2, 3, 4'($urandom));
          1: set_rank(3, 2, 1, 0, 4'($urandom));
          2: set_rank(2, 0, 3, 1, 4'($urandom));
          default: set_rank(1, 3, 0, 2, 4'($urandom));
        endcase
      end

      // Launch one warp whose slot is free and idle
      for (int s = 0; s < RandomWarps; s++) begin
        if (!resident[s] && cycle >= relaunch_at[s] && !fetch_busy[s]) begin
          part = s % NumParts;
          gen[s]++;
          start_warp(s, part, make_pc(part, s, gen[s], 8 * $urandom_range(0, 4095)),
                     ($urandom_range(0, 1) == 0) ? 32 : 64, 1'($urandom_range(0, 1)));
          break;
        end
      end

      // Raise a late ready
      for (int s = 0; s < RandomWarps; s++) begin
        if (resident[s] && !ready_q[s] && !(warp_init.valid && warp_init.slot == slot_t'(s))) begin
          ready_q[s] = 1;
        end
      end

      // Exit a warp now and then
      if ($urandom_range(0, 199) == 0) begin
        slot = $urandom_range(0, RandomWarps - 1);
        if (resident[slot] && ready_q[slot]) begin
          resident[slot] = 0;
          ready_q[slot] = 0;
          relaunch_at[slot] = cycle + $urandom_range(1, 80);
          for (int i = doneq.size() - 1; i >= 0; i--) begin
            if (doneq[i].slot == slot) doneq.delete(i);
          end
        end
      end

      // Issue one ready head
      cand.delete();
      for (int s = 0; s < RandomWarps; s++) begin
        if (resident[s] && ready_q[s] && head_valid[s] && !ctrl_wait[s]
            && !(warp_init.valid && warp_init.slot == slot_t'(s))) begin
          cand.push_back(s);
        end
      end
      if (cand.size() > 0 && $urandom_range(0, 9) < 8) begin
        issue_warp(cand[$urandom_range(0, cand.size()-1)]);
      end

      drive_done();

      // Watch for a warp that stops making progress
      for (int s = 0; s < RandomWarps; s++) begin
        if (resident[s] && ready_q[s] && cycle - last_issue[s] > StallLimit) begin
          fail($sformatf("slot %0d issued nothing for %0d cycles", s, StallLimit));
          last_issue[s] = cycle;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  initial begin
    cycle = 0;
    errors = 0;
    keep_slot = -1;
    kept_count = 0;
    life = 0;
    seq_count = 0;
    total_issued = 0;
    errors_on = 0;
    presenting = 0;
    lat_min = 2;
    lat_max = 12;
    req_ready_pct = 80;
    hold_slots = 0;
    ready_force = -1;
    delivered = 0;
    stale_delivered = 0;
    accepted = 0;
    idle_seen = 0;
    budget_loads = 0;
    budget_waits = 0;
    req_held = 0;
    want_seen = '{default: '0};
    budget_seen = '{default: '0};
    slot_info = '0;
    for (int s = 0; s < NumSlots; s++) gen[s] = 0;
    set_rank(0, 1, 2, 3);
    clear_warps();
    icache_req_ready = 1'b0;
    icache_rsp_valid = 1'b0;
    icache_rsp = '0;
    icache_idle = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_stale_after_reset();
    test_slow_across_relaunch();
    test_part_flush();
    test_late_cancel();
    test_arbitration();
    test_random();

    $display("tb_ksc_fetch: %0d issued, %0d requests, %0d responses (%0d stale)", total_issued,
             accepted, delivered, stale_delivered);
    $display("tb_ksc_fetch: fetch errors %0d, range traps %0d, taken %0d, not taken %0d, kept %0d",
             seen_fetch_err, seen_range, seen_taken, seen_not_taken, kept_count);
    for (int s = 0; s < RandomWarps; s++) begin
      if (issued[s] == 0) fail($sformatf("slot %0d never issued in the random phase", s));
    end
    if (stale_delivered < 2) fail("the mid-traffic resets left no stale response to drop");
    if (seen_fetch_err == 0 || seen_range == 0 || seen_taken == 0 || seen_not_taken == 0
        || kept_count == 0) begin
      fail("a control or trap case was never exercised");
    end
    $display("tb_ksc_fetch: %0d next-head checks, %0d after a pop", next_checks, pop_checks);
    $display("tb_ksc_fetch: %0d requests of partitions past their budget checked against waiting in-budget warps",
             budget_loads);
    if (budget_loads < 100) fail("too few requests of partitions past their budget were checked");
    if (pop_checks == 0) fail("no next head after a pop was checked");
    if (errors != 0) $fatal(1, "tb_ksc_fetch: FAIL, %0d errors", errors);
    $display("tb_ksc_fetch: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $fatal(1, "tb_ksc_fetch: watchdog expired");
  end

endmodule
