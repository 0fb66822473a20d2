// Divergence unit testbench

module tb_ksc_divergence;
  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned MaxProg = 4096;
  localparam logic [PcW-1:0] CodeBase = 32'h0000_4000;
  localparam real MinRate = 0.9;

  logic                        clk;
  logic                        rst_n;

  warp_init_t                  warp_init;
  slot_info_t   [NumSlots-1:0] slot_info;
  rank_t                       rank;
  ctrl_in_t                    ctrl_in;
  ctrl_done_t                  ctrl_done;
  retire_t                     retire;
  mask_t        [NumSlots-1:0] active_mask;
  logic         [NumSlots-1:0] warp_exited;
  bar_arrive_t                 bar_arrive;
  logic         [NumSlots-1:0] bar_release;
  mask_inject_t                mask_inject;
  logic         [NumParts-1:0] part_flush;
  fault_evt_t                  exec_fault;
  fault_evt_t   [NumParts-1:0] fault;

  ksc_divergence dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .warp_init_i  (warp_init),
    .slot_info_i  (slot_info),
    .rank_i       (rank),
    .ctrl_in_i    (ctrl_in),
    .ctrl_done_o  (ctrl_done),
    .retire_o     (retire),
    .active_mask_o(active_mask),
    .warp_exited_o(warp_exited),
    .bar_arrive_o (bar_arrive),
    .bar_release_i(bar_release),
    .mask_inject_i(mask_inject),
    .part_flush_i (part_flush),
    .exec_fault_o (exec_fault),
    .fault_o      (fault)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cyc;

  task automatic check(bit cond, string msg);
    if (!cond) begin
      $error("%s", msg);
      errors++;
    end
  endtask

  // ------------------------------------------------------------------
  // Programs: control instructions with a per-lane guard
  // ------------------------------------------------------------------

  typedef struct {
    opcode_e op;
    int      target;
    mask_t   guard;
  } prog_op_t;

  prog_op_t prog[NumSlots][MaxProg];
  int prog_len[NumSlots];

  function automatic int emit(int s, opcode_e op, mask_t guard, int target = 0);
    prog[s][prog_len[s]].op = op;
    prog[s][prog_len[s]].guard = guard;
    prog[s][prog_len[s]].target = target;
    prog_len[s]++;
    return prog_len[s] - 1;
  endfunction

  // Pick the leaf of a nested program: nothing, an exit or a barrier
  function automatic opcode_e leaf_op(bit exits, int bar_rate);
    if (exits && $urandom_range(1, 0) == 1) return OP_EXIT;
    if (bar_rate != 0 && $urandom_range(bar_rate - 1, 0) == 0) return OP_BAR;
    return OP_NOP;
  endfunction

  // Nested if/else on both sides; lane k takes the not-taken side at level k
  function automatic void gen_nested(int s, int level, int levels, bit random_guard,
                                     bit exits = random_guard, int bar_rate = 0);
    int ssy;
    int bra;
    mask_t guard;
    if (level == levels) begin
      void'(emit(s, leaf_op(exits, bar_rate), mask_t'($urandom())));
      return;
    end
    guard = random_guard ? mask_t'($urandom()) : ~(mask_t'(1) << level);
    ssy   = emit(s, OP_SSY, '1);
    bra   = emit(s, OP_BRA, guard);
    gen_nested(s, level + 1, levels, random_guard, exits, bar_rate);
    void'(emit(s, OP_SYNC, '1));
    prog[s][bra].target = prog_len[s];
    gen_nested(s, level + 1, levels, random_guard, exits, bar_rate);
    void'(emit(s, OP_SYNC, '1));
    prog[s][ssy].target = prog_len[s];
  endfunction

  // Binary tree where every leaf is one thread that exits
  function automatic void gen_exit_tree(int s, int level);
    int ssy;
    int bra;
    if (level == LaneW) begin
      void'(emit(s, OP_EXIT, '1));
      return;
    end
    ssy = emit(s, OP_SSY, '1);
    bra = emit(s, OP_BRA, lane_bit_mask(LaneW - 1 - level));
    gen_exit_tree(s, level + 1);
    void'(emit(s, OP_SYNC, '1));
    prog[s][bra].target = prog_len[s];
    gen_exit_tree(s, level + 1);
    void'(emit(s, OP_SYNC, '1));
    prog[s][ssy].target = prog_len[s];
  endfunction

  // Lanes whose number has bit b set
  function automatic mask_t lane_bit_mask(int b);
    mask_t m;
    for (int l = 0; l < WarpSize; l++) m[l] = (l >> b) & 1;
    return m;
  endfunction

  // ------------------------------------------------------------------
  // Reference model of one warp, written from the instruction set
  // ------------------------------------------------------------------

  mask_t m_active [NumSlots];
  mask_t m_launch [NumSlots];
  mask_t m_exited [NumSlots];
  int    m_depth [NumSlots];
  int    m_max_depth [NumSlots];
  bit    m_single_at_top [NumSlots];
  bit    m_kind_div [NumSlots][StackDepth];
  int    m_pc [NumSlots][StackDepth];
  mask_t m_mask [NumSlots][StackDepth];
  bit    m_flip [NumSlots][StackDepth];
  bit    m_reported [NumSlots];
  bit    m_stack_injected [NumSlots];
  int    readbacks_expected;
  int    m_seq [NumSlots];

  // Model statistics
  int    pops_single;
  int    pops_multi;
  int    parity_expected [NumParts];

  // Saved warp state, restored when the unit kills an instruction
  mask_t save_active [NumSlots];
  mask_t save_exited [NumSlots];
  int    save_depth [NumSlots];

  typedef struct {
    trap_cause_e cause;
    bit          redirect;
    int          pc;
  } outcome_t;

  // Pop until a non-empty entry; trap with underflow when the stack runs out and with a fault at
  // an entry whose parity was flipped
  function automatic outcome_t model_pop(int s, mask_t exited_new);
    outcome_t o;
    int depth;
    int visited;
    depth   = m_depth[s];
    visited = 0;
    while (depth > 0) begin
      depth--;
      visited++;
      if (m_flip[s][depth]) begin
        o.cause = TRAP_FAULT;
        o.redirect = 1'b0;
        o.pc = 0;
        parity_expected[slot_info[s].part]++;
        return o;
      end
      if ((m_mask[s][depth] & ~exited_new) != '0) begin
        m_depth[s] = depth;
        m_active[s] = m_mask[s][depth] & ~exited_new;
        m_exited[s] = exited_new;
        o.cause = TRAP_NONE;
        o.redirect = 1'b1;
        o.pc = m_pc[s][depth];
        if (visited == 1) pops_single++;
        else pops_multi++;
        return o;
      end
    end
    o.cause = TRAP_STACK_UNF;
    o.redirect = 1'b0;
    o.pc = 0;
    return o;
  endfunction

  function automatic void model_push(int s, bit div, int pc, mask_t mask);
    m_kind_div[s][m_depth[s]] = div;
    m_pc[s][m_depth[s]] = pc;
    m_mask[s][m_depth[s]] = mask;
    m_flip[s][m_depth[s]] = 1'b0;
    m_depth[s]++;
    if (m_depth[s] > m_max_depth[s]) m_max_depth[s] = m_depth[s];
  endfunction

  function automatic outcome_t model_exec(int s, opcode_e op, int pc, int target, mask_t exec);
    outcome_t o;
    mask_t a;
    a = m_active[s];
    o.cause = TRAP_NONE;
    o.redirect = 1'b1;
    o.pc = pc + 8;
    case (op)
      OP_SSY: begin
        if (m_depth[s] == StackDepth) begin
          o.cause = TRAP_STACK_OVF;
          o.redirect = 1'b0;
        end else begin
          model_push(s, 1'b0, target, a);
        end
      end
      OP_BRA: begin
        if (exec == a) begin
          o.pc = target;
        end else if (exec == '0) begin
          o.pc = pc + 8;
        end else if (m_depth[s] == StackDepth) begin
          o.cause = TRAP_STACK_OVF;
          o.redirect = 1'b0;
        end else begin
          model_push(s, 1'b1, pc + 8, a & ~exec);
          m_active[s] = exec;
          o.pc = target;
        end
      end
      OP_SYNC: o = model_pop(s, m_exited[s]);
      OP_EXIT: begin
        if (exec != '0) begin
          if ((a & ~exec) != '0) begin
            m_active[s] = a & ~exec;
            m_exited[s] = m_exited[s] | exec;
          end else if ((m_exited[s] | exec) == m_launch[s]) begin
            m_active[s] = '0;
            m_exited[s] = m_launch[s];
            o.redirect  = 1'b0;
          end else begin
            o = model_pop(s, m_exited[s] | exec);
          end
        end
      end
      default: o.redirect = 1'b0;
    endcase
    return o;
  endfunction

  // ------------------------------------------------------------------
  // Port driver and monitor
  // ------------------------------------------------------------------

  ctrl_in_t send_q[$];
  ctrl_done_t done_seen[NumSlots][$];
  retire_t retire_seen[NumSlots][$];
  int retire_cycle[NumSlots][$];
  int done_cycle[NumSlots][$];
  mask_t active_at_done[NumSlots][$];
  bit exited_at_done[NumSlots][$];
  mask_t last_active[NumSlots];
  bit last_exited[NumSlots];
  int sent_cycle[NumSlots];
  int last_retire_cycle[NumSlots];
  fault_evt_t faults_seen[$];
  int fault_cycle[$];
  bar_arrive_t arrivals[$];
  slot_t retire_order[$];
  logic [NumParts-1:0] flush_log[int];
  int retire_count;
  bit auto_release;
  int release_due[NumSlots];
  int inject_rate;
  bit inject_busy;
  bit rank_rotate;

  // Send one queued control instruction per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_in <= '0;
    end else if (send_q.size() > 0) begin
      ctrl_in_t c;
      c = send_q.pop_front();
      sent_cycle[c.meta.slot] = cyc;
      ctrl_in <= c;
    end else begin
      ctrl_in <= '0;
    end
  end

  // Record every output event with the state seen alongside it
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      flush_log[cyc] = part_flush;
      if (ctrl_done.valid) begin
        done_seen[ctrl_done.slot].push_back(ctrl_done);
        done_cycle[ctrl_done.slot].push_back(cyc);
        active_at_done[ctrl_done.slot].push_back(active_mask[ctrl_done.slot]);
        exited_at_done[ctrl_done.slot].push_back(warp_exited[ctrl_done.slot]);
      end
      if (retire.valid) begin
        retire_seen[retire.slot].push_back(retire);
        retire_cycle[retire.slot].push_back(cyc);
        retire_order.push_back(retire.slot);
        retire_count++;
      end
      if (exec_fault.valid) begin
        faults_seen.push_back(exec_fault);
        fault_cycle.push_back(cyc);
      end
      for (int p = 0; p < NumParts; p++) begin
        if (fault[p].valid) begin
          if (fault[p].part != part_t'(p) || fault[p].fault != FAULT_MASK_PARITY) begin
            $error("fault lane %0d carried partition %0d class %0d", p, fault[p].part,
                   fault[p].fault);
            errors++;
          end
          faults_seen.push_back(fault[p]);
          fault_cycle.push_back(cyc);
        end
      end
      if (bar_arrive.valid) begin
        arrivals.push_back(bar_arrive);
        if (auto_release) release_due[bar_arrive.slot] = cyc + $urandom_range(6, 1);
      end
    end
  end

  // Rotate the partition rank every 32 cycles, as the scheduler rotates partitions of equal
  // priority
  always @(negedge clk) begin
    if (rank_rotate && (cyc % 32) == 0) begin
      for (int p = 0; p < NumParts; p++) rank.pos[p] = rank.pos[p] + 1'b1;
    end
  end

  // Release each barrier waiter a few cycles after it arrives
  always @(negedge clk) begin
    if (auto_release) begin
      bar_release = '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (release_due[s] >= 0 && release_due[s] <= cyc) begin
          bar_release[s] = 1'b1;
          release_due[s] = -1;
        end
      end
    end
  end

  task automatic do_reset();
    rst_n = 1'b0;
    warp_init = '0;
    bar_release = '0;
    mask_inject = '0;
    part_flush = '0;
    auto_release = 1'b0;
    inject_rate = 0;
    inject_busy = 1'b0;
    rank_rotate = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      rank.pos[p] = PartW'(p);
      parity_expected[p] = 0;
    end
    rank.in_budget = '1;
    watch_reports = 1'b0;
    send_q.delete();
    faults_seen.delete();
    fault_cycle.delete();
    arrivals.delete();
    retire_order.delete();
    flush_log.delete();
    pops_single = 0;
    pops_multi  = 0;
    for (int s = 0; s < NumSlots; s++) begin
      done_seen[s].delete();
      retire_seen[s].delete();
      retire_cycle[s].delete();
      done_cycle[s].delete();
      active_at_done[s].delete();
      exited_at_done[s].delete();
      prog_len[s] = 0;
      release_due[s] = -1;
      slot_info[s] = '0;
      slot_info[s].launch_id = LaunchIdW'(16'h100 + s);
      slot_info[s].part = part_t'(s % NumParts);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Launch a warp into a slot, one per call
  task automatic launch(int s, mask_t mask);
    warp_init.valid = 1'b1;
    warp_init.slot = slot_t'(s);
    warp_init.part = slot_info[s].part;
    warp_init.pc = CodeBase;
    warp_init.mask = mask;
    @(negedge clk);
    warp_init = '0;
    m_active[s] = mask;
    m_launch[s] = mask;
    m_exited[s] = '0;
    m_depth[s] = 0;
    m_max_depth[s] = 0;
    m_single_at_top[s] = 1'b0;
    m_reported[s] = 1'b0;
    m_stack_injected[s] = 1'b0;
    for (int e = 0; e < StackDepth; e++) m_flip[s][e] = 1'b0;
    m_seq[s] = 0;
    @(negedge clk);
    check(active_mask[s] == mask && !warp_exited[s], $sformatf("slot %0d: launch state wrong", s));
  endtask

  // Send one control instruction and return its done and retire
  task automatic send_ctrl(int s, opcode_e op, int pc, int target, mask_t exec, trap_cause_e trap,
                           output ctrl_done_t done, output retire_t ret,
                           input bit expect_done = 1'b1);
    ctrl_in_t c;
    int wait_cycles;
    c = '0;
    c.valid = 1'b1;
    c.meta.slot = slot_t'(s);
    c.meta.part = slot_info[s].part;
    c.meta.seq = SeqW'(m_seq[s]);
    c.meta.pc = PcW'(pc);
    c.meta.reclaimed = m_seq[s][0];
    c.meta.trap = trap;
    c.opcode = op;
    c.imm = ImmW'(target);
    c.exec = exec;
    c.active = m_active[s];
    m_seq[s]++;
    send_q.push_back(c);
    wait_cycles = 0;
    while (retire_seen[s].size() == 0 || (expect_done && done_seen[s].size() == 0)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) begin
        $error("slot %0d: no completion for pc %h", s, pc);
        errors++;
        done = '0;
        ret  = '0;
        return;
      end
    end
    ret = retire_seen[s].pop_front();
    last_retire_cycle[s] = retire_cycle[s].pop_front();
    done = '0;
    if (expect_done) begin
      done = done_seen[s].pop_front();
      last_active[s] = active_at_done[s].pop_front();
      last_exited[s] = exited_at_done[s].pop_front();
    end

    // Check the retire fields that travel with the instruction
    check(
        ret.part == c.meta.part && ret.seq == c.meta.seq && ret.pc == c.meta.pc &&
          ret.reclaimed == c.meta.reclaimed && ret.launch_id == slot_info[s].launch_id &&
          ret.sig == '0,
        $sformatf("slot %0d pc %h: retire fields wrong", s, pc));
  endtask

  // Flush of a partition over a span of cycles: 0 never high, 1 high in part, 2 high throughout
  function automatic int flush_over(part_t part, int first, int last);
    int high;
    high = 0;
    for (int k = first; k <= last; k++) begin
      if (flush_log.exists(k) && flush_log[k][part]) high++;
    end
    if (high == 0) return 0;
    return (high == last - first + 1) ? 2 : 1;
  endfunction

  // Flip the active-mask parity or a stack entry's parity of an idle warp
  task automatic inject_random(int s);
    int first_fault;
    int pulse_cycle;
    bit readback = 1'b0;
    while (inject_busy) @(negedge clk);
    inject_busy = 1'b1;
    first_fault = faults_seen.size();
    pulse_cycle = cyc;
    mask_inject = '0;
    mask_inject.valid = 1'b1;
    mask_inject.slot = slot_t'(s);
    if ($urandom_range(1, 0) == 1) begin
      if (!m_reported[s]) begin
        m_reported[s] = 1'b1;
        parity_expected[slot_info[s].part]++;
      end
    end else begin
      mask_inject.on_stack = 1'b1;
      mask_inject.entry = 4'($urandom_range(StackDepth - 1, 0));
      m_stack_injected[s] = 1'b1;
      m_flip[s][mask_inject.entry] = !m_flip[s][mask_inject.entry];

      // The entry is read back at once, and a bad one below the stack depth is reported
      if (m_flip[s][mask_inject.entry] && mask_inject.entry < m_depth[s]) begin
        parity_expected[slot_info[s].part]++;
        readbacks_expected++;
        readback = 1'b1;
      end
    end
    @(negedge clk);
    mask_inject = '0;
    inject_busy = 1'b0;

    // Let the report go out before the warp's next update rewrites the parity
    repeat (4) @(negedge clk);

    // Find the read-back report three cycles after the pulse, on the partition's own lane
    if (readback) begin
      bit found = 1'b0;
      for (int i = first_fault; i < faults_seen.size(); i++)
        if (faults_seen[i].part == slot_info[s].part && fault_cycle[i] - pulse_cycle == 3)
          found = 1'b1;
      check(found, $sformatf("slot %0d: stack-entry read-back under load not reported 3 cycles after the injection",
                             s));
    end
  endtask

  // Run a program on one warp with the model alongside; returns the final cause
  task automatic run_prog(int s, output trap_cause_e final_cause, output int final_pc);
    int idx;
    int steps;
    idx = 0;
    steps = 0;
    final_cause = TRAP_NONE;
    final_pc = -1;
    while (idx < prog_len[s] && steps < 20000) begin
      prog_op_t p;
      int pc;
      int target_pc;
      mask_t exec;
      outcome_t exp;
      ctrl_done_t done;
      retire_t ret;
      mask_t act_seen;
      bit exited_seen;
      int flushed;
      p = prog[s][idx];
      pc = int'(CodeBase) + idx * 8;
      target_pc = int'(CodeBase) + p.target * 8;
      steps++;
      if (p.op == OP_NOP) begin
        idx++;
        continue;
      end
      if (inject_rate != 0 && $urandom_range(inject_rate - 1, 0) == 0) inject_random(s);
      exec = m_active[s] & p.guard;
      save_active[s] = m_active[s];
      save_exited[s] = m_exited[s];
      save_depth[s] = m_depth[s];
      exp = model_exec(s, p.op, pc, target_pc, exec);
      send_ctrl(s, p.op, pc, target_pc, exec, TRAP_NONE, done, ret);
      act_seen = last_active[s];
      exited_seen = last_exited[s];
      flushed = flush_over(slot_info[s].part, sent_cycle[s], last_retire_cycle[s]);

      // Check a kill against the flush seen while the instruction was in the unit
      if (ret.cause == TRAP_KILLED) begin
        check(flushed != 0, $sformatf("slot %0d pc %h: killed without a flush", s, pc));
        check(!done.redirect, $sformatf("slot %0d pc %h: killed instruction redirects", s, pc));
        m_active[s] = save_active[s];
        m_exited[s] = save_exited[s];
        m_depth[s]  = save_depth[s];
        if (exp.cause == TRAP_FAULT) parity_expected[slot_info[s].part]--;
        check(act_seen == m_active[s], $sformatf("slot %0d pc %h: kill changed the mask", s, pc));
        final_cause = TRAP_KILLED;
        final_pc = pc;
        return;
      end
      check(flushed != 2, $sformatf("slot %0d pc %h: not killed under a flush", s, pc));

      if (ret.cause != exp.cause || done.redirect != exp.redirect ||
          (exp.redirect && int'(done.pc) != exp.pc)) begin
        $error("slot %0d pc %h %s: got cause %0d redirect %0d pc %h, expected %0d %0d %h", s, pc,
               p.op.name(), ret.cause, done.redirect, done.pc, exp.cause, exp.redirect, exp.pc);
        errors++;
        return;
      end
      if (act_seen != m_active[s] || exited_seen != (m_exited[s] == m_launch[s])) begin
        $error("slot %0d pc %h: active %h exited %0d, expected %h %0d", s, pc, act_seen,
               exited_seen, m_active[s], m_exited[s] == m_launch[s]);
        errors++;
        return;
      end
      if (m_depth[s] == StackDepth && $countones(
              m_active[s]
          ) == 1 && $countones(
              m_mask[s][StackDepth-1]
          ) == 1) begin
        m_single_at_top[s] = 1'b1;
      end
      if (!exp.redirect) begin
        if (p.op == OP_BAR && exp.cause == TRAP_NONE) begin
          idx++;
          continue;
        end
        final_cause = exp.cause;
        final_pc = pc;
        return;
      end
      idx = (exp.pc - int'(CodeBase)) / 8;
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Nested if/else on both sides 16 deep, several warps at once
  task automatic test_nested();
    mask_t masks[4] = '{32'hFFFF_FFFF, 32'h0000_01FF, 32'h8000_0001, 32'h00F0_0F0F};
    $display("[div] nested if/else, 16 deep, four warps in parallel");
    do_reset();
    for (int i = 0; i < 4; i++) begin
      int s;
      s = 3 + 7 * i;
      gen_nested(s, 0, 8, i == 3);
      void'(emit(s, OP_EXIT, '1));
      launch(s, masks[i]);
    end
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int s = 3 + 7 * i;
        begin
          trap_cause_e cause;
          int pc;
          run_prog(s, cause, pc);
          check(cause == TRAP_NONE && m_exited[s] == m_launch[s], $sformatf(
                "slot %0d: nested program ended with cause %0d", s, cause));
          check(warp_exited[s], $sformatf("slot %0d: warp_exited low at the end", s));
          $display("[div]   slot %0d: launch %h, max depth %0d", s, m_launch[s], m_max_depth[s]);
        end
      join_none
    end
    wait fork;
    check(m_max_depth[3] == StackDepth && m_max_depth[10] == StackDepth,
          "nested program did not reach depth 16");
    check(m_single_at_top[10], "no single-thread masks on both sides at depth 16");
    check(faults_seen.size() == 0, $sformatf(
          "%0d faults raised by healthy nesting", faults_seen.size()));
  endtask

  // Random guards and exits on eight warps at once
  task automatic test_random();
    $display("[div] random branch and exit programs, eight warps in parallel");
    do_reset();
    for (int i = 0; i < 8; i++) begin
      int s;
      s = 4 * i + 1;
      gen_nested(s, 0, 4 + i % 5, 1'b1);
      void'(emit(s, OP_EXIT, '1));
      launch(s, (i == 0) ? '1 : mask_t'($urandom()) | 32'h1);
    end
    for (int i = 0; i < 8; i++) begin
      fork
        automatic int s = 4 * i + 1;
        begin
          trap_cause_e cause;
          int pc;
          run_prog(s, cause, pc);
          check(cause == TRAP_NONE && m_exited[s] == m_launch[s] && warp_exited[s], $sformatf(
                "slot %0d: random program ended with cause %0d", s, cause));
        end
      join_none
    end
    wait fork;
    check(faults_seen.size() == 0, "random programs raised a fault");
  endtask

  // Overflow at depth 16 by SSY and by a divergent BRA
  task automatic test_overflow();
    ctrl_done_t done;
    retire_t ret;
    trap_cause_e cause;
    int pc;
    $display("[div] stack overflow");
    do_reset();
    for (int i = 0; i < StackDepth; i++) void'(emit(5, OP_SSY, '1, 100));
    void'(emit(5, OP_SSY, '1, 100));
    launch(5, '1);
    run_prog(5, cause, pc);
    check(cause == TRAP_STACK_OVF && pc == int'(CodeBase) + StackDepth * 8, $sformatf(
          "SSY at depth 16 gave cause %0d at %h", cause, pc));

    // Check a divergent BRA at depth 16 traps too and leaves the stack intact
    send_ctrl(5, OP_BRA, 32'h9000, 32'hA000, 32'h1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_STACK_OVF && !done.redirect, "BRA at depth 16 did not overflow");
    send_ctrl(5, OP_SYNC, 32'h9008, 0, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_NONE && done.redirect && done.pc == PcW'(int'(CodeBase) + 100 * 8),
          "SYNC after overflow did not pop the top entry");
    check(faults_seen.size() == 0, "overflow raised a fault");
  endtask

  // Underflow by SYNC on an empty stack and by EXIT with threads parked nowhere
  task automatic test_underflow();
    trap_cause_e cause;
    int pc;
    int bra;
    $display("[div] stack underflow");
    do_reset();
    void'(emit(6, OP_SYNC, '1));
    launch(6, '1);
    run_prog(6, cause, pc);
    check(cause == TRAP_STACK_UNF, $sformatf("SYNC on empty stack gave cause %0d", cause));
    check(active_mask[6] == '1, "underflow changed the active mask");

    // Branch lane 0 away, then SYNC drops it without a reconvergence entry below
    bra = emit(7, OP_BRA, 32'h1);
    void'(emit(7, OP_EXIT, '1));
    prog[7][bra].target = emit(7, OP_SYNC, '1);
    launch(7, '1);
    run_prog(7, cause, pc);
    check(cause == TRAP_STACK_UNF && pc == int'(CodeBase) + 8, $sformatf(
          "EXIT of the last active threads gave cause %0d at %h", cause, pc));

    // Lane 0 is now parked nowhere; a pop whose only entry holds exited threads runs out
    prog_len[7] = 0;
    void'(emit(7, OP_SSY, '1, 8));
    void'(emit(7, OP_EXIT, '1));
    run_prog(7, cause, pc);
    check(cause == TRAP_STACK_UNF && pc == int'(CodeBase) + 8, $sformatf(
          "pop of an exited entry gave cause %0d at %h", cause, pc));
    check(m_depth[7] == 1 && active_mask[7] == 32'hFFFF_FFFE,
          "underflow after a pop changed the warp");
    check(faults_seen.size() == 0, "underflow raised a fault");
  endtask

  // 32 threads exit on 32 different paths
  task automatic test_exit_paths();
    trap_cause_e cause;
    int pc;
    $display("[div] 32 threads exiting on 32 paths, two warps");
    do_reset();
    gen_exit_tree(8, 0);
    gen_exit_tree(9, 0);
    launch(8, '1);
    launch(9, 32'hA5A5_5A5A);
    fork
      begin
        trap_cause_e c8;
        int p8;
        run_prog(8, c8, p8);
        check(c8 == TRAP_NONE && warp_exited[8] && m_exited[8] == '1, $sformatf(
              "slot 8 ended with cause %0d", c8));
      end
      begin
        run_prog(9, cause, pc);
        check(cause == TRAP_NONE && warp_exited[9], "slot 9 did not finish");
      end
    join
    check(faults_seen.size() == 0, "exits raised a fault");
    $display("[div]   both warps finished, max depth %0d", m_max_depth[8]);
  endtask

  // Pulse a stack-entry parity injection for one cycle
  task automatic pulse_stack_inject(int s, int entry);
    mask_inject = '0;
    mask_inject.valid = 1'b1;
    mask_inject.slot = slot_t'(s);
    mask_inject.on_stack = 1'b1;
    mask_inject.entry = 4'(entry);
    @(negedge clk);
    mask_inject = '0;
  endtask

  // Planted parity and subset faults
  task automatic test_faults();
    ctrl_done_t done;
    retire_t ret;
    int inject_cycle;
    $display("[div] planted mask faults");
    do_reset();
    slot_info[12].part = 2'd2;
    launch(12, '1);
    launch(13, '1);

    // Flip the active-mask parity bit of warp 12
    @(negedge clk);
    mask_inject = '0;
    mask_inject.valid = 1'b1;
    mask_inject.slot = 5'd12;
    inject_cycle = cyc;
    @(negedge clk);
    mask_inject = '0;
    repeat (4) @(negedge clk);
    check(
        faults_seen.size() == 1 && faults_seen[0].fault == FAULT_MASK_PARITY &&
          faults_seen[0].part == 2'd2 && fault_cycle[0] - inject_cycle <= 3,
        "active-mask parity error not reported once within 3 cycles");

    // Flip the parity of stack entry 1 of warp 13: the read-back reports it three cycles later, and
    // the pop traps and reports it again
    faults_seen.delete();
    fault_cycle.delete();
    send_ctrl(13, OP_SSY, 32'h100, 32'h800, '1, TRAP_NONE, done, ret);
    send_ctrl(13, OP_SSY, 32'h108, 32'h900, '1, TRAP_NONE, done, ret);
    inject_cycle = cyc;
    pulse_stack_inject(13, 1);
    repeat (5) @(negedge clk);
    check(
        faults_seen.size() == 1 && faults_seen[0].fault == FAULT_MASK_PARITY &&
          faults_seen[0].part == slot_info[13].part && fault_cycle[0] - inject_cycle == 3,
        "stack-entry read-back not reported once, three cycles after the injection");
    if (fault_cycle.size() > 0)
      $display("[div]   stack-entry read-back reported %0d cycles after the injection",
               fault_cycle[0] - inject_cycle);
    send_ctrl(13, OP_SYNC, 32'h110, 0, '1, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(ret.cause == TRAP_FAULT && !done.redirect, "pop of a bad entry did not trap");
    check(
        faults_seen.size() == 2 && faults_seen[1].fault == FAULT_MASK_PARITY &&
          faults_seen[1].part == slot_info[13].part,
        "stack parity error not reported again at the pop");

    // Flip entry 1 of a warp whose depth is 1: nothing can read it before a push, so no report
    faults_seen.delete();
    launch(16, '1);
    send_ctrl(16, OP_SSY, 32'h100, 32'h800, '1, TRAP_NONE, done, ret);
    pulse_stack_inject(16, 1);
    repeat (6) @(negedge clk);
    check(faults_seen.size() == 0, "a flip at the stack depth was reported");

    // Flip an entry that a later push rewrites: no fault
    faults_seen.delete();
    pulse_stack_inject(13, 2);
    send_ctrl(13, OP_SSY, 32'h118, 32'hA00, '1, TRAP_NONE, done, ret);
    send_ctrl(13, OP_SYNC, 32'h120, 0, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_NONE && done.pc == 32'hA00 && faults_seen.size() == 0,
          "rewritten entry still carried the injected flip");

    // A branch mask outside the active mask is a subset fault
    faults_seen.delete();
    send_ctrl(13, OP_BRA, 32'h128, 32'hB00, 32'hFFFF_FFFF, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(ret.cause == TRAP_NONE, "uniform branch trapped");
    check(faults_seen.size() == 0, "uniform branch raised a fault");
    launch(14, 32'h0000_00FF);
    send_ctrl(14, OP_BRA, 32'h130, 32'hB00, 32'h0000_0F00, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(
        ret.cause == TRAP_FAULT && faults_seen.size() == 1 && faults_seen[0].fault == FAULT_SUBSET,
        "branch outside the active mask not caught");
    check(active_mask[14] == 32'h0000_00FF, "faulting branch changed the active mask");

    // An exit mask outside the active mask is a subset fault too
    faults_seen.delete();
    send_ctrl(14, OP_EXIT, 32'h138, 0, 32'h0000_0101, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(
        ret.cause == TRAP_FAULT && !done.redirect && faults_seen.size() == 1 &&
            faults_seen[0].fault == FAULT_SUBSET,
        "exit outside the active mask not caught");
    check(active_mask[14] == 32'h0000_00FF && !warp_exited[14], "faulting exit changed the masks");
  endtask

  // Overwrite one stack entry through the RAM write port, with good parity
  logic [63:0] plant_word;
  logic [ 8:0] plant_addr;

  task automatic plant_entry(int s, int idx, bit div, int pc, mask_t mask);
    plant_word = {div, ^mask, 30'(PcW'(pc) >> 2), mask};
    plant_addr = 9'(s * StackDepth + idx);
    force dut.u_stack.wr_en_i = 1'b1;
    force dut.u_stack.wr_addr_i = plant_addr;
    force dut.u_stack.wr_data_i = plant_word;
    @(negedge clk);
    release dut.u_stack.wr_en_i;
    release dut.u_stack.wr_addr_i;
    release dut.u_stack.wr_data_i;
  endtask

  // Corrupt stack masks with good parity are caught by the subset checks
  task automatic test_planted_subset();
    ctrl_done_t done;
    retire_t ret;
    $display("[div] planted corrupt stack masks");
    do_reset();
    launch(15, 32'hFF);
    launch(16, 32'hFF);
    launch(17, 32'h0F);

    // Divergence entry overlapping the arriving threads
    send_ctrl(15, OP_BRA, 32'h100, 32'h200, 32'h0F, TRAP_NONE, done, ret);
    plant_entry(15, 0, 1'b1, 32'h108, 32'h3F);
    send_ctrl(15, OP_SYNC, 32'h200, 0, '1, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(
        ret.cause == TRAP_FAULT && faults_seen.size() == 1 &&
          faults_seen[0].fault == FAULT_SUBSET && faults_seen[0].part == slot_info[15].part,
        "overlapping divergence entry not caught");
    check(active_mask[15] == 32'h0F, "faulting pop changed the active mask");

    // Reconvergence entry that does not cover the arriving threads
    faults_seen.delete();
    send_ctrl(16, OP_SSY, 32'h100, 32'h300, '1, TRAP_NONE, done, ret);
    send_ctrl(16, OP_BRA, 32'h108, 32'h200, 32'h0F, TRAP_NONE, done, ret);
    send_ctrl(16, OP_SYNC, 32'h200, 0, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_NONE && last_active[16] == 32'hF0, "sibling pop failed");
    plant_entry(16, 0, 1'b0, 32'h300, 32'h70);
    send_ctrl(16, OP_SYNC, 32'h110, 0, '1, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(
        ret.cause == TRAP_FAULT && faults_seen.size() == 1 && faults_seen[0].fault == FAULT_SUBSET,
        "narrow reconvergence entry not caught");

    // Restored mask outside the launch mask
    faults_seen.delete();
    send_ctrl(17, OP_SSY, 32'h100, 32'h300, '1, TRAP_NONE, done, ret);
    plant_entry(17, 0, 1'b0, 32'h300, 32'h1F);
    send_ctrl(17, OP_SYNC, 32'h108, 0, '1, TRAP_NONE, done, ret);
    repeat (2) @(negedge clk);
    check(
        ret.cause == TRAP_FAULT && faults_seen.size() == 1 && faults_seen[0].fault == FAULT_SUBSET,
        "entry outside the launch mask not caught");
  endtask

  // Trapped instructions, barrier and partition flush
  task automatic test_misc();
    ctrl_done_t done;
    retire_t ret;
    $display("[div] traps, barrier and flush");
    do_reset();
    launch(20, '1);
    launch(21, '1);

    // Check an arriving trap retires as that trap and changes nothing
    send_ctrl(20, OP_SSY, 32'h200, 32'h400, '1, TRAP_ILLEGAL, done, ret);
    check(ret.cause == TRAP_ILLEGAL && !done.redirect, "trap not passed through");
    send_ctrl(20, OP_SYNC, 32'h208, 0, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_STACK_UNF, "trapped SSY pushed an entry");

    // Check the latency on an idle unit: sent at one clock edge, the instruction is sampled at the
    // next and completes four cycles later
    send_ctrl(20, OP_SSY, 32'h210, 32'h400, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_NONE && last_retire_cycle[20] - sent_cycle[20] == 5, $sformatf(
          "SSY took %0d cycles from send to completion", last_retire_cycle[20] - sent_cycle[20]));
    send_ctrl(20, OP_SYNC, 32'h218, 0, '1, TRAP_NONE, done, ret);
    check(
        ret.cause == TRAP_NONE && last_retire_cycle[20] - sent_cycle[20] == 5 && done.pc == 32'h400,
        "one-entry SYNC did not complete in the same time");

    // Check a barrier arrives, retires and completes only at release
    send_ctrl(21, OP_BAR, 32'h300, 0, '1, TRAP_NONE, done, ret, 1'b0);
    check(ret.cause == TRAP_NONE && arrivals.size() == 1 && arrivals[0].slot == 5'd21,
          "barrier did not arrive");
    repeat (5) @(negedge clk);
    check(done_seen[21].size() == 0, "barrier completed before release");
    bar_release[21] = 1'b1;
    @(negedge clk);
    bar_release = '0;
    repeat (6) @(negedge clk);
    check(done_seen[21].size() == 1 && !done_seen[21][0].redirect, "barrier release not seen");
    void'(done_seen[21].pop_front());
    void'(active_at_done[21].pop_front());
    void'(exited_at_done[21].pop_front());

    // Check instructions of a flushed partition retire killed
    part_flush[slot_info[21].part] = 1'b1;
    send_ctrl(21, OP_SSY, 32'h308, 32'h500, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_KILLED && !done.redirect, "flushed instruction not killed");
    part_flush = '0;
    send_ctrl(21, OP_SYNC, 32'h310, 0, '1, TRAP_NONE, done, ret);
    check(ret.cause == TRAP_STACK_UNF, "killed SSY pushed an entry");

    // Check a flush completes a warp waiting at the barrier
    send_ctrl(20, OP_BAR, 32'h318, 0, '1, TRAP_NONE, done, ret, 1'b0);
    repeat (3) @(negedge clk);
    check(done_seen[20].size() == 0, "barrier completed before flush");
    part_flush[slot_info[20].part] = 1'b1;
    repeat (6) @(negedge clk);
    part_flush = '0;
    check(done_seen[20].size() == 1 && !done_seen[20][0].redirect,
          "flush did not complete the barrier waiter");
  endtask

  // ------------------------------------------------------------------
  // Streams across all 32 warps
  // ------------------------------------------------------------------

  trap_cause_e final_cause[NumSlots];
  int stream_start_cycle;
  int stream_start_retires;
  int first_finish_cycle;
  int first_finish_retires;
  bit flushed_part[NumParts];

  // Run every warp's program at once
  task automatic run_all_warps();
    first_finish_cycle   = -1;
    stream_start_cycle   = cyc;
    stream_start_retires = retire_count;
    for (int i = 0; i < NumSlots; i++) begin
      fork
        automatic int s = i;
        begin
          int pc;
          run_prog(s, final_cause[s], pc);
          if (first_finish_cycle < 0) begin
            first_finish_cycle   = cyc;
            first_finish_retires = retire_count;
          end
        end
      join_none
    end
    wait fork;
  endtask

  // Report the rate while all warps run and over the whole stream
  task automatic report_rate(output real steady, output real overall);
    int total;
    total = cyc - stream_start_cycle;
    steady = real'(first_finish_retires - stream_start_retires) /
        real'(first_finish_cycle - stream_start_cycle);
    overall = real'(retire_count - stream_start_retires) / real'(total);
    $display(
        "[div]   %0d control instructions in %0d cycles, %0d single-entry and %0d multi-entry pops, %0d barriers",
        retire_count - stream_start_retires, total, pops_single, pops_multi, arrivals.size());
    $display(
        "[div]   control instructions per cycle: %.3f while all 32 warps run (%0d cycles), %.3f over the whole stream",
        steady, first_finish_cycle - stream_start_cycle, overall);
  endtask

  // Check every warp finished cleanly
  task automatic check_all_finished(string name);
    for (int s = 0; s < NumSlots; s++) begin
      check(final_cause[s] == TRAP_NONE && m_exited[s] == m_launch[s] && warp_exited[s], $sformatf(
            "%s: slot %0d ended with cause %0d", name, s, final_cause[s]));
    end
    check(faults_seen.size() == 0, $sformatf("%s: %0d faults raised", name, faults_seen.size()));
  endtask

  // Single-pop streams: nested if/else without exits, barriers at some leaves
  task automatic test_rate();
    real steady;
    real overall;
    $display("[div] single-pop streams on 32 warps, back to back");
    do_reset();
    auto_release = 1'b1;
    rank_rotate  = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      gen_nested(s, 0, $urandom_range(6, 4), 1'b1, 1'b0, 16);
      void'(emit(s, OP_EXIT, '1));
      launch(s, mask_t'($urandom()) | 32'h1);
    end
    run_all_warps();
    report_rate(steady, overall);
    check(pops_single > 0 && pops_multi == 0, "single-pop stream popped several entries");
    check(arrivals.size() > 0, "single-pop stream had no barrier");
    check(steady >= MinRate, $sformatf("rate %.3f below %.2f", steady, MinRate));
    check_all_finished("single-pop streams");
  endtask

  // Walks beside single-pop streams: exit trees on even warps, random nesting on odd ones
  task automatic test_walk_mix();
    real steady;
    real overall;
    $display("[div] multi-entry pops beside single-pop streams on 32 warps");
    do_reset();
    auto_release = 1'b1;
    rank_rotate  = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      if (s % 2 == 0) begin
        gen_exit_tree(s, 0);
        launch(s, mask_t'($urandom()) | 32'h1);
      end else begin
        gen_nested(s, 0, $urandom_range(6, 4), 1'b1, 1'b1, 16);
        void'(emit(s, OP_EXIT, '1));
        launch(s, mask_t'($urandom()) | 32'h1);
      end
    end
    run_all_warps();
    report_rate(steady, overall);
    check(pops_multi > 0, "no multi-entry pop in the walk mix");
    check_all_finished("walk mix");
  endtask

  // Flush a random partition for a few cycles in mid-stream
  task automatic flush_in_stream(int p);
    repeat ($urandom_range(200, 40)) @(negedge clk);
    $display("[div]   flushing partition %0d at cycle %0d", p, cyc);
    flushed_part[p] = 1'b1;
    part_flush[p]   = 1'b1;
    repeat ($urandom_range(12, 2)) @(negedge clk);
    part_flush = '0;
  endtask

  // Random streams with exits, barriers, a flush and parity injections in mid-stream
  task automatic test_streams(int round);
    int killed;
    int trapped;
    int parity_seen[NumParts];
    $display("[div] random streams on 32 warps with a flush and injections, round %0d", round);
    do_reset();
    auto_release = 1'b1;
    rank_rotate  = 1'b1;
    inject_rate  = 48;
    readbacks_expected = 0;
    for (int p = 0; p < NumParts; p++) flushed_part[p] = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      gen_nested(s, 0, $urandom_range(6, 3), 1'b1, 1'b1, 12);
      void'(emit(s, OP_EXIT, '1));
      launch(s, mask_t'($urandom()) | 32'h1);
    end
    fork
      flush_in_stream(round % NumParts);
      run_all_warps();
    join
    repeat (8) @(negedge clk);

    // Check each warp ended by finishing, by a kill of its partition or at a flipped entry
    killed  = 0;
    trapped = 0;
    for (int s = 0; s < NumSlots; s++) begin
      case (final_cause[s])
        TRAP_NONE:
        check(m_exited[s] == m_launch[s] && warp_exited[s], $sformatf(
              "round %0d: slot %0d did not finish", round, s));
        TRAP_KILLED: begin
          killed++;
          check(flushed_part[slot_info[s].part], $sformatf(
                "round %0d: slot %0d killed outside the flushed partition", round, s));
        end
        TRAP_FAULT: begin
          trapped++;
          check(m_stack_injected[s], $sformatf(
                "round %0d: slot %0d faulted without an injection", round, s));
        end
        default:
        check(1'b0, $sformatf("round %0d: slot %0d ended with cause %0d", round, s, final_cause[s]
              ));
      endcase
    end

    // Check one parity report per expected error and no subset fault
    for (int p = 0; p < NumParts; p++) parity_seen[p] = 0;
    foreach (faults_seen[i]) begin
      check(faults_seen[i].fault == FAULT_MASK_PARITY, $sformatf(
            "round %0d: unexpected fault class %0d", round, faults_seen[i].fault));
      parity_seen[faults_seen[i].part]++;
    end
    for (int p = 0; p < NumParts; p++) begin
      check(parity_seen[p] == parity_expected[p], $sformatf(
            "round %0d: partition %0d raised %0d parity faults, expected %0d",
            round,
            p,
            parity_seen[p],
            parity_expected[p]
            ));
    end
    $display(
        "[div]   %0d warps killed, %0d trapped at a flipped entry, %0d parity reports (%0d from stack read-backs), %0d multi-entry pops",
        killed, trapped, faults_seen.size(), readbacks_expected, pops_multi);
  endtask

  // Queued instructions leave by rank once a burst of barrier completions has passed
  task automatic test_rank();
    ctrl_done_t done;
    retire_t ret;
    slot_t expected[$];
    int order[$];
    int cycles[$];
    $display("[div] rank order behind a burst of barrier completions");
    do_reset();
    rank.pos[0] = 2'd2;
    rank.pos[1] = 2'd0;
    rank.pos[2] = 2'd3;
    rank.pos[3] = 2'd1;
    for (int s = 0; s < 24; s++) launch(s, '1);

    // Park 16 warps at a barrier
    for (int s = 0; s < 16; s++) begin
      send_ctrl(s, OP_BAR, 32'h100, 0, '1, TRAP_NONE, done, ret, 1'b0);
    end

    // Release them at once and queue two instructions per partition behind the completions;
    // partition 3 runs on reclaimed slack
    retire_order.delete();
    bar_release = 32'h0000_FFFF;
    for (int s = 16; s < 24; s++) begin
      ctrl_in_t c;
      c = '0;
      c.valid = 1'b1;
      c.meta.slot = slot_t'(s);
      c.meta.part = slot_info[s].part;
      c.meta.pc = 32'h200;
      c.meta.reclaimed = (slot_info[s].part == 2'd3);
      c.opcode = OP_SSY;
      c.imm = 32'h400;
      c.exec = '1;
      c.active = '1;
      send_q.push_back(c);
    end
    @(negedge clk);
    bar_release = '0;
    repeat (40) @(negedge clk);

    // In-budget partitions by rank (1, 0, 2), then reclaimed partition 3
    expected = '{5'd17, 5'd21, 5'd16, 5'd20, 5'd18, 5'd22, 5'd19, 5'd23};
    foreach (retire_order[i]) order.push_back(int'(retire_order[i]));
    for (int s = 16; s < 24; s++) begin
      check(retire_seen[s].size() == 1 && retire_seen[s][0].cause == TRAP_NONE, $sformatf(
            "slot %0d: queued SSY did not retire", s));
      if (retire_cycle[s].size() == 1) cycles.push_back(retire_cycle[s][0]);
    end
    check(order.size() == 8, $sformatf("%0d retires after the release, expected 8", order.size()));
    for (int i = 0; i < 8 && i < order.size(); i++) begin
      check(order[i] == int'(expected[i]), $sformatf(
            "rank order: retire %0d was slot %0d, expected %0d", i, order[i], expected[i]));
    end
    cycles.sort();
    check(cycles.size() == 8 && cycles[7] - cycles[0] == 7,
          "queued instructions did not retire on consecutive cycles");
    for (int s = 0; s < 16; s++) begin
      check(done_seen[s].size() == 1 && !done_seen[s][0].redirect, $sformatf(
            "slot %0d: barrier completion missing", s));
    end
    $display("[div]   retire order %p", order);
  endtask

  // Barrier completions and queued instructions of the reclaimed class wait for in-budget ones. Four
  // in-budget and eight reclaimed barrier waiters are released in the cycle that four in-budget and
  // four reclaimed SSYs are queued. A pick leaves the unit three cycles later, so an item picked in
  // cycle k shows at k + 3.
  task automatic test_reclaimed_order();
    ctrl_done_t done;
    retire_t ret;
    int release_cycle;
    int first_wait[NumSlots];
    int pick_cycle[NumSlots];
    bit in_budget[NumSlots];
    bit is_bar[NumSlots];
    int late;
    int held_back;
    $display("[div] reclaimed barrier completions and instructions after in-budget ones");
    do_reset();
    rank.pos[0] = 2'd2;
    rank.pos[1] = 2'd0;
    rank.pos[2] = 2'd3;
    rank.pos[3] = 2'd1;
    for (int s = 0; s < 24; s++) launch(s, '1);

    // Park slots 0 to 7 at a barrier with reclaimed instructions, 8 to 11 with in-budget ones
    for (int s = 0; s < 12; s++) begin
      m_seq[s] = (s < 8) ? 1 : 0;
      send_ctrl(s, OP_BAR, 32'h100, 0, '1, TRAP_NONE, done, ret, 1'b0);
      check(ret.reclaimed == (s < 8), $sformatf("slot %0d: barrier retired with the wrong class", s));
    end

    // Release every waiter and queue SSYs, in budget for slots 16 to 19 and reclaimed for 20 to 23
    release_cycle = cyc;
    bar_release = 32'h0000_0FFF;
    for (int s = 16; s < 24; s++) begin
      ctrl_in_t c;
      c = '0;
      c.valid = 1'b1;
      c.meta.slot = slot_t'(s);
      c.meta.part = slot_info[s].part;
      c.meta.pc = 32'h200;
      c.meta.reclaimed = (s >= 20);
      c.opcode = OP_SSY;
      c.imm = 32'h400;
      c.exec = '1;
      c.active = '1;
      send_q.push_back(c);
    end
    @(negedge clk);
    bar_release = '0;
    repeat (60) @(negedge clk);

    // Find when each item could first be picked and when it was
    for (int s = 0; s < 24; s++) pick_cycle[s] = -1;
    for (int s = 0; s < 12; s++) begin
      is_bar[s] = 1'b1;
      in_budget[s] = (s >= 8);
      first_wait[s] = release_cycle + 1;
      check(done_cycle[s].size() == 1, $sformatf("slot %0d: %0d barrier completions", s,
                                                 done_cycle[s].size()));
      if (done_cycle[s].size() == 1) pick_cycle[s] = done_cycle[s][0] - 3;
    end
    for (int s = 16; s < 24; s++) begin
      is_bar[s] = 1'b0;
      in_budget[s] = (s < 20);
      first_wait[s] = sent_cycle[s] + 2;
      check(retire_cycle[s].size() == 1, $sformatf("slot %0d: %0d SSY retires", s,
                                                   retire_cycle[s].size()));
      if (retire_cycle[s].size() == 1) pick_cycle[s] = retire_cycle[s][0] - 3;
    end

    // Judge every reclaimed pick against the in-budget items waiting in its cycle
    late = 0;
    held_back = 0;
    for (int r = 0; r < 24; r++) begin
      if ((r >= 12 && r < 16) || in_budget[r] || pick_cycle[r] < 0) continue;
      for (int b = 0; b < 24; b++) begin
        if ((b >= 12 && b < 16) || !in_budget[b] || pick_cycle[b] < 0) continue;
        if (first_wait[b] <= pick_cycle[r] && pick_cycle[r] < pick_cycle[b]) begin
          late++;
          check(1'b0, $sformatf("reclaimed %s of slot %0d picked in cycle %0d while in-budget %s of slot %0d waited",
                                is_bar[r] ? "barrier completion" : "SSY", r, pick_cycle[r],
                                is_bar[b] ? "barrier completion" : "SSY", b));
        end
        if (first_wait[r] <= pick_cycle[b] && pick_cycle[b] < pick_cycle[r]) held_back++;
      end
    end
    check(held_back > 0, "no reclaimed item waited behind an in-budget one");
    $display("[div]   %0d in-budget picks ahead of waiting reclaimed items, %0d reclaimed picks ahead of waiting in-budget items",
             held_back, late);
  endtask

  // ------------------------------------------------------------------
  // Fault reports of all partitions at once
  // ------------------------------------------------------------------

  // Cycles from a partition's first detected fault to its first report at the unit's outputs: the
  // interface chapter gives 2 cycles to status and irq_o, one of them in the safety manager
  localparam int FirstReportCycles = 1;

  // First detection and first report of each partition since the last mark
  int det_cycle[NumParts];
  int rep_cycle[NumParts];
  bit watch_reports;

  task automatic mark_reports();
    for (int p = 0; p < NumParts; p++) begin
      det_cycle[p] = -1;
      rep_cycle[p] = -1;
    end
    watch_reports = 1'b1;
  endtask

  // Record the cycle of each partition's first detection: an execution fault in the resolve stage,
  // a bad stack entry read back, or a new mask parity error. Sample after the testbench's own
  // negedge writes, so an upset forced at this edge counts in this cycle.
  always @(negedge clk) begin
    if (rst_n && watch_reports) begin
      #1;
      for (int p = 0; p < NumParts; p++) begin
        bit hit;
        hit = (dut.u_warps.exec_fault_i.valid && dut.u_warps.exec_fault_i.part == part_t'(p)) ||
              (dut.u_warps.stack_bad_i &&
               dut.u_warps.part_q[dut.u_warps.stack_bad_slot_i] == part_t'(p));
        for (int s = 0; s < NumSlots; s++) begin
          hit = hit || (dut.u_warps.parity_bad[s] && dut.u_warps.part_q[s] == part_t'(p));
        end
        if (hit && det_cycle[p] < 0) det_cycle[p] = cyc;
      end
    end
  end

  // Record the cycle of each partition's first report on any lane
  always @(posedge clk) begin
    if (rst_n && watch_reports) begin
      if (exec_fault.valid && rep_cycle[exec_fault.part] < 0) rep_cycle[exec_fault.part] = cyc;
      for (int p = 0; p < NumParts; p++) begin
        if (fault[p].valid && rep_cycle[p] < 0) rep_cycle[p] = cyc;
      end
    end
  end

  // Check every partition's first report came in the cycle after its first detection
  task automatic check_first_reports(string what);
    int latency[NumParts];
    for (int p = 0; p < NumParts; p++) begin
      latency[p] = rep_cycle[p] - det_cycle[p];
      check(det_cycle[p] >= 0, $sformatf("%s: no fault of partition %0d detected", what, p));
      check(rep_cycle[p] >= 0 && latency[p] == FirstReportCycles, $sformatf(
            "%s: partition %0d first reported %0d cycles after detection, expected %0d", what, p,
            latency[p], FirstReportCycles));
    end
    $display("[div]   %s: first-report latency of partitions 0 to 3: %0d %0d %0d %0d cycles", what,
             latency[0], latency[1], latency[2], latency[3]);
    watch_reports = 1'b0;
  endtask

  // Count the reports of one partition and class
  function automatic int count_reports(int p, fault_class_e fault_class);
    int n;
    n = 0;
    foreach (faults_seen[i]) begin
      if (faults_seen[i].part == part_t'(p) && faults_seen[i].fault == fault_class) n++;
    end
    return n;
  endfunction

  // Queue a branch whose mask leaves the active mask, a subset fault, without waiting for it
  task automatic queue_subset_fault(int s, bit first = 1'b0);
    ctrl_in_t c;
    c = '0;
    c.valid = 1'b1;
    c.meta.slot = slot_t'(s);
    c.meta.part = slot_info[s].part;
    c.meta.seq = SeqW'(m_seq[s]);
    c.meta.pc = PcW'(32'h200 + 8 * s);
    c.opcode = OP_BRA;
    c.imm = ImmW'(32'h800);
    c.exec = ~m_active[s];
    c.active = m_active[s];
    m_seq[s]++;
    if (first) send_q.push_front(c);
    else send_q.push_back(c);
  endtask

  // Wait for the negedge of a cycle with an execution fault or a bad read-back in the unit
  task automatic wait_detection(bit stack, string what);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(stack ? dut.u_warps.stack_bad_i : dut.u_warps.exec_fault_i.valid) &&
               waited < 200);
    check(stack ? dut.u_warps.stack_bad_i : dut.u_warps.exec_fault_i.valid, $sformatf(
          "%s not seen within 200 cycles", what));
  endtask

  // Flip stored parity bits of many warps in one cycle, as a multi-bit upset of the mask registers
  // does. The forced value stays in the registers after the release.
  logic [NumSlots-1:0] upset_active;
  logic [NumSlots-1:0] upset_launch;
  logic [NumSlots-1:0] upset_exited;

  task automatic upset_masks(logic [NumSlots-1:0] active_bits, logic [NumSlots-1:0] launch_bits,
                             logic [NumSlots-1:0] exited_bits);
    upset_active = dut.u_warps.active_par_q ^ active_bits;
    upset_launch = dut.u_warps.launch_par_q ^ launch_bits;
    upset_exited = dut.u_warps.exited_par_q ^ exited_bits;
    force dut.u_warps.active_par_q = upset_active;
    force dut.u_warps.launch_par_q = upset_launch;
    force dut.u_warps.exited_par_q = upset_exited;
    @(negedge clk);
    release dut.u_warps.active_par_q;
    release dut.u_warps.launch_par_q;
    release dut.u_warps.exited_par_q;
  endtask

  // An execution fault or a bad read-back, and mask parity errors of every warp, in one cycle
  task automatic test_fault_burst();
    ctrl_done_t done;
    retire_t ret;
    $display("[div] faults of every kind from all four partitions in one cycle");
    for (int variant = 0; variant < 2; variant++) begin
      string what;
      int other;
      do_reset();
      for (int s = 0; s < NumSlots; s++) launch(s, 32'h0000_FFFF);

      // Give warp 5 of partition 1 two stack entries to read back
      send_ctrl(5, OP_SSY, 32'h100, 32'h800, '1, TRAP_NONE, done, ret);
      send_ctrl(5, OP_SSY, 32'h108, 32'h900, '1, TRAP_NONE, done, ret);
      faults_seen.delete();
      fault_cycle.delete();
      mark_reports();

      // Raise the execution fault of warp 2 or the bad entry of warp 5, then upset every warp's
      // active parity and some launch and exited parities in that cycle. The read-back uses the
      // empty decide stage, so it never meets an execution fault in one cycle.
      if (variant == 0) begin
        what = "execution fault and 32 parity errors";
        queue_subset_fault(2);
        wait_detection(1'b0, "execution fault");
      end else begin
        what = "bad stack entry and 32 parity errors";
        pulse_stack_inject(5, 1);
        wait_detection(1'b1, "bad stack entry");
      end
      upset_masks('1, 32'h0000_000F, 32'h0000_00F0);
      repeat (NumSlots + 8) @(negedge clk);
      check_first_reports(what);

      // Check one report per warp and one for the execution fault or the entry
      other = (variant == 0) ? 2 : 1;
      for (int p = 0; p < NumParts; p++) begin
        int parity;
        parity = NumSlots / NumParts + ((variant == 1 && p == other) ? 1 : 0);
        check(count_reports(p, FAULT_MASK_PARITY) == parity, $sformatf(
              "%s: partition %0d sent %0d parity reports, expected %0d", what, p,
              count_reports(p, FAULT_MASK_PARITY), parity));
        check(count_reports(p, FAULT_SUBSET) == ((variant == 0 && p == other) ? 1 : 0),
              $sformatf("%s: partition %0d sent %0d subset reports", what, p,
                        count_reports(p, FAULT_SUBSET)));
      end
    end
  endtask

  // Fault streams from three partitions when a fourth partition's fault arises
  task automatic test_fault_stream();
    string kinds[4] = '{"active-mask parity", "stack read-back", "execution fault",
                        "stack read-back among its own execution faults"};
    $display("[div] fault streams of three partitions against a fourth partition's fault");
    for (int v = 0; v < NumParts; v++) begin
      for (int kind = 0; kind < 4; kind++) begin
        ctrl_done_t done;
        retire_t ret;
        int pulse_cycle;
        bit readback_seen;
        logic [NumSlots-1:0] stream_warps;
        int victim;
        int next_pos;
        int overlap;
        string what;
        what = $sformatf("partition %0d %s", v, kinds[kind]);
        do_reset();

        // Rank the victim's partition first, so its instruction is taken while the stream runs
        rank.pos[v] = '0;
        next_pos = 1;
        for (int p = 0; p < NumParts; p++) begin
          if (p != v) begin
            rank.pos[p] = PartW'(next_pos);
            next_pos++;
          end
        end
        for (int s = 0; s < NumSlots; s++) launch(s, 32'h0000_FFFF);

        // Take the victim's highest warp, which a lowest-slot-first report would serve last
        victim = NumSlots - NumParts + v;
        if (kind == 1 || kind == 3) begin
          send_ctrl(victim, OP_SSY, 32'h100, 32'h800, '1, TRAP_NONE, done, ret);
          send_ctrl(victim, OP_SSY, 32'h108, 32'h900, '1, TRAP_NONE, done, ret);
        end
        faults_seen.delete();
        fault_cycle.delete();

        // Start the streams: a subset fault from every warp of the other partitions, one
        // instruction per cycle, and an upset of all their active parities at the first of them.
        // In the last kind the victim's other warps send subset faults among them.
        stream_warps = '0;
        for (int s = 0; s < NumSlots; s++) begin
          if (slot_info[s].part != part_t'(v)) begin
            stream_warps[s] = 1'b1;
            queue_subset_fault(s);
          end else if (kind == 3 && s != victim) begin
            queue_subset_fault(s);
          end
        end
        wait_detection(1'b0, "first execution fault of the stream");
        mark_reports();

        // Raise the fourth partition's fault: send its branch next, or inject two cycles later
        if (kind == 2) queue_subset_fault(victim, 1'b1);
        upset_masks(stream_warps, '0, '0);
        repeat (2) @(negedge clk);
        case (kind)
          0: begin
            mask_inject = '0;
            mask_inject.valid = 1'b1;
            mask_inject.slot = slot_t'(victim);
            @(negedge clk);
            mask_inject = '0;
          end
          1, 3: begin
            pulse_cycle = cyc;
            pulse_stack_inject(victim, 1);
          end
          default: ;
        endcase
        repeat (3 * NumSlots) @(negedge clk);
        check_first_reports(what);

        // Check another partition reported in the victim's first report cycle
        overlap = 0;
        foreach (faults_seen[i]) begin
          if (fault_cycle[i] == rep_cycle[v] && faults_seen[i].part != part_t'(v)) overlap++;
        end
        check(overlap > 0, $sformatf("%s: no other partition reported in the same cycle", what));

        // Check the read-back went out three cycles after its injection, as on an idle unit
        if (kind == 1 || kind == 3) begin
          readback_seen = 1'b0;
          foreach (faults_seen[i]) begin
            if (faults_seen[i].part == part_t'(v) && faults_seen[i].fault == FAULT_MASK_PARITY &&
                fault_cycle[i] - pulse_cycle == 3) begin
              readback_seen = 1'b1;
            end
          end
          check(readback_seen, $sformatf("%s: read-back not reported 3 cycles after the injection",
                                         what));
        end

        // Check the victim's own execution faults were reported both before and after the read-back
        if (kind == 3) begin
          int earlier;
          int later;
          earlier = 0;
          later = 0;
          foreach (faults_seen[i]) begin
            if (faults_seen[i].part == part_t'(v) && faults_seen[i].fault == FAULT_SUBSET) begin
              if (fault_cycle[i] < pulse_cycle + 3) earlier++;
              if (fault_cycle[i] > pulse_cycle + 3) later++;
            end
          end
          check(earlier > 0 && later > 0, $sformatf(
                "%s: %0d own execution faults before the read-back and %0d after", what, earlier,
                later));
        end

        // Check every stream warp reported twice and the victim's faults once each
        for (int p = 0; p < NumParts; p++) begin
          int warps;
          warps = NumSlots / NumParts;
          if (p == v) begin
            check(count_reports(p, FAULT_MASK_PARITY) == ((kind == 2) ? 0 : 1) &&
                  count_reports(p, FAULT_SUBSET) == ((kind == 2) ? 1 : (kind == 3) ? warps - 1 : 0),
                  $sformatf("%s: victim partition sent %0d parity and %0d subset reports", what,
                            count_reports(p, FAULT_MASK_PARITY), count_reports(p, FAULT_SUBSET)));
          end else begin
            check(count_reports(p, FAULT_MASK_PARITY) == warps &&
                  count_reports(p, FAULT_SUBSET) == warps, $sformatf(
                  "%s: partition %0d sent %0d parity and %0d subset reports, expected %0d each",
                  what, p, count_reports(p, FAULT_MASK_PARITY), count_reports(p, FAULT_SUBSET),
                  warps));
          end
        end
      end
    end
  endtask

  // Watch for a hang
  initial begin
    #20_000_000;
    $fatal(1, "[div] cycle watchdog expired");
  end

  initial begin
    errors = 0;
    cyc = 0;
    retire_count = 0;
    ctrl_in = '0;
    do_reset();
    test_nested();
    test_random();
    test_overflow();
    test_underflow();
    test_exit_paths();
    test_faults();
    test_planted_subset();
    test_misc();
    test_fault_burst();
    test_fault_stream();
    test_rank();
    test_reclaimed_order();
    test_rate();
    test_walk_mix();
    for (int round = 0; round < NumParts; round++) test_streams(round);
    if (errors != 0) begin
      $fatal(1, "[div] FAILED with %0d errors", errors);
    end
    $display("[div] PASSED");
    $finish;
  end

endmodule
