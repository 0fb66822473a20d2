// Scoreboard against the warp model

class ksc_warp_record;
  ksc_launch_item item;
  ksc_warp_model  model;
  retire_t        buffered[int];
  int             buffered_lane[int];
  int             buffered_window[int];
  int             last_window = -1;
  int             subcore = -1;
  int             slot = -1;
  int unsigned    next_seq;
  int unsigned    retired;
  bit             done;
  bit             listed;
  longint         first_retire_cycle;
endclass

class ksc_scoreboard;
  ksc_code_image  code;
  ksc_memory      model_mem;
  ksc_warp_record records[int];
  int unsigned    region_blocks[NumParts];
  bit [1:0]       slot_owner[TbSubCores][NumSlots];

  // Warps still to come of each partition's CTAs in progress in the distributor, in launch order, and
  // the CTA instance that each launch belongs to
  int             cta_left[NumParts][int];
  int             cta_group_of[NumParts][int];
  int             cta_groups;
  int             group_subcore[int];
  int unsigned    dist_rejects;
  int unsigned    errors;
  int unsigned    max_errors = 30;
  int unsigned    completed;
  int unsigned    expected;
  int unsigned    checked_retires;
  int unsigned    status_count[done_status_e];
  int unsigned    resident;
  bit             expect_no_reclaim = 1;
  bit             verbose;
  int unsigned    lane_count[NumRetire];
  int unsigned    cause_count[trap_cause_e];
  int unsigned    after_trap_retires;
  int unsigned    divergent_branches;
  int unsigned    guarded_off;

  // Totals seen in the retire trace, for the random tests' ranges
  int unsigned    deepest_stack;
  int unsigned    max_resident;
  int unsigned    lines_count[int];
  int unsigned    guarded_by_lane[NumRetire];
  int unsigned    exits_partial;
  bit             skip_slice[bit [15:0]];

  // Window of the cycle of the retire being handled, set by the environment
  int             retire_window = -1;
  int             longest_window_lag;

  function new(ksc_code_image code, ksc_memory model_mem);
    this.code = code;
    this.model_mem = model_mem;
    for (int p = 0; p < NumParts; p++) region_blocks[p] = 16;
    for (int c = 0; c < TbSubCores; c++)
      for (int s = 0; s < NumSlots; s++) slot_owner[c][s] = s / 8;
  endfunction

  function void fail(string text);
    errors++;
    $error("%s", text);
    if (errors >= max_errors) $fatal(1, "scoreboard: %0d errors, stopping", errors);
  endfunction

  // Give the kernel listing once per warp that fails
  function void list_kernel(ksc_warp_record rec);
    if (rec.listed || rec.item.kernel == null) return;
    rec.listed = 1;
    $display("  %s\n  kernel %s:\n%s", rec.item.describe(), rec.item.kernel.name,
             rec.item.kernel.listing());
  endfunction

  function bit predicts_reject(launch_t launch);
    int blocks = (launch.reg_count + BlockRegs - 1) / BlockRegs;
    return launch.reg_count == 0 || launch.reg_count > MaxRegs || launch.mask == '0 ||
           launch.cta_warps == 0 || blocks > region_blocks[launch.part];
  endfunction

  function int unsigned owned_slots(int part, int subcore);
    int unsigned count = 0;
    for (int s = 0; s < NumSlots; s++) if (slot_owner[subcore][s] == part) count++;
    return count;
  endfunction

  // Give whether the distributor completes a launch REJECTED: a first warp of a CTA that no sub-core
  // can hold whole. Later warps of a CTA in progress follow it, whatever their count.
  function bit predicts_dist_reject(ksc_launch_item item);
    int part = item.launch.part;
    int cta = item.launch.cta;
    int unsigned most = 0;
    if (cta_left[part].exists(cta) && cta_left[part][cta] > 0) begin
      cta_left[part][cta]--;
      item.cta_group = cta_group_of[part][cta];
      return 0;
    end
    for (int c = 0; c < TbSubCores; c++) if (owned_slots(part, c) > most) most = owned_slots(part, c);
    if (TbSubCores > 1 && item.launch.cta_warps > most) return 1;
    cta_left[part][cta] = item.launch.cta_warps > 0 ? int'(item.launch.cta_warps) - 1 : 0;
    cta_group_of[part][cta] = cta_groups;
    item.cta_group = cta_groups++;
    return 0;
  endfunction

  // Forget a CTA whose launches a test took back before the core accepted them
  function void cta_withdraw(int part, int cta);
    cta_left[part].delete(cta);
    cta_group_of[part].delete(cta);
  endfunction

  // Forget a partition's CTAs in progress, as a kill or halt does in the distributor
  function void cta_end(int part);
    cta_left[part].delete();
    cta_group_of[part].delete();
  endfunction

  function void expect_launch(ksc_launch_item item);
    ksc_warp_record rec = new();
    int id = item.launch.launch_id;
    if (records.exists(id)) fail($sformatf("test reused launch ID %0d", id));
    item.expect_dist_reject = predicts_dist_reject(item);
    item.expect_reject = item.expect_dist_reject || predicts_reject(item.launch);
    rec.item = item;
    records[id] = rec;
    expected++;
  endfunction

  // Check that the warps of one CTA run in one sub-core
  function void note_cta_subcore(ksc_warp_record rec);
    int group = rec.item.cta_group;
    if (group < 0 || rec.subcore < 0) return;
    if (!group_subcore.exists(group)) group_subcore[group] = rec.subcore;
    else if (group_subcore[group] != rec.subcore)
      fail($sformatf("launch %0d of CTA %0d of partition %0d runs in sub-core %0d, an earlier warp of its CTA in sub-core %0d",
                     rec.item.launch.launch_id, rec.item.launch.cta, rec.item.launch.part, rec.subcore,
                     group_subcore[group]));
  endfunction

  // Sub-core in which a launch ran, or -1 while it is not known
  function int subcore_of(int id);
    if (!records.exists(id)) return -1;
    return records[id].subcore;
  endfunction

  // Drop every warp that a reset abandoned
  virtual function void abandon_all();
    records.delete();
    foreach (cta_left[p]) cta_left[p].delete();
    foreach (cta_group_of[p]) cta_group_of[p].delete();
    resident = 0;
    expected = 0;
    completed = 0;
  endfunction

  virtual function void handle(ksc_event ev);
    if (ev.kind == EVENT_RETIRE) check_retire(ev.retire, ev.lane, ev.cycle, ev.subcore);
    else check_done(ev.done, ev.cycle);
  endfunction

  function void check_retire(retire_t r, int lane, longint cycle, int subcore);
    ksc_warp_record rec;
    int id = r.launch_id;
    if (!records.exists(id)) begin
      fail($sformatf("retire for unknown launch ID %0d (slot %0d seq %0d pc %08h)", id, r.slot,
                     r.seq, r.pc));
      return;
    end
    rec = records[id];
    if (rec.done) begin
      fail($sformatf("launch %0d: retire of seq %0d after its completion", id, r.seq));
      return;
    end
    if (rec.item.expect_reject) begin
      fail($sformatf("launch %0d: retire of seq %0d from a launch that must be rejected", id,
                     r.seq));
      return;
    end
    if (rec.model == null) begin
      // Copy the fields to locals first, which one simulator needs to pass them intact
      launch_t l = rec.item.launch;
      bit [4:0] slot = r.slot;
      bit [1:0] part = l.part;
      bit [15:0] launch_id = l.launch_id;
      word_t pc = l.pc;
      lanes_t mask = l.mask;
      int reg_count = l.reg_count;
      bit [2:0] cta = l.cta;
      word_t arg = l.arg;
      rec.model = new(code, model_mem, part, slot, launch_id, pc, mask, reg_count, cta, arg);
      rec.first_retire_cycle = cycle;
      if (rec.subcore < 0) begin
        rec.subcore = subcore;
        rec.slot = slot;
      end
      resident++;
      if (resident > max_resident) max_resident = resident;
      if (verbose) $display("[scoreboard] cycle %0d: launch %0d first retire in sub-core %0d slot %0d, %0d resident",
                            cycle, id, subcore, r.slot, resident);
      if (slot_owner[subcore][r.slot] != l.part)
        fail($sformatf("launch %0d of partition %0d runs in sub-core %0d slot %0d owned by partition %0d", id,
                       l.part, subcore, r.slot, slot_owner[subcore][r.slot]));
      note_cta_subcore(rec);
    end
    if (r.part != rec.item.launch.part || r.slot != rec.model.slot || r.slot != rec.slot ||
        subcore != rec.subcore) begin
      fail($sformatf("launch %0d seq %0d: retire shows part %0d sub-core %0d slot %0d, expected %0d/%0d/%0d", id,
                     r.seq, r.part, subcore, r.slot, rec.item.launch.part, rec.subcore, rec.model.slot));
    end
    if (expect_no_reclaim && r.reclaimed)
      fail($sformatf("launch %0d seq %0d: reclaimed set with slack reclaim off", id, r.seq));
    if (rec.buffered.exists(r.seq)) begin
      fail($sformatf("launch %0d: seq %0d retired twice", id, r.seq));
      return;
    end
    rec.buffered[r.seq] = r;
    rec.buffered_lane[r.seq] = lane;
    rec.buffered_window[r.seq] = place_window(r);

    // Step the model through every retire that is now in order
    while (rec.buffered.exists(rec.next_seq[SeqW-1:0])) begin
      int seq = rec.next_seq[SeqW-1:0];
      if (rec.buffered_window[seq] < rec.last_window)
        fail($sformatf("launch %0d seq %0d issued in window %0d, after seq %0d in window %0d", id, seq,
                       rec.buffered_window[seq], seq - 1, rec.last_window));
      rec.last_window = rec.buffered_window[seq];
      compare(rec, rec.buffered[seq], rec.buffered_lane[seq]);
      rec.buffered.delete(seq);
      rec.buffered_lane.delete(seq);
      rec.buffered_window.delete(seq);
      rec.next_seq++;
      rec.retired++;
    end
  endfunction

  // Give the window of a retire's issue, which must lie at or before the retire and within the tag's range
  function int place_window(retire_t r);
    int window = issue_window(r.win, retire_window);
    if ($isunknown(r.win) || retire_window < 0) begin
      fail($sformatf("launch %0d seq %0d: window tag %0d in window %0d of the retire", r.launch_id, r.seq,
                     r.win, retire_window));
      return -1;
    end
    if (retire_window - window > longest_window_lag) longest_window_lag = retire_window - window;
    if (retire_window - window > MaxWindowLag || window < 0)
      fail($sformatf("launch %0d seq %0d: window tag %0d stands for window %0d, retired in window %0d",
                     r.launch_id, r.seq, r.win, window, retire_window));
    return window;
  endfunction

  // Put decode traps on the control lane and everything else on its pipe's lane
  function int expected_lane(step_t s);
    if (s.cause inside {TRAP_ILLEGAL, TRAP_REG_RANGE, TRAP_FETCH_ERR}) return RetireCtrl;
    return s.lane;
  endfunction

  // Count the lines a memory instruction touches, from the model state before it executes
  function void count_lines(ksc_warp_model m);
    ksc_inst i = new(m.code.get(m.pc));
    lanes_t guard;
    lanes_t exec;
    bit lines[bit [24:0]];
    bit aligned = 1;
    if (!i.known_opcode()) return;
    guard = i.guard_en ? (m.preds[i.guard_pred] ^ {WarpSize{i.guard_neg}}) : '1;
    exec = m.active & guard;
    if (i.guard_en) guarded_by_lane[i.retire_lane()]++;
    if (i.opcode == OP_EXIT && exec != '0 && exec != m.active) exits_partial++;
    if (!(i.opcode inside {OP_LDG, OP_STG, OP_LDS, OP_STS}) || exec == '0) return;
    for (int l = 0; l < WarpSize; l++)
      if (exec[l]) begin
        word_t addr = m.regs[i.ra][l] + i.imm;
        if (addr[1:0] != 0) aligned = 0;
        lines[addr[31:7]] = 1;
      end
    if (aligned) lines_count[lines.num()]++;
  endfunction

  function void compare(ksc_warp_record rec, retire_t r, int lane);
    step_t s;
    string what = "";
    int unsigned diverged = rec.model.divergent_branches;
    count_lines(rec.model);
    s = rec.model.step();
    if (rec.model.stack.size() > deepest_stack) deepest_stack = rec.model.stack.size();
    divergent_branches += rec.model.divergent_branches - diverged;
    checked_retires++;
    lane_count[lane]++;
    if (s.cause != TRAP_NONE) cause_count[s.cause]++;
    if (s.after_trap) after_trap_retires++;
    while (rec.model.errors.size() > 0) what = {what, " ", rec.model.errors.pop_front()};
    if (r.pc != s.pc) what = {what, $sformatf(" pc %08h expected %08h;", r.pc, s.pc)};
    if (r.cause != s.cause)
      what = {what, $sformatf(" cause %s expected %s;", r.cause.name(), s.cause.name())};
    if (r.sig != s.sig) what = {what, $sformatf(" sig %08h expected %08h;", r.sig, s.sig)};
    if (lane != expected_lane(s))
      what = {what, $sformatf(" retired on lane %0d, expected %0d;", lane, expected_lane(s))};
    if (what != "") begin
      fail($sformatf("launch %0d seq %0d [%08h %s]:%s", r.launch_id, r.seq, s.pc,
                     disasm(s.inst), what));
      list_kernel(rec);
    end
  endfunction

  function void check_done(done_t d, longint cycle);
    ksc_warp_record rec;
    ksc_warp_model  m;
    int id = d.launch_id;
    string what = "";
    if (!records.exists(id)) begin
      fail($sformatf("completion for unknown launch ID %0d", id));
      return;
    end
    rec = records[id];
    if (rec.done) begin
      fail($sformatf("launch %0d completed twice", id));
      return;
    end
    rec.done = 1;
    completed++;
    if (verbose) $display("[scoreboard] cycle %0d: launch %0d done %s sub-core %0d slot %0d", cycle, id,
                          d.status.name(), d.subcore, d.slot);
    status_count[d.status]++;
    if (d.part != rec.item.launch.part)
      what = {what, $sformatf(" part %0d expected %0d;", d.part, rec.item.launch.part)};
    if (int'(d.subcore) >= TbSubCores)
      what = {what, $sformatf(" sub-core %0d of a core with %0d;", d.subcore, TbSubCores)};

    // Check a rejected launch, with the fields that the distributor gives its own
    if (rec.item.expect_reject) begin
      if (d.status != DONE_REJECTED)
        what = {what, $sformatf(" status %s expected DONE_REJECTED;", d.status.name())};
      if (rec.item.expect_dist_reject) begin
        dist_rejects++;
        if (d.subcore != 0 || d.slot != 0 || d.cause != TRAP_NONE || d.pc != 0)
          what = {what, $sformatf(" distributor rejection with sub-core %0d slot %0d cause %s pc %08h, expected 0/0/TRAP_NONE/0;",
                                  d.subcore, d.slot, d.cause.name(), d.pc)};
      end
      if (what != "") fail($sformatf("launch %0d completion:%s (%s)", id, what,
                                     rec.item.describe()));
      return;
    end

    // Check an executed launch against the model
    m = rec.model;
    if (m != null) resident--;
    if (rec.buffered.size() > 0)
      what = {what, $sformatf(" %0d retires wait behind missing seq %0d;", rec.buffered.size(),
                              rec.next_seq)};
    if (m == null) begin
      rec.subcore = d.subcore;
      rec.slot = d.slot;
      what = {what, $sformatf(" status %s with no instruction retired;", d.status.name())};
    end else begin
      if (d.slot != m.slot || d.subcore != rec.subcore)
        what = {what, $sformatf(" sub-core %0d slot %0d expected %0d/%0d;", d.subcore, d.slot, rec.subcore,
                                m.slot)};
      if (m.trapped) begin
        if (d.status != DONE_TRAP)
          what = {what, $sformatf(" status %s expected DONE_TRAP;", d.status.name())};
        if (d.cause != m.trap_cause)
          what = {what, $sformatf(" cause %s expected %s;", d.cause.name(),
                                  m.trap_cause.name())};
        if (d.pc != m.trap_pc)
          what = {what, $sformatf(" pc %08h expected %08h;", d.pc, m.trap_pc)};
      end else if (!m.finished) begin
        what = {what, $sformatf(" status %s after %0d retires, warp not finished at pc %08h;",
                                d.status.name(), rec.retired, m.pc)};
      end else begin
        if (d.status != DONE_OK)
          what = {what, $sformatf(" status %s expected DONE_OK;", d.status.name())};
        if (d.cause != TRAP_NONE)
          what = {what, $sformatf(" cause %s expected TRAP_NONE;", d.cause.name())};
      end
    end
    if (what != "") begin
      fail($sformatf("launch %0d completion:%s", id, what));
      list_kernel(rec);
    end
  endfunction

  // Compare every word either memory holds
  function void check_memory(ksc_memory actual);
    int unsigned compared;
    int unsigned mismatches;
    bit [33:0] k;
    bit seen[bit [33:0]];
    foreach (actual.words[key]) seen[key] = 1;
    foreach (model_mem.words[key]) seen[key] = 1;
    foreach (seen[key]) begin
      word_t got;
      word_t want;
      if (skip_slice.exists(key[29:14])) continue;
      got = actual.read_key(key);
      want = model_mem.read_key(key);
      compared++;
      if (got != want) begin
        mismatches++;
        if (mismatches <= 10)
          fail($sformatf("memory %s part %0d word %08h = %08h, expected %08h",
                         key[32] ? "shared" : "global", key[31:30], {key[29:0], 2'b00}, got,
                         want));
      end
    end
    if (mismatches > 10) fail($sformatf("memory: %0d mismatching words in all", mismatches));
    $display("[scoreboard] memory: %0d words compared, %0d mismatches", compared, mismatches);
  endfunction

  // Count warps that have retired at least one instruction
  function int unsigned started();
    int unsigned count = 0;
    foreach (records[id]) if (records[id].model != null) count++;
    return count;
  endfunction

  function void check_all_done();
    foreach (records[id])
      if (!records[id].done) begin
        fail($sformatf("launch %0d never completed (%0d retires checked)", id,
                       records[id].retired));
        list_kernel(records[id]);
      end
  endfunction
endclass
