// Design-review and isolation tests

localparam bit [11:0] RegInjectRf = 12'h014;
localparam bit [11:0] RegInjectMask = 12'h018;
localparam bit [11:0] RegUnowned = 12'h01C;
localparam bit [11:0] PartEccCorrected = 12'h28;
localparam bit [11:0] PartTags = 12'h34;
localparam word_t CmdDrain = 32'h2;
localparam word_t CmdKill = 32'h4;
localparam word_t CtrlIrqEnable = 32'h100;
localparam word_t CtrlSlackEnable = 32'h10;
localparam bit [11:0] PartStarveLimit = 12'h20;
localparam word_t FaultStarveBit = 32'h100;
localparam word_t FaultClearAll = 32'h3FF;
localparam int FaultLimit = 16;

// Port use of the register banks, noted by the probe bound into the register file of the sub-core in
// focus. Cycles count from the first cycle out of reset.
class ksc_bank_load;
  static int              focus;
  static string           probes[$];
  static longint          cycles;
  static longint unsigned reads[NumBanks];
  static longint unsigned blocked[NumBanks];
  static int unsigned     busy_run[NumBanks];
  static longint          scrub_reads[NumBanks][$];
  static longint          row_written[NumBanks][128];

  // Give a probe's sub-core: the register files' instance paths differ only in the sub-core, so their
  // sorted order is the sub-core order
  static function int subcore_of(string path);
    string sorted[$] = probes;
    sorted.sort();
    foreach (sorted[i]) if (sorted[i] == path) return i;
    return -1;
  endfunction

  static function void note_scrub_read(int bank);
    scrub_reads[bank].push_back(cycles);
    if (scrub_reads[bank].size() > 256) void'(scrub_reads[bank].pop_front());
  endfunction

  // Give the latest scrub read of a bank at or before a cycle, or -1
  static function longint scrub_read_before(int bank, longint at);
    for (int i = scrub_reads[bank].size() - 1; i >= 0; i--)
      if (scrub_reads[bank][i] <= at) return scrub_reads[bank][i];
    return -1;
  endfunction

  static function bit scrub_read_at(int bank, longint at);
    foreach (scrub_reads[bank][i]) if (scrub_reads[bank][i] == at) return 1;
    return 0;
  endfunction

  // Give the last write of every lane to rows [first, last) of any bank after a cycle, or -1
  static function longint last_row_write(int first, int last, longint after);
    longint found = -1;
    for (int b = 0; b < NumBanks; b++)
      for (int r = first; r < last; r++)
        if (row_written[b][r] > after && row_written[b][r] > found) found = row_written[b][r];
    return found;
  endfunction

  // Give the first write of every lane to rows [first, last) after a cycle, counting only each row's
  // latest write, or -1
  static function longint first_row_write(int first, int last, longint after);
    longint found = -1;
    for (int b = 0; b < NumBanks; b++)
      for (int r = first; r < last; r++)
        if (row_written[b][r] > after && (found < 0 || row_written[b][r] < found)) found = row_written[b][r];
    return found;
  endfunction
endclass

// Scoreboard that also accepts warps that may be killed or halted
class ksc_review_scoreboard extends ksc_scoreboard;
  bit          lossy[int];
  bit          lossy_seq[int][int];
  done_status_e final_status[int];
  int unsigned done_by_part[NumParts];
  int unsigned launched_by_part[NumParts];
  int unsigned killed_retires;
  longint      part_retires[NumParts];
  bit          fault_retired[int];
  int unsigned fault_retires;

  // Trace of APB writes, for the injections that a fault cause must follow
  ksc_window_checker trace;

  function new(ksc_code_image code, ksc_memory model_mem);
    super.new(code, model_mem);
  endfunction

  virtual function void handle(ksc_event ev);
    int id = ev.kind == EVENT_RETIRE ? int'(ev.retire.launch_id) : int'(ev.done.launch_id);
    if (ev.kind == EVENT_RETIRE) part_retires[ev.retire.part]++;
    if (ev.kind == EVENT_DONE) begin
      done_by_part[ev.done.part]++;
      final_status[id] = ev.done.status;
    end
    if (!lossy.exists(id) || !records.exists(id)) begin
      super.handle(ev);
      return;
    end
    if (ev.kind == EVENT_RETIRE) lossy_retire(records[id], ev.retire, ev.lane, ev.cycle, ev.subcore);
    else lossy_done(records[id], ev.done);
  endfunction

  // Take a killed or faulted retire, and compare every other one with the model
  function void lossy_retire(ksc_warp_record rec, retire_t r, int lane, longint cycle, int subcore);
    int id = r.launch_id;
    int seq = r.seq;
    if (rec.done) begin
      fail($sformatf("launch %0d: retire of seq %0d after its completion", id, seq));
      return;
    end
    if (lossy_seq.exists(id) && lossy_seq[id].exists(seq)) begin
      fail($sformatf("launch %0d: seq %0d retired twice", id, seq));
      return;
    end
    if (r.cause inside {TRAP_KILLED, TRAP_FAULT}) begin
      if (rec.buffered.exists(seq) || (rec.model != null && rec.next_seq > seq)) begin
        fail($sformatf("launch %0d: seq %0d retired twice, once as %s", id, seq, r.cause.name()));
        return;
      end
      if (r.part != rec.item.launch.part)
        fail($sformatf("launch %0d seq %0d: killed retire shows part %0d", id, seq, r.part));
      if (rec.subcore < 0) begin
        rec.subcore = subcore;
        rec.slot = r.slot;
        if (slot_owner[subcore][r.slot] != rec.item.launch.part)
          fail($sformatf("launch %0d of partition %0d runs in sub-core %0d slot %0d owned by partition %0d", id,
                         rec.item.launch.part, subcore, r.slot, slot_owner[subcore][r.slot]));
        note_cta_subcore(rec);
      end else if (rec.subcore != subcore || rec.slot != r.slot) begin
        fail($sformatf("launch %0d seq %0d: %s retire in sub-core %0d slot %0d, earlier retires in %0d/%0d", id,
                       seq, r.cause.name(), subcore, r.slot, rec.subcore, rec.slot));
      end
      if (r.sig != 0)
        fail($sformatf("launch %0d seq %0d: %s retire with signature %08h", id, seq,
                       r.cause.name(), r.sig));
      if (r.cause == TRAP_FAULT) begin
        fault_retired[id] = 1;
        fault_retires++;
        if (!may_meet_fault(r, subcore))
          fail($sformatf("launch %0d seq %0d [%08h %s]: cause TRAP_FAULT, but no injection can have reached what it reads",
                         id, seq, r.pc, disasm(code.get(r.pc))));
      end
      lossy_seq[id][seq] = 1;
      killed_retires++;
      return;
    end
    check_retire(r, lane, cycle, subcore);
  endfunction

  // Tell whether an instruction may have met an injected error. A register read can meet a word of its
  // bank with two flipped bits, from one injection or two, in its own sub-core. A BRA, SYNC or EXIT can
  // meet a mask or stack entry of its own slot. Rows are not compared, because the block that a warp was
  // given is not seen at the ports.
  function bit may_meet_fault(retire_t r, int subcore);
    ksc_inst   inst = new(code.get(r.pc));
    bit [63:0] sources = inst.reads();
    int        flips[bit [31:0]];
    bit        double_bank[NumBanks];
    if (trace == null || trace.now == null) return 0;
    foreach (trace.now.accesses[i]) begin
      ksc_apb_access_t a = trace.now.accesses[i];
      if (!a.write || a.error) continue;
      if (a.addr == RegInjectRf && int'(a.data[28]) == subcore) begin
        bit [31:0] word_key = {18'b0, a.data[13:0]};
        if (flips.exists(word_key)) flips[word_key] += a.data[26] ? 2 : 1;
        else flips[word_key] = a.data[26] ? 2 : 1;
        if (flips[word_key] >= 2) double_bank[a.data[1:0]] = 1;
      end
      if (a.addr == RegInjectMask && int'(a.data[10]) == subcore && a.data[4:0] == r.slot &&
          inst.opcode inside {OP_BRA, OP_SYNC, OP_EXIT})
        return 1;
    end
    for (int reg_index = 0; reg_index < 64; reg_index++)
      if (sources[reg_index] && double_bank[(reg_index + int'(r.slot)) % NumBanks]) return 1;
    return 0;
  endfunction

  // Accept KILLED or FAULTED, and check OK and TRAP against the model
  function void lossy_done(ksc_warp_record rec, done_t d);
    int id = d.launch_id;
    ksc_warp_model m = rec.model;
    if (rec.done) begin
      fail($sformatf("launch %0d completed twice", id));
      return;
    end
    rec.done = 1;
    completed++;
    status_count[d.status]++;
    if (m != null) resident--;
    if (d.part != rec.item.launch.part)
      fail($sformatf("launch %0d completion: part %0d expected %0d", id, d.part,
                     rec.item.launch.part));
    if (rec.subcore >= 0 && (d.subcore != rec.subcore || d.slot != rec.slot))
      fail($sformatf("launch %0d completion: sub-core %0d slot %0d, its retires came from %0d/%0d", id,
                     d.subcore, d.slot, rec.subcore, rec.slot));
    if (rec.item.expect_dist_reject && (d.status != DONE_REJECTED || d.subcore != 0 || d.slot != 0))
      fail($sformatf("launch %0d completion: %s sub-core %0d slot %0d, expected REJECTED by the distributor",
                     id, d.status.name(), d.subcore, d.slot));
    check_no_gap(rec, id);
    case (d.status)
      DONE_KILLED, DONE_FAULTED: ;
      DONE_OK:
        if (m == null || !m.finished || rec.buffered.size() > 0)
          fail($sformatf("launch %0d completed OK before its warp finished", id));
      DONE_TRAP:
        if (!(d.cause == TRAP_FAULT && fault_retired.exists(id)) &&
            (m == null || !m.trapped || d.cause != m.trap_cause))
          fail($sformatf("launch %0d completed TRAP %s, not predicted", id, d.cause.name()));
      default:
        if (!rec.item.expect_reject)
          fail($sformatf("launch %0d completed %s", id, d.status.name()));
    endcase
  endfunction

  // Check every seq up to the last one retired, since an issued instruction must retire once
  function void check_no_gap(ksc_warp_record rec, int id);
    int last = int'(rec.next_seq) - 1;
    foreach (rec.buffered[seq]) if (seq > last) last = seq;
    if (lossy_seq.exists(id)) foreach (lossy_seq[id][seq]) if (seq > last) last = seq;
    for (int seq = rec.next_seq; seq <= last; seq++)
      if (!rec.buffered.exists(seq) && !(lossy_seq.exists(id) && lossy_seq[id].exists(seq))) begin
        fail($sformatf("launch %0d completed without a retire of seq %0d (last seq %0d)", id, seq,
                       last));
        return;
      end
  endfunction

  function int unsigned started_in(int part);
    int unsigned count = 0;
    foreach (records[id])
      if (records[id].model != null && records[id].item.launch.part == part) count++;
    return count;
  endfunction

  // Give the slot of a resident warp of a partition, or -1
  function int resident_slot(int part);
    foreach (records[id])
      if (records[id].model != null && !records[id].done && records[id].item.launch.part == part)
        return records[id].model.slot;
    return -1;
  endfunction

  // Give the INJECT_MASK slot and sub-core fields of a resident warp of a partition, or -1
  function int resident_target(int part);
    foreach (records[id])
      if (records[id].model != null && !records[id].done && records[id].item.launch.part == part)
        return records[id].model.slot | (records[id].subcore << 10);
    return -1;
  endfunction
endclass

// Kernel shapes used by the review tests
typedef enum {
  SHAPE_ALU,
  SHAPE_FMA,
  SHAPE_SAME_BANK,
  SHAPE_NOISE,
  SHAPE_NOISE_FMA,
  SHAPE_CONFLICT,
  SHAPE_CONFLICT_FMA,
  SHAPE_LOSSY,
  SHAPE_BANK0_MIX,
  SHAPE_BANK0_LOAD,
  SHAPE_BANK0_INT,
  SHAPE_BANK_FLOOD
} review_shape_e;

class ksc_review_test extends ksc_test;
  ksc_review_scoreboard rsb;
  ksc_kernel_gen        body_gen;
  word_t                code_next = 32'h0400_0000;
  bit                   stop_feed;
  int                   flood_bank;
  bit                   watch_part[NumParts];
  int unsigned          watch_hits[NumParts];
  int unsigned          accepted_by_part[NumParts];

  // Sub-core whose register file takes the injections and the bank probe's focus
  int                   rf_subcore = TbSubCores - 1;

  function new(string name, ksc_env env);
    super.new(name, env);
    rsb = new(env.code, env.model_mem);
    rsb.verbose = env.sb.verbose;
    rsb.trace = env.window;
    env.sb = rsb;
    body_gen = new();
    void'($value$plusargs("RF_SUBCORE=%d", rf_subcore));
    ksc_bank_load::focus = rf_subcore;
  endfunction

  // Scale a count of warps per sub-core to the whole core
  function int per_core(int count);
    return count * TbSubCores;
  endfunction

  function word_t next_code();
    code_next += 32'h0001_0000;
    return code_next;
  endfunction

  // Build the generator's pointer prologue, then the body of a shape
  function ksc_kernel build(string name, review_shape_e shape, int regs, int length,
                            bit dump, int part = 0);
    ksc_kernel k;
    ksc_kernel_gen g = body_gen;
    g.body_length = 0;
    g.dump_registers = 0;
    g.divergence_depth = shape inside {SHAPE_NOISE, SHAPE_NOISE_FMA, SHAPE_CONFLICT,
                                       SHAPE_CONFLICT_FMA} ? 2 : 0;
    g.weight_int = shape inside {SHAPE_NOISE_FMA, SHAPE_CONFLICT_FMA} ? 10 : 40;
    g.weight_fp = shape inside {SHAPE_NOISE_FMA, SHAPE_CONFLICT_FMA} ? 60 : 45;
    g.weight_mem = shape inside {SHAPE_NOISE, SHAPE_NOISE_FMA} ? 30 : 0;
    g.weight_const = 10;
    k = g.generate_kernel(name, next_code(), regs);
    void'(k.words.pop_back());

    // Give the value registers FP constants
    for (int r = ksc_kernel_gen::FirstFree; r < regs; r++)
      void'(k.add(ksc_asm::mov(r, g.fp_constant())));

    while (k.words.size() < length) begin
      case (shape)
        SHAPE_ALU: void'(k.add(g.body_op()));
        SHAPE_FMA: void'(k.add(fma_op(g)));
        SHAPE_SAME_BANK: void'(k.add(same_bank_op(g, regs)));
        SHAPE_NOISE, SHAPE_NOISE_FMA: begin
          g.emit_block(k, 6, 2);
          void'(k.add(same_bank_op(g, regs)));
          void'(k.add(same_bank_op(g, regs)));
          void'(k.add(ksc_asm::ldg(g.pick_dest(), ksc_kernel_gen::RegStrided,
                                   4 * $urandom_range(0, 63))));
        end
        SHAPE_CONFLICT, SHAPE_CONFLICT_FMA: begin
          g.emit_block(k, 6, 2);
          repeat (3) void'(k.add(same_bank_op(g, regs)));
        end
        SHAPE_LOSSY: begin
          int roll = $urandom_range(0, 9);
          if (roll < 3) void'(k.add(g.int_op()));
          else if (roll < 6) void'(k.add(g.fp_op()));
          else if (roll < 8) void'(k.add(same_bank_op(g, regs)));
          else void'(k.add(ksc_asm::ldg(g.pick_dest(), ksc_kernel_gen::RegStrided,
                                        4 * $urandom_range(0, 63))));
        end
        SHAPE_BANK_FLOOD: flood_ops(k, g, part, 12);
        default: void'(k.add(bank0_op(g, shape, part)));
      endcase
    end

    // Store the registers, unless the warp may be killed
    if (dump)
      for (int r = 0; r < regs; r++)
        void'(k.add(ksc_asm::stg(ksc_kernel_gen::RegLinear, ksc_kernel_gen::DumpBase + 128 * r, r)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function inst_word_t fma_op(ksc_kernel_gen g);
    int rd = g.pick_dest();
    case ($urandom_range(0, 5))
      0: return ksc_asm::fadd(rd, g.pick_source(), g.pick_source(), g.pick_rm());
      1: return ksc_asm::fmul(rd, g.pick_source(), g.pick_source(), g.pick_rm());
      2: return ksc_asm::hfma2(rd, g.pick_source(), g.pick_source(), g.pick_source(), g.pick_rm());
      3: return ksc_asm::fdot2(rd, g.pick_source(), g.pick_source(), g.pick_source(), g.pick_rm());
      default: return ksc_asm::ffma(rd, g.pick_source(), g.pick_source(), g.pick_source(),
                                    g.pick_rm());
    endcase
  endfunction

  // Read three registers of one bank, since r, r+4 and r+8 share a bank in every slot
  function inst_word_t same_bank_op(ksc_kernel_gen g, int regs);
    int r;
    int rd;
    if (regs < 16) return g.fp_op();
    r = $urandom_range(ksc_kernel_gen::FirstFree, regs - 9);
    rd = g.pick_dest();
    case ($urandom_range(0, 7))
      0: return ksc_asm::imad(rd, r, r + 4, r + 8);
      1: return ksc_asm::idp4(rd, r, r + 4, r + 8, $urandom_range(0, 1), $urandom_range(0, 1));
      2: return ksc_asm::hfma2(rd, r, r + 4, r + 8, g.pick_rm());
      3: return ksc_asm::fdot2(rd, r, r + 4, r + 8, g.pick_rm());
      default: return ksc_asm::ffma(rd, r, r + 4, r + 8, g.pick_rm());
    endcase
  endfunction

  // Read three registers of flood_bank, given slots of partition p with slot mod 4 equal to p, into
  // registers that no flood op reads. Then push and pop one stack entry, so the divergence unit is busy
  // too.
  function void flood_ops(ksc_kernel k, ksc_kernel_gen g, int part, int count);
    int first = 4 + (flood_bank - part + NumBanks) % NumBanks;
    int dests[$];
    int push;
    for (int r = ksc_kernel_gen::FirstFree; r < 16; r++)
      if (r != first && r != first + 4 && r != first + 8) dests.push_back(r);
    for (int n = 0; n < count; n++) begin
      int rd = dests[$urandom_range(0, dests.size() - 1)];
      case (n % 6)
        0, 4: void'(k.add(ksc_asm::imad(rd, first, first + 4, first + 8)));
        2: void'(k.add(ksc_asm::idp4(rd, first, first + 4, first + 8, n[3], n[4])));
        3: void'(k.add(ksc_asm::fdot2(rd, first, first + 4, first + 8, g.pick_rm())));
        5: void'(k.add(ksc_asm::hfma2(rd, first, first + 4, first + 8, g.pick_rm())));
        default: void'(k.add(ksc_asm::ffma(rd, first, first + 4, first + 8, g.pick_rm())));
      endcase
    end
    push = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
  endfunction

  // Write only registers in bank 0, given slots of partition p with slot mod 4 equal to p - 1
  function inst_word_t bank0_op(ksc_kernel_gen g, review_shape_e shape, int part);
    int rd;
    int roll = $urandom_range(0, 9);
    do rd = $urandom_range(6, 15); while ((rd + part - 1) % 4 != 0);
    if (shape == SHAPE_BANK0_LOAD || (shape == SHAPE_BANK0_MIX && roll < 3))
      return ksc_asm::lds(rd, ksc_kernel_gen::RegStrided, 4 * $urandom_range(0, 63));
    if (shape == SHAPE_BANK0_INT || roll < 7)
      return ksc_asm::ri(OP_IADD, rd, $urandom_range(6, 15), $urandom_range(1, 99));
    if (roll == 9)
      return ksc_asm::hfma2(rd, $urandom_range(6, 15), $urandom_range(6, 15), $urandom_range(6, 15));
    return ksc_asm::ffma(rd, $urandom_range(6, 15), $urandom_range(6, 15), $urandom_range(6, 15));
  endfunction

  // Launch a kernel, and mark it as one that may end KILLED or FAULTED
  task launch_kernel(ksc_kernel k, int part, int regs, bit may_die, output ksc_launch_item item);
    item = env.make_launch(k, part, regs);
    if (may_die) rsb.lossy[item.launch.launch_id] = 1;
    rsb.launched_by_part[part]++;
    env.launch(item);
  endtask

  task launch_shape(int part, review_shape_e shape, int regs, int length, int count,
                    bit may_die = 0);
    ksc_launch_item item;
    for (int n = 0; n < count; n++)
      launch_kernel(build($sformatf("p%0d_%s_%0d", part, shape.name(), rsb.launched_by_part[part]),
                          shape, regs, length, !may_die, part), part, regs, may_die, item);
  endtask

  // Keep a partition supplied with warps until stop_feed is set
  task keep_fed(int part, review_shape_e shape, int regs, int length, int depth,
                review_shape_e busy_shape = SHAPE_CONFLICT, int busy_length = 240,
                review_shape_e straight_shape = SHAPE_SAME_BANK, int busy_depth = 0);
    int slow_ids[$];
    int busy_ids[$];
    int turn = 0;
    ksc_launch_item item;
    while (!stop_feed) begin
      // Count each class apart, so slow warps cannot crowd out the busy ones
      for (int i = slow_ids.size() - 1; i >= 0; i--)
        if (rsb.records.exists(slow_ids[i]) && rsb.records[slow_ids[i]].done) slow_ids.delete(i);
      for (int i = busy_ids.size() - 1; i >= 0; i--)
        if (rsb.records.exists(busy_ids[i]) && rsb.records[busy_ids[i]].done) busy_ids.delete(i);
      if (slow_ids.size() < depth) begin
        launch_kernel(build($sformatf("p%0d_%s_%0d", part, shape.name(), rsb.launched_by_part[part]),
                            shape, regs, length, 1, part), part, regs, 0, item);
        slow_ids.push_back(item.launch.launch_id);
      end else if (busy_ids.size() < busy_depth) begin
        review_shape_e pick = turn % 2 == 0 ? busy_shape : straight_shape;
        turn++;
        launch_kernel(build($sformatf("p%0d_%s_%0d", part, pick.name(), rsb.launched_by_part[part]),
                            pick, regs, busy_length, 1, part), part, regs, 0, item);
        busy_ids.push_back(item.launch.launch_id);
      end else begin
        repeat (16) @(posedge env.vif.clk);
      end
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge env.vif.clk);
  endtask

  task read_state(int part, output part_state_e state, output word_t fault);
    word_t data;
    env.apb.read(part_reg(part, PartState), data);
    state = part_state_e'(data[2:0]);
    env.apb.read(part_reg(part, PartFault), fault);
  endtask

  // Poll STATE until it shows a state, and give the cycles taken
  task wait_state(int part, part_state_e want, int limit, output int waited);
    word_t data;
    longint start = ksc_clock::cycle;
    do begin
      env.apb.read(part_reg(part, PartState), data);
      if (data[2:0] == want) break;
      wait_cycles(4);
    end while (ksc_clock::cycle - start < limit);
    waited = ksc_clock::cycle - start;
    if (data[2:0] != want)
      env.sb.fail($sformatf("partition %0d in state %0d after %0d cycles, expected %s", part,
                            data[2:0], waited, want.name()));
    else
      $display("[test] %s: partition %0d reached %s after %0d cycles", name, part, want.name(),
               waited);

    // Check a partition at rest holds no memory tag
    if (data[2:0] == want && want inside {PART_DISABLED, PART_HALTED}) begin
      env.apb.read(part_reg(part, PartTags), data);
      if (data[6:0] != 0)
        env.sb.fail($sformatf("partition %0d holds %0d memory tags in %s", part, data[6:0],
                              want.name()));
    end
  endtask

  task expect_state(int part, part_state_e want, string when);
    word_t data;
    env.apb.read(part_reg(part, PartState), data);
    if (data[2:0] != want)
      env.sb.fail($sformatf("partition %0d state %0d %s, expected %s", part, data[2:0], when,
                            want.name()));
  endtask

  // Write a register and count cycles from its access phase until a fault shows at the ports
  task timed_fault_write(bit [11:0] addr, word_t data, int part, fault_class_e cls,
                         output int latency);
    longint access;
    int to_status;
    int to_irq;
    timed_fault_split(addr, data, part, cls, access, to_status, to_irq);
    latency = (to_irq < 0 || to_status < 0) ? -1 : (to_irq > to_status ? to_irq : to_status);
  endtask

  // Give the cycle of the access phase, and the cycles from it to the class on fault_status_o and to
  // irq_o, each -1 when not seen within the limit
  task timed_fault_split(bit [11:0] addr, word_t data, int part, fault_class_e cls,
                         output longint access, output int to_status, output int to_irq,
                         input int limit = 400);
    bit written = 0;
    int edge_count = 0;
    int access_edge = -1;
    int irq_seen = -1;
    int class_seen = -1;
    int subcore = addr == RegInjectRf ? int'(data[28]) : addr == RegInjectMask ? int'(data[10]) : -1;
    access = -1;
    fork
      begin
        env.apb.write(addr, data);
        written = 1;
      end
    join_none
    while ((irq_seen < 0 || class_seen < 0) && edge_count < limit) begin
      @(posedge env.vif.clk);
      edge_count++;
      if (access_edge < 0 && env.vif.psel && env.vif.penable && env.vif.pwrite && env.vif.paddr == addr)
      begin
        access_edge = edge_count;
        access = ksc_clock::cycle;
      end
      if (access_edge >= 0 && irq_seen < 0 && env.vif.irq[part] === 1'b1) irq_seen = edge_count;
      if (access_edge >= 0 && class_seen < 0 && env.vif.fault_status[part].fault === cls) begin
        class_seen = edge_count;
        if (subcore >= 0 && env.vif.fault_status[part].fault_subcore !== subcore)
          env.sb.fail($sformatf("write %03h = %08h: partition %0d shows its fault from sub-core %0d, injected into %0d",
                                addr, data, part, env.vif.fault_status[part].fault_subcore, subcore));
      end
    end
    wait (written);
    to_status = class_seen < 0 ? -1 : class_seen - access_edge;
    to_irq = irq_seen < 0 ? -1 : irq_seen - access_edge;
    $display("[test] %s: write %03h = %08h, irq_o[%0d] after %0d cycles, class %s after %0d cycles",
             name, addr, data, part, to_irq, cls.name(), to_status);
  endtask

  // Write a register, then poll UNOWNED until bit 1 shows, and give the cycles from the write's access
  // phase to the access phase of the read that first saw it, or -1
  task timed_unowned_write(bit [11:0] addr, word_t data, output int latency, output longint access,
                           input int limit = 40);
    longint seen;
    word_t unowned;
    @(posedge env.vif.clk);
    access = ksc_bank_load::cycles + 2;
    env.apb.write(addr, data);
    do begin
      seen = ksc_bank_load::cycles + 2;
      env.apb.read(RegUnowned, unowned);
    end while (!unowned[1] && seen - access < limit);
    latency = unowned[1] ? int'(seen - access) : -1;
    $display("[test] %s: write %03h = %08h, UNOWNED[1] seen %0d cycles after its access phase", name,
             addr, data, latency);
  endtask

  function word_t inject_rf(int bank, int row, int word, int bit0, int bit1, bit two_bits,
                            bit verify, int subcore = -1);
    word_t value = '0;
    value[28] = subcore < 0 ? rf_subcore : subcore;
    value[1:0] = bank;
    value[8:2] = row;
    value[13:9] = word;
    value[19:14] = bit0;
    value[25:20] = bit1;
    value[26] = two_bits;
    value[27] = verify;
    return value;
  endfunction

  // Give an INJECT_MASK value for a slot of a sub-core
  function word_t inject_mask(int slot, int subcore, bit stack = 0, int entry = 0);
    word_t value = '0;
    value[4:0] = slot;
    value[5] = stack;
    value[9:6] = entry;
    value[10] = subcore;
    return value;
  endfunction

  // Write an injection, retrying while the register file refuses it as busy
  task write_inject(word_t value);
    word_t unused_data;
    bit refused;
    do begin
      env.apb.access(1, RegInjectRf, value, 4'hF, 3'b001, unused_data, refused);
    end while (refused);
  endtask

  // Fail on any fault shown by a partition whose watch bit is set
  task watch_faults();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n && env.vif.launch_valid && env.vif.launch_ready[env.vif.launch.part])
        accepted_by_part[env.vif.launch.part]++;
      for (int p = 0; p < NumParts; p++)
        if (watch_part[p] && (env.vif.irq[p] !== 1'b0 || env.vif.fault_status[p].fault !== FAULT_NONE ||
                              env.vif.fault_status[p].halted !== 1'b0)) begin
          if (watch_hits[p] == 0)
            env.sb.fail($sformatf("partition %0d shows a fault: state %0d class %0d irq %b", p,
                                  env.vif.fault_status[p].state, env.vif.fault_status[p].fault,
                                  env.vif.irq[p]));
          watch_hits[p]++;
        end
    end
  endtask

  // Take over the fault check of a partition that the test makes fault
  function void expect_faults(int part);
    env.monitor.fault_reported[part] = 1;
  endfunction

  task check_completions(int part, done_status_e allowed[$], string what);
    foreach (rsb.records[id]) begin
      ksc_warp_record rec = rsb.records[id];
      if (rec.item.launch.part != part || !rsb.lossy.exists(id)) continue;
      if (!rec.done) env.sb.fail($sformatf("%s: launch %0d of partition %0d has not completed",
                                           what, id, part));
      else if (!(rsb.final_status[id] inside {allowed}))
        env.sb.fail($sformatf("%s: launch %0d completed %s", what, id,
                              rsb.final_status[id].name()));
    end
  endtask

  virtual task run();
    env.start();
    fork
      watch_faults();
    join_none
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
    $display("[test] %s: %0d killed or faulted retires (%0d with cause fault), %0d launches that could be killed",
             name, rsb.killed_retires, rsb.fault_retires, rsb.lossy.num());
  endtask
endclass

// Partition 0 issue rate per window under interference from partitions 1 to 3
class ksc_isolation_test extends ksc_review_test;
  string         variant;
  review_shape_e p0_shape = SHAPE_ALU;
  review_shape_e noise_shape = SHAPE_NOISE;
  review_shape_e busy_shape = SHAPE_CONFLICT;
  review_shape_e straight_shape = SHAPE_SAME_BANK;
  int            p0_warps = 8;
  int            p0_length = 760;
  int            noise_regs = 16;
  int            noise_depth = 3;
  int            busy_depth = 5;
  bit            split_roles = 1;
  int            solo_windows = 4;
  int            busy_windows = 8;
  bit            enforce = 1;
  bit            bank0_slots;
  bit            solo_only_part0 = 1;
  int            level[NumParts] = '{3, 0, 0, 0};
  int            starve_limit = 64;

  function new(ksc_env env, string name, string variant);
    super.new(name, env);
    this.variant = variant;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
    env.monitor.done_stall_percent = 0;
    case (variant)
      "equal": begin
        level = '{0, 0, 0, 0};
        enforce = 0;
      end
      "fma": begin
        p0_shape = SHAPE_FMA;
        noise_shape = SHAPE_NOISE_FMA;
        busy_shape = SHAPE_CONFLICT_FMA;
        straight_shape = SHAPE_FMA;
      end
      "samebank": p0_shape = SHAPE_SAME_BANK;
      "saturate", "saturate_equal": begin
        if (variant == "saturate_equal") begin
          level = '{0, 0, 0, 0};
          enforce = 0;
        end
        noise_shape = SHAPE_ALU;
        busy_shape = SHAPE_ALU;
        straight_shape = SHAPE_ALU;
      end
      "onebank": begin
        noise_shape = SHAPE_BANK0_MIX;
        busy_shape = SHAPE_BANK0_INT;
        straight_shape = SHAPE_BANK0_INT;
        bank0_slots = 1;
      end
      "case1": begin
        level = '{3, 2, 2, 0};
        bank0_slots = 1;
        env.memory.latency_min = 30;
        env.memory.latency_max = 30;
      end
      default: ;
    endcase
    void'($value$plusargs("NOISE_DEPTH=%d", noise_depth));
    void'($value$plusargs("BUSY_DEPTH=%d", busy_depth));
    void'($value$plusargs("ISOLATION_STARVE=%d", starve_limit));

    // Give every sub-core the load of the single sub-core scenario
    p0_warps = per_core(p0_warps);
    noise_depth = per_core(noise_depth);
    busy_depth = per_core(busy_depth);
    if ($test$plusargs("MIXED_ROLES")) split_roles = 0;

    // Partition 0 may be passed over at equal levels, so only a partition 0 above the others is armed
    if (level[0] <= level[1] || level[0] <= level[2] || level[0] <= level[3]) starve_limit = 0;
  endfunction

  virtual task configure();
    // Make room for a collector minimum of 3 on partition 0
    for (int p = 1; p < NumParts; p++) env.apb.write(part_reg(p, PartCuMin), 1);
    env.apb.write(part_reg(0, PartCuMin), 3);
    for (int p = 0; p < NumParts; p++) env.apb.write(part_reg(p, PartCtrl), level[p]);

    // Arm the starvation watchdog of partition 0 with its interrupt, which must never rise
    if (starve_limit > 0) begin
      env.apb.write(part_reg(0, PartCtrl), level[0] | CtrlIrqEnable);
      env.apb.write(part_reg(0, PartStarveLimit), starve_limit);
      watch_part[0] = 1;
    end

    // Give partition p the slots with slot mod 4 equal to p - 1, so each can aim at bank 0
    if (bank0_slots) begin
      bit [1:0] owner[NumSlots];
      for (int s = 0; s < NumSlots; s++) owner[s] = 2'((s + 1) % 4);
      env.set_slot_owners(owner);
    end
    env.enable(0);
    $display("[test] %s: levels %0d %0d %0d %0d, budgets 256, CU_MIN 3 1 1 1, memory latency %0d",
             name, level[0], level[1], level[2], level[3], env.memory.latency_min);
  endtask

  // Read ISSUED of partition 0 once for each complete window, and note the window it reports
  task measure(int windows, string phase, output int counts[$], output int own[$]);
    word_t position;
    word_t issued;
    counts.delete();
    own.delete();
    for (int w = 0; w < windows; w++) begin
      env.apb.read(RegWindow, position);
      wait_cycles(1024 - position[9:0] + 16);
      env.apb.read(part_reg(0, PartIssued), issued);
      counts.push_back(issued[10:0]);
      own.push_back(env.window.current_window() - 1);
      $display("[test] %s: %s window %0d, partition 0 issued %0d (sub-core 1 %0d), retires by partition %0d %0d %0d %0d",
               name, phase, own[w], issued[10:0], issued[26:16], rsb.part_retires[0], rsb.part_retires[1],
               rsb.part_retires[2], rsb.part_retires[3]);
    end
  endtask

  int solo_windows_seen[$];
  int busy_windows_seen[$];
  int solo_issued[$];
  int busy_issued[$];

  virtual task stimulus();
    // Run partition 0 alone
    launch_shape(0, p0_shape, 16, p0_length, p0_warps);
    while (rsb.started_in(0) < p0_warps) wait_cycles(8);
    wait_cycles(1024);
    measure(solo_windows, "solo", solo_issued, solo_windows_seen);

    // Add the interference and let the memory fill up
    for (int p = 1; p < NumParts; p++) env.enable(p);
    for (int p = 1; p < NumParts; p++) begin
      automatic int part = p;
      fork
        if (variant == "case1")
          keep_fed(part, part == 3 ? SHAPE_BANK0_INT : SHAPE_BANK0_LOAD, noise_regs,
                   part == 3 ? 240 : 36,
                   noise_depth + busy_depth);
        else if (split_roles)
          keep_fed(part, part == 1 ? noise_shape : part == 2 ? busy_shape : straight_shape,
                   noise_regs, part == 1 && noise_shape != SHAPE_ALU ? 40 : 240,
                   noise_depth + busy_depth);
        else
          keep_fed(part, noise_shape, noise_regs, 48, noise_depth, busy_shape, 240,
                   straight_shape, busy_depth);
      join_none
    end
    wait_cycles(2048);
    measure(busy_windows, "loaded", busy_issued, busy_windows_seen);
    stop_feed = 1;
    if (rsb.done_by_part[0] > 0)
      env.sb.fail($sformatf("%0d partition 0 warps finished before the measurement ended, so it lacked a ready warp",
                            rsb.done_by_part[0]));
    $display("[test] %s: interference retires by partition 1 %0d, 2 %0d, 3 %0d; memory up to %0d outstanding",
             name, rsb.part_retires[1], rsb.part_retires[2], rsb.part_retires[3],
             env.memory.max_outstanding);
    if (starve_limit > 0) begin
      word_t fault;
      env.apb.read(part_reg(0, PartFault), fault);
      $display("[test] %s: partition 0 FAULT %08h with WD_STARVE %0d", name, fault, starve_limit);
      if (fault != 0) env.sb.fail($sformatf("partition 0 FAULT %08h with WD_STARVE %0d", fault, starve_limit));
    end
  endtask

  // Judge the target on the own count, once every instruction of the measured windows has retired
  virtual task run();
    super.run();
    for (int sc = 0; sc < TbSubCores; sc++)
      void'(env.window.isolation_figure(0, solo_windows_seen, busy_windows_seen,
                                        variant == "" ? "required" : variant, env.sb, enforce, 250, 0.98, sc));
  endtask
endclass

// Reset of the core alone while the memory and I-cache keep an old request
class ksc_stale_reset_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("stale_reset", env);
    env.memory.keep_over_reset = 1;
    env.icache.keep_over_reset = 1;
    env.memory.latency_min = 400;
    env.memory.latency_max = 400;
  endfunction

  // Make a kernel whose first memory access is a load, then exit
  function ksc_kernel load_kernel(string name, word_t offset);
    ksc_kernel k = build(name, SHAPE_ALU, 8, 0, 0);
    k.words.delete();
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::shli(1, 1, 2)));
    void'(k.add(ksc_asm::s2r(2, SR_ARG)));
    void'(k.add(ksc_asm::iadd(1, 1, 2)));
    void'(k.add(ksc_asm::ldg(3, 1, offset)));
    void'(k.add(ksc_asm::iaddi(4, 3, 1)));
    void'(k.add(ksc_asm::stg(1, offset + 32'h100, 4)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Reset the core alone, then configure it again
  task core_reset();
    ksc_launch_item item;
    #3 env.vif.rst_n = 0;
    while (env.launcher.todo.try_get(item) != 0) item = null;
    wait_cycles(3);
    env.sb.abandon_all();
    rsb.lossy.delete();
    env.model_mem.copy_from(env.mem);
    env.reset(5);
    env.wait_init();
    env.enable(0);
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    longint accepted;
    int pending;

    // Reset 50 cycles after a load is accepted, with its response still held
    launch_kernel(load_kernel("old_load", 32'h0), 0, 8, 0, item);
    while (!(env.vif.mem_req_valid && env.vif.mem_req_ready)) @(posedge env.vif.clk);
    accepted = ksc_clock::cycle;
    $display("[test] %s: old load accepted on tag %0d at cycle %0d", name, env.vif.mem_req.tag,
             accepted);
    wait_cycles(50);
    pending = env.memory.pending.size();
    core_reset();
    $display("[test] %s: core reset at cycle %0d with %0d memory responses held", name,
             accepted + 50, pending);
    if (pending == 0) env.sb.fail("the memory model held no request over the reset");
    env.memory.latency_min = 20;
    env.memory.latency_max = 60;
    launch_kernel(load_kernel("new_load", 32'h0000_0800), 0, 8, 0, item);
    while (!(env.vif.mem_req_valid && env.vif.mem_req_ready)) @(posedge env.vif.clk);
    $display("[test] %s: first load after the reset accepted on tag %0d at cycle %0d", name,
             env.vif.mem_req.tag, ksc_clock::cycle);
    env.wait_done();
    $display("[test] %s: new load warp done at cycle %0d, old response was due at cycle %0d", name,
             ksc_clock::cycle, accepted + 400);
    env.wait_ports_idle();

    // Reset again with a late fetch response held
    env.icache.latency_min = 400;
    env.icache.latency_max = 400;
    launch_kernel(load_kernel("old_fetch", 32'h0000_1000), 0, 8, 0, item);
    while ((env.vif.icache_req_valid & env.vif.icache_req_ready) == '0) @(posedge env.vif.clk);
    accepted = ksc_clock::cycle;
    for (int sc = 0; sc < TbSubCores; sc++)
      if (env.vif.icache_req_valid[sc] && env.vif.icache_req_ready[sc])
        $display("[test] %s: old fetch of %08h accepted on tag %0d of sub-core %0d at cycle %0d", name,
                 env.vif.icache_req[sc].addr, env.vif.icache_req[sc].tag, sc, accepted);
    wait_cycles(50);
    pending = env.icache.pending_count();
    core_reset();
    if (pending == 0) env.sb.fail("the I-cache model held no request over the reset");
    env.icache.latency_min = 1;
    env.icache.latency_max = 12;
    launch_kernel(load_kernel("new_fetch", 32'h0000_1800), 0, 8, 0, item);
    while ((env.vif.icache_req_valid & env.vif.icache_req_ready) == '0) @(posedge env.vif.clk);
    $display("[test] %s: first fetch after the reset accepted at cycle %0d", name, ksc_clock::cycle);
  endtask
endclass

// Latent double-bit error in an unused row, halt, recovery and a full scrub pass
class ksc_latent_error_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("latent_error", env);
  endfunction

  virtual task configure();
    env.enable(0);
    env.apb.write(part_reg(1, PartCtrl), CtrlIrqEnable);
    env.enable(1);
    expect_faults(1);
  endtask

  virtual task stimulus();
    int latency;
    int waited;
    part_state_e state;
    word_t fault;
    done_status_e faulted[$] = '{DONE_FAULTED, DONE_KILLED};

    // Run clean warps on partition 0 and two warps of one block on partition 1
    launch_random(4);
    launch_shape(1, SHAPE_LOSSY, 8, 600, 2, 1);
    while (rsb.started_in(1) < 2) wait_cycles(8);

    // Inject into row 63 (block 31), which the two warps do not use
    timed_fault_write(RegInjectRf, inject_rf(2, 63, 5, 3, 17, 1, 1), 1, FAULT_ECC_DOUBLE, latency);
    if (latency < 0 || latency > FaultLimit)
      env.sb.fail($sformatf("double-bit injection reported after %0d cycles", latency));
    wait_state(1, PART_HALTED, 3000, waited);
    read_state(1, state, fault);
    if (!fault[0]) env.sb.fail($sformatf("FAULT of partition 1 is %08h, ecc_double clear", fault));
    while (rsb.done_by_part[1] < 2) wait_cycles(8);
    check_completions(1, faulted, "halt");

    // Clear the fault, enable again with a 2,048-cycle scrub pass
    env.apb.write(part_reg(1, PartFault), FaultClearAll);
    wait_state(1, PART_DISABLED, 100, waited);
    env.apb.write(RegScrubInterval, 16);
    env.enable(1);
    watch_part[1] = 1;
    launch_shape(1, SHAPE_ALU, 8, 900, 2);
    launch_random(2, 50);
    env.wait_done();
    wait_cycles(2500);
    read_state(1, state, fault);
    $display("[test] %s: partition 1 state %s, FAULT %08h after more than one scrub pass", name,
             state.name(), fault);
    if (state != PART_RUNNING || fault != 0)
      env.sb.fail($sformatf("partition 1 halted again after recovery: state %s FAULT %08h",
                            state.name(), fault));
  endtask
endclass

// Latent double-bit error reached by the scrubber at every cycle around an enable, and verified
// injections into the region while it is cleared
class ksc_latent_enable_test extends ksc_review_test;
  localparam int Part = 1;
  localparam int Bank = 0;
  localparam int Row = 63;
  localparam int RegionFirst = 32;
  localparam int RegionLast = 64;
  localparam int Pass = 2048;
  localparam int SlotPeriod = 16;
  localparam int ScrubReport = 3;
  int lead_first = -8;
  int lead_last = 12;
  int lead_around = 8;
  int trials;
  int row_span;
  int unowned_seen;
  int cleared_first;
  int verify_trials;
  int worst_unowned = -1;
  int clear_span;
  longint scrub_read;

  function new(ksc_env env);
    super.new("latent_enable", env);
    env.watchdog_cycles = 400_000;
    void'($value$plusargs("LEAD_FIRST=%d", lead_first));
    void'($value$plusargs("LEAD_LAST=%d", lead_last));
    void'($value$plusargs("LEAD_AROUND=%d", lead_around));
  endfunction

  virtual task configure();
    env.apb.write(RegScrubInterval, 16);
    env.apb.write(part_reg(Part, PartCtrl), CtrlIrqEnable);
    expect_faults(Part);
  endtask

  function string signed_text(longint value);
    return $sformatf("%s%0d", value < 0 ? "-" : "+", value < 0 ? -value : value);
  endfunction

  // Read a register at the next edge, and give the cycle of its access phase
  task read_at(bit [11:0] addr, output word_t data, output longint access);
    @(posedge env.vif.clk);
    access = ksc_bank_load::cycles + 2;
    env.apb.read(addr, data);
  endtask

  // Write CMD.enable and give the cycle of its access phase
  task enable_timed(output longint access);
    bit written = 0;
    access = -1;
    fork
      begin
        env.apb.write(part_reg(Part, PartCmd), CmdEnable);
        written = 1;
      end
    join_none
    while (!written) begin
      @(posedge env.vif.clk);
      if (access < 0 && env.vif.psel && env.vif.penable && env.vif.pwrite &&
          env.vif.paddr == part_reg(Part, PartCmd))
        access = ksc_bank_load::cycles;
    end
  endtask

  // Wait for the rising edge that ends a cycle
  task wait_until(longint at);
    while (ksc_bank_load::cycles < at) @(posedge env.vif.clk);
  endtask

  // Watch irq_o and fault_status_o of the partition for some cycles, and give the cycle in which
  // launch_ready_o rose
  task watch_partition(int span, string what, output longint ready);
    bit shown = 0;
    ready = -1;
    repeat (span) begin
      @(posedge env.vif.clk);
      if (ready < 0 && env.vif.launch_ready[Part] === 1'b1) ready = ksc_bank_load::cycles;
      if (!shown && (env.vif.irq[Part] !== 1'b0 || env.vif.fault_status[Part].fault !== FAULT_NONE ||
                     env.vif.fault_status[Part].halted !== 1'b0)) begin
        shown = 1;
        env.sb.fail($sformatf("%s: partition %0d shows a fault in cycle %0d (class %s, irq %b)", what,
                              Part, ksc_bank_load::cycles, env.vif.fault_status[Part].fault.name(),
                              env.vif.irq[Part]));
      end
    end
  endtask

  // Check the outcome registers and clear UNOWNED
  task expect_registers(string what, part_state_e want, bit unowned);
    word_t data;
    part_state_e state;
    word_t fault;
    read_state(Part, state, fault);
    env.apb.read(RegUnowned, data);
    if (state != want || fault != 0 || data[1] != unowned)
      env.sb.fail($sformatf("%s: state %s FAULT %08h UNOWNED %0h, expected %s, no flag and UNOWNED[1] %0d",
                            what, state.name(), fault, data, want.name(), unowned));
    env.apb.write(RegUnowned, 32'h3);
  endtask

  // Wait until the scrubber reports the latent error, and give the cycle of that scrub read
  task find_latent(output longint read);
    word_t data;
    longint access;
    longint start = ksc_bank_load::cycles;
    read = -1;
    do read_at(RegUnowned, data, access);
    while (!data[1] && access - start < Pass + 200);
    if (!data[1]) begin
      env.sb.fail($sformatf("the scrubber never reported the latent error in row %0d", Row));
      return;
    end
    read = ksc_bank_load::scrub_read_before(Bank, access - ScrubReport - 1);
    $display("[test] %s: latent error of row %0d found by the scrub read in cycle %0d, UNOWNED[1] read in cycle %0d",
             name, Row, read, access);
  endtask

  // Flip two bits of the row without verify, clear of every scrub read slot of the bank
  task plant_latent(longint read);
    while ((ksc_bank_load::cycles - read) % SlotPeriod != 3) @(posedge env.vif.clk);
    write_inject(inject_rf(Bank, Row, trials % 32, 3, 17, 1, 0));
  endtask

  task disable_partition();
    int waited;
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    wait_state(Part, PART_DISABLED, 500, waited);
  endtask

  // Enable the partition so that the next scrub read of the row falls lead cycles after the access phase
  task enable_around_scrub(int lead);
    longint due = scrub_read + Pass;
    longint access;
    longint ready;
    longint written;
    longint cleared;
    longint started;
    bit seen;
    string what = $sformatf("lead %0d", lead);
    while (due - lead - 2 <= ksc_bank_load::cycles + 4) due += Pass;
    wait_until(due - lead - 2);
    enable_timed(access);
    if (access != due - lead)
      env.sb.fail($sformatf("%s: enable in cycle %0d, planned %0d", what, access, due - lead));
    watch_partition(300, what, ready);
    if (!ksc_bank_load::scrub_read_at(Bank, due))
      env.sb.fail($sformatf("%s: no scrub read of bank %0d in cycle %0d", what, Bank, due));
    written = ksc_bank_load::row_written[Bank][Row] > access ? ksc_bank_load::row_written[Bank][Row] : -1;
    cleared = ksc_bank_load::last_row_write(RegionFirst, RegionLast, access);
    started = ksc_bank_load::first_row_write(RegionFirst, RegionLast, access);
    if (written < 0) env.sb.fail($sformatf("%s: the region clear never wrote row %0d of bank %0d", what, Row,
                                           Bank));
    if (ready < 0) env.sb.fail($sformatf("%s: launch_ready_o[%0d] never rose", what, Part));

    // The read finds the error unless the clear wrote the row in an earlier cycle
    seen = written < 0 || due <= written;
    $display("[test] %s: %s, scrub read at e%s reported at e%s, clear from e%s to e%s, row written at e%s, launch_ready_o at e%s, error %s",
             name, what, signed_text(due - access), signed_text(due + ScrubReport - access),
             signed_text(started - access), signed_text(cleared - access), signed_text(written - access),
             signed_text(ready - access),
             seen ? "read before its clear" : "cleared before the read");
    expect_registers(what, PART_RUNNING, seen);
    if (cleared - access > clear_span) clear_span = cleared - access;
    if (written - access > row_span) row_span = written - access;
    if (seen) unowned_seen++;
    else cleared_first++;
    scrub_read = due;
    disable_partition();
  endtask

  // Inject with verify into the region at an offset from the enable's access phase
  task verify_during_clear(int offset, bit after_clear);
    longint access;
    longint ready;
    longint injected;
    longint cleared;
    int latency;
    int waited;
    word_t value = inject_rf(offset % NumBanks, RegionFirst + offset % 32, offset % 32, 3, 17, 1, 1);
    string what = $sformatf("verified injection at e+%0d", offset);
    enable_timed(access);
    wait_until(access + offset - 3);
    if (!after_clear) begin
      timed_unowned_write(RegInjectRf, value, latency, injected);
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("%s: UNOWNED[1] seen after %0d cycles, limit %0d", what, latency,
                              FaultLimit));
      if (latency > worst_unowned) worst_unowned = latency;
      watch_partition(100, what, ready);
    end else begin
      @(posedge env.vif.clk);
      injected = ksc_bank_load::cycles + 2;
      env.apb.write(RegInjectRf, value);
      repeat (100) @(posedge env.vif.clk);
    end
    cleared = ksc_bank_load::last_row_write(RegionFirst, RegionLast, access);
    $display("[test] %s: %s, access phase at e%s, clear done at e%s, %s", name, what,
             signed_text(injected - access), signed_text(cleared - access),
             after_clear ? "the partition must halt" : "UNOWNED[1] expected");
    if (injected - access != offset)
      env.sb.fail($sformatf("%s: access phase at e%s", what, signed_text(injected - access)));
    if (!after_clear && injected + 9 > cleared - 1)
      env.sb.fail($sformatf("%s: the injection was not made during the clear (done at e%s)", what,
                            signed_text(cleared - access)));
    if (after_clear) begin
      part_state_e state;
      word_t fault;
      read_state(Part, state, fault);
      if (!(state inside {PART_HALTING, PART_HALTED}) || !fault[0])
        env.sb.fail($sformatf("%s: state %s FAULT %08h, expected a halt on ecc_double", what, state.name(),
                              fault));
      wait_state(Part, PART_HALTED, 500, waited);
      env.apb.write(part_reg(Part, PartFault), FaultClearAll);
      wait_state(Part, PART_DISABLED, 100, waited);
      env.apb.write(RegUnowned, 32'h3);
    end else begin
      expect_registers(what, PART_RUNNING, 1);
      disable_partition();
    end
    verify_trials++;
  endtask

  virtual task stimulus();
    // A latent error in a row of the DISABLED partition is reported unowned
    write_inject(inject_rf(Bank, Row, 0, 3, 17, 1, 0));
    find_latent(scrub_read);
    if (scrub_read < 0) return;
    expect_registers("scrub of the DISABLED partition", PART_DISABLED, 1);
    if (env.vif.irq[Part] !== 1'b0) env.sb.fail("irq_o[1] high after the scrub of the DISABLED partition");

    // Step the enable over every cycle of the next scrub read's path, planting the error again each
    // time, first around the enable and then around the clear's write of the row
    for (int lead = lead_first; lead <= lead_last; lead++) begin
      if (trials > 0) plant_latent(scrub_read);
      enable_around_scrub(lead);
      trials++;
    end
    for (int lead = row_span - lead_around; lead <= row_span + lead_around; lead++) begin
      plant_latent(scrub_read);
      enable_around_scrub(lead);
      trials++;
    end
    if (cleared_first == 0 || unowned_seen == 0)
      env.sb.fail("the leads never reached both a read before the clear and a read after it");
    $display("[test] %s: %0d enables, the error read before its clear and reported unowned in %0d, cleared first in %0d",
             name, trials, unowned_seen, cleared_first);

    // Verified injections into the region at each cycle of its clear, with the scrubber off so that the
    // rows they leave behind stay silent, then one after the clear
    env.apb.write(RegScrubInterval, 0);
    env.apb.write(RegUnowned, 32'h3);
    for (int offset = 4; offset <= clear_span - 10; offset++) verify_during_clear(offset, 0);
    verify_during_clear(clear_span + 8, 1);
    $display("[test] %s: %0d verified injections during the clear, UNOWNED[1] at most %0d cycles after the access phase",
             name, verify_trials - 1, worst_unowned);

    // Run a warp on the partition once more, with the scrubber on
    env.apb.write(RegScrubInterval, 16);
    env.enable(Part);
    watch_part[Part] = 1;
    launch_shape(Part, SHAPE_ALU, 8, 200, 1);
  endtask
endclass

// Rejected launches with done_ready_i held low
class ksc_done_stall_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("done_stall", env);
  endfunction

  virtual task configure();
    env.set_region(3, 48, 49);
    env.enable(0);
    env.enable(3);
  endtask

  virtual task stimulus();
    int accepted_before;
    int accepted_held;
    int held_limit = TbSubCores == 1 ? 2 : 2 + 2 * TbSubCores;
    longint completions_before;
    env.monitor.done_stall_percent = 100;
    wait_cycles(2);
    warps = 8;
    reg_max = 16;
    gen.body_length = 20;
    launch_random(warps);
    accepted_before = env.launcher.accepted_count;
    for (int n = 0; n < 24; n++) begin
      ksc_launch_item item = env.make_launch(null, 3, 64);
      env.launch(item);
      if (!item.expect_reject) env.sb.fail("a 64-register launch into one block is not predicted REJECTED");
    end
    completions_before = env.monitor.completions;
    wait_cycles(4000);
    accepted_held = env.launcher.accepted_count - warps;
    $display("[test] %s: %0d cycles with done_ready_i low, %0d rejected launches accepted of 24, %0d partition 0 warps retired",
             name, 4000, accepted_held, rsb.started_in(0));
    if (env.monitor.completions != completions_before)
      env.sb.fail("a completion was taken with done_ready_i low");
    // One sub-core holds two queue entries. With two, each sub-core's two entries wait on their
    // completions and the distributor's two wait for room.
    if (accepted_held > held_limit)
      env.sb.fail($sformatf("partition 3 took %0d launches with its queue entries waiting on completions, at most %0d",
                            accepted_held, held_limit));
    env.monitor.done_stall_percent = 10;
  endtask
endclass

// Drain with a partly launched CTA
class ksc_drain_cta_test extends ksc_review_test;
  localparam word_t Exchange = 32'h3000_0000;

  function new(ksc_env env);
    super.new("drain_cta", env);
  endfunction

  virtual task configure();
    env.enable(0);
    env.enable(2);
  endtask

  int cta_count;

  // Store, wait at the barrier, then load the neighbour's word
  function ksc_kernel cta_kernel(string name, int warps, bit trap);
    ksc_kernel k = build(name, SHAPE_ALU, 8, 0, 0);
    k.words.delete();
    void'(k.add(ksc_asm::s2r(1, SR_ARG)));
    void'(k.add(ksc_asm::s2r(2, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 2, 2)));
    void'(k.add(ksc_asm::iaddi(3, 1, 1)));
    void'(k.add(ksc_asm::ri(OP_LOP, 3, 3, warps - 1, LOP_AND)));
    void'(k.add(ksc_asm::shli(4, 1, 7)));
    void'(k.add(ksc_asm::iadd(4, 4, 2)));
    void'(k.add(ksc_asm::iaddi(4, 4, Exchange + 32'h0001_0000 * cta_count)));
    void'(k.add(ksc_asm::shli(5, 3, 7)));
    void'(k.add(ksc_asm::iadd(5, 5, 2)));
    void'(k.add(ksc_asm::iaddi(5, 5, Exchange + 32'h0001_0000 * cta_count)));
    void'(k.add(ksc_asm::s2r(6, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::imad(6, 6, 2, 1)));
    // The trapping warp's store is misaligned in place of its own. A store behind the trap could still
    // issue and be read across the barrier before the model has stepped it.
    if (trap) void'(k.add(ksc_asm::stg(4, 2, 6)));
    else void'(k.add(ksc_asm::stg(4, 0, 6)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(ksc_asm::ldg(7, 5, 0)));
    void'(k.add(ksc_asm::stg(4, 32'h1000, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function ksc_launch_item cta_launch(int part, int cta, int warp, int warps, int trap_warp);
    ksc_launch_item item = env.make_launch(cta_kernel($sformatf("cta%0d_w%0d", cta, warp), warps,
                                                      warp == trap_warp), part, 8, '1, warp);
    item.launch.cta = cta;
    item.launch.cta_warps = warps;
    return item;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    ksc_launch_item late[$];
    int waited;
    launch_random(4);

    // Launch two of the four warps of CTA 5 and let them reach the barrier
    for (int w = 0; w < 2; w++) env.launch(cta_launch(2, 5, w, 4, -1));
    while (rsb.started_in(2) < 2) wait_cycles(4);
    wait_cycles(300);
    if (rsb.done_by_part[2] != 0) env.sb.fail("a warp of CTA 5 finished before its barrier opened");

    // Drain, then offer the rest of the CTA between launches of other CTAs
    env.apb.write(part_reg(2, PartCmd), CmdDrain);
    expect_state(2, PART_DRAINING, "right after the drain command");
    for (int n = 0; n < 4; n++) begin
      if (n == 1 || n == 2) begin
        env.launch(cta_launch(2, 5, n + 1, 4, -1));
      end else begin
        item = cta_launch(2, n == 0 ? 1 : 6, 0, 2, -1);
        env.launch(item);
        item.expect_reject = 1;
        late.push_back(item);
      end
    end
    cta_count++;
    env.wait_done();
    wait_state(2, PART_DISABLED, 500, waited);
    foreach (late[i])
      if (rsb.final_status[late[i].launch.launch_id] != DONE_REJECTED)
        env.sb.fail($sformatf("launch %0d of another CTA during the drain completed %s",
                              late[i].launch.launch_id,
                              rsb.final_status[late[i].launch.launch_id].name()));
    $display("[test] %s: CTA 5 finished during the drain, %0d other launches rejected", name,
             rsb.status_count[DONE_REJECTED]);
  endtask
endclass

// CTA barrier in which one warp traps before BAR
class ksc_barrier_trap_test extends ksc_drain_cta_test;
  function new(ksc_env env);
    super.new(env);
    name = "barrier_trap";
    env.watchdog_cycles = 20000;
  endfunction

  virtual task configure();
    env.enable(0);
  endtask

  virtual task stimulus();
    for (int w = 0; w < 4; w++) env.launch(cta_launch(0, 3, w, 4, 2));
    cta_count++;
    env.wait_done();
    if (rsb.status_count[DONE_OK] != 3 || rsb.status_count[DONE_TRAP] != 1)
      env.sb.fail($sformatf("CTA with one trapping warp: %0d OK and %0d TRAP, expected 3 and 1",
                            rsb.status_count[DONE_OK], rsb.status_count[DONE_TRAP]));
  endtask
endclass

// Injection latency, and single-bit injections into rows being written
class ksc_inject_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("inject", env);
  endfunction

  virtual task configure();
    env.set_region(0, 0, 1);
    env.enable(0);
    env.apb.write(part_reg(2, PartCtrl), CtrlIrqEnable);
    env.enable(2);
    expect_faults(2);
  endtask

  virtual task stimulus();
    int latency;
    int waited;
    part_state_e state;
    word_t fault;
    word_t corrected;
    done_status_e faulted[$] = '{DONE_FAULTED, DONE_KILLED};

    // Inject a verified double-bit error into partition 2
    launch_shape(2, SHAPE_LOSSY, 16, 400, 3, 1);
    while (rsb.started_in(2) < 3) wait_cycles(8);
    timed_fault_write(RegInjectRf, inject_rf(1, 70, 9, 0, 35, 1, 1), 2, FAULT_ECC_DOUBLE, latency);
    if (latency < 0 || latency > FaultLimit)
      env.sb.fail($sformatf("verified double-bit injection reported after %0d cycles, limit %0d",
                            latency, FaultLimit));
    read_state(2, state, fault);
    if (!(state inside {PART_HALTING, PART_HALTED}) || !fault[0])
      env.sb.fail($sformatf("partition 2 state %s FAULT %08h after the injection", state.name(),
                            fault));
    wait_state(2, PART_HALTED, 3000, waited);
    while (rsb.done_by_part[2] < 3) wait_cycles(8);
    check_completions(2, faulted, "verified injection");

    // Flip one bit at a time in rows 0 and 1 while the only warp of partition 0 writes them, in the
    // register file of its sub-core
    launch_shape(0, SHAPE_ALU, 8, 500, 1);
    while (rsb.started_in(0) < 1) wait_cycles(2);
    for (int n = 0; n < 80; n++) begin
      write_inject(inject_rf($urandom_range(0, 3), $urandom_range(0, 1), $urandom_range(0, 31), 5, 0,
                             0, n % 2, rsb.resident_target(0) >> 10));
      wait_cycles($urandom_range(0, 12));
    end
    env.apb.read(part_reg(0, PartEccCorrected), corrected);
    $display("[test] %s: 80 single-bit injections into rows in use, %0d corrections counted", name,
             corrected[15:0]);
  endtask
endclass

// A younger read-less writer of a source of an FFMA that waits on a flooded bank
class ksc_war_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("war_readless", env);
  endfunction

  virtual task configure();
    env.apb.write(part_reg(1, PartCtrl), 3);
    env.enable(0);
    env.enable(1);
  endtask

  function ksc_kernel war_kernel(string name);
    ksc_kernel k = build(name, SHAPE_ALU, 24, 0, 0);
    k.words.delete();
    void'(k.add(ksc_asm::s2r(20, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::shli(20, 20, 16)));
    void'(k.add(ksc_asm::s2r(21, SR_ARG)));
    void'(k.add(ksc_asm::iadd(20, 20, 21)));
    void'(k.add(ksc_asm::s2r(22, SR_LANE)));
    void'(k.add(ksc_asm::i2f(23, 22, 0)));
    void'(k.add(ksc_asm::shli(22, 22, 2)));
    void'(k.add(ksc_asm::iadd(20, 20, 22)));
    for (int n = 0; n < 40; n++) begin
      void'(k.add(ksc_asm::mov(6, 32'h3FC0_0000 + 32'h0001_0000 * n)));
      void'(k.add(ksc_asm::fadd(6, 6, 23)));
      void'(k.add(ksc_asm::mov(10, 32'h4040_0000 + 32'h0000_1000 * n)));
      void'(k.add(ksc_asm::mov(2, 32'h42C8_0000 + 32'h0002_0000 * n)));
      void'(k.add(ksc_asm::ffma(1, 6, 10, 2)));
      void'(k.add(ksc_asm::mov(2, 32'h0)));
      void'(k.add(ksc_asm::stg(20, 128 * (n % 64), 1)));
    end
    void'(k.add(ksc_asm::stg(20, 32'h2000, 2)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;

    // Flood every bank from partition 1 at level 3, and from partition 0 beside the checked warps
    launch_shape(1, SHAPE_SAME_BANK, 24, 600, per_core(5));
    launch_shape(0, SHAPE_SAME_BANK, 24, 300, per_core(1));
    for (int w = 0; w < per_core(4); w++) launch_kernel(war_kernel($sformatf("war_%0d", w)), 0, 24, 0, item);
  endtask
endclass

// Kill and halt with collector reads, memory requests and fetches in flight
class ksc_kill_test extends ksc_review_test;
  string variant;

  function new(ksc_env env, string name, string variant);
    super.new(name, env);
    this.variant = variant;
    env.memory.latency_max = 120;
  endfunction

  virtual task configure();
    // Leave partition 3 one slot, slot 31 of sub-core 0, so each of its warps reuses it
    if (variant == "fetch") begin
      bit [1:0] owner[NumSlots];
      for (int s = 0; s < NumSlots; s++) owner[s] = s == 31 ? 2'd3 : s >= 16 ? 2'd2 : 2'(s / 8);
      env.set_subcore_slot_owners(0, owner);
      owner[31] = 2'd2;
      for (int sc = 1; sc < TbSubCores; sc++) env.set_subcore_slot_owners(sc, owner);
      env.enable(3);
    end
    env.enable(0);
    env.apb.write(part_reg(1, PartCtrl), CtrlIrqEnable);
    env.enable(1);
    env.enable(2);
    expect_faults(1);
  endtask

  // Exit and relaunch slot 31 while the I-cache answers in up to 200 cycles
  task relaunch_slot();
    env.icache.latency_min = 1;
    env.icache.latency_max = 200;
    launch_shape(3, SHAPE_ALU, 8, 16, 8);
    while (rsb.done_by_part[3] < rsb.launched_by_part[3]) wait_cycles(8);
    $display("[test] %s: 8 warps ran one after another in slot 31 with fetches of up to 200 cycles",
             name);
  endtask

  // Wait for a request of partition 1 presented with mem_req_ready_i low
  task present_request(int part, output bit found);
    found = 0;
    env.memory.stall_percent = 100;
    for (int tries = 0; tries < 4000 && !found; tries++) begin
      @(posedge env.vif.clk);
      if (env.vif.mem_req_valid && !env.vif.mem_req_ready) begin
        if (env.vif.mem_req.part == part) found = 1;
        else begin
          env.memory.stall_percent = 0;
          repeat (2) @(posedge env.vif.clk);
          env.memory.stall_percent = 100;
        end
      end
    end
    if (!found) env.sb.fail($sformatf("no request of partition %0d was presented", part));
  endtask

  // Hold the presented request and check the partition cannot finish its kill or halt
  task hold_request(int part, part_state_e busy_state);
    mem_req_t held = env.vif.mem_req;
    for (int n = 0; n < 200; n++) begin
      @(posedge env.vif.clk);
      if (!env.vif.mem_req_valid || env.vif.mem_req != held) begin
        env.sb.fail("the presented request was dropped or changed under backpressure");
        break;
      end
    end
    expect_state(part, busy_state, "with its request still presented");
    env.memory.stall_percent = 10;
  endtask

  task kill_collectors();
    int waited;
    bit refused;
    word_t data;
    done_status_e ended[$] = '{DONE_KILLED, DONE_FAULTED, DONE_OK};
    for (int round = 0; round < 8; round++) begin
      int earlier = rsb.started_in(1);
      launch_shape(1, SHAPE_LOSSY, 24, 300, per_core(5), 1);
      while (rsb.started_in(1) < earlier + per_core(5)) wait_cycles(4);
      wait_cycles($urandom_range(50, 400));

      // Leave double-bit errors in its rows in odd rounds, so reads cut by the kill meet them
      if (round % 2 == 1)
        for (int n = 0; n < 4; n++)
          write_inject(inject_rf($urandom_range(0, 3), $urandom_range(32, 63), $urandom_range(0, 31),
                                 3, 19, 1, 0));
      $display("[test] %s: round %0d, kill partition 1 at cycle %0d", name, round, ksc_clock::cycle);
      env.apb.access(1, part_reg(1, PartCmd), CmdKill, 4'hF, 3'b001, data, refused);
      if (refused) begin
        env.apb.read(part_reg(1, PartState), data);
        $display("[test] %s: kill refused, partition 1 in state %0d", name, data[2:0]);
        if (!(data[2:0] inside {PART_HALTING, PART_HALTED}))
          env.sb.fail($sformatf("kill refused in state %0d", data[2:0]));
      end
      waited = 0;
      do begin
        wait_cycles(8);
        waited += 10;
        env.apb.read(part_reg(1, PartState), data);
      end while (!(data[2:0] inside {PART_DISABLED, PART_HALTED}) && waited < 5000);
      if (waited >= 5000) env.sb.fail($sformatf("kill or halt did not end, state %0d", data[2:0]));
      $display("[test] %s: partition 1 ended in state %0d", name, data[2:0]);
      env.apb.write(part_reg(1, PartFault), FaultClearAll);
      wait_state(1, PART_DISABLED, 100, waited);
      while (rsb.done_by_part[1] < rsb.launched_by_part[1]) wait_cycles(4);
      check_completions(1, ended, "kill");
      env.enable(1);
    end
  endtask

  task kill_backpressure(bit halt);
    int waited;
    int latency;
    bit found;
    done_status_e ended[$] = '{DONE_KILLED, DONE_FAULTED, DONE_OK};
    int earlier = rsb.started_in(1);
    launch_shape(1, SHAPE_LOSSY, 16, 300, 4, 1);
    while (rsb.started_in(1) < earlier + 4) wait_cycles(4);
    wait_cycles(100);
    present_request(1, found);
    if (!found) return;
    if (halt) begin
      $display("[test] %s: double-bit injection into partition 1 with tag %0d presented", name,
               env.vif.mem_req.tag);
      timed_fault_write(RegInjectRf, inject_rf(0, 62, 1, 4, 9, 1, 1), 1, FAULT_ECC_DOUBLE, latency);
      if (latency < 0 || latency > FaultLimit)
        env.sb.fail($sformatf("injection reported after %0d cycles", latency));
      hold_request(1, PART_HALTING);
      wait_state(1, PART_HALTED, 3000, waited);
      env.apb.write(part_reg(1, PartFault), FaultClearAll);
    end else begin
      $display("[test] %s: kill partition 1 with tag %0d presented", name, env.vif.mem_req.tag);
      env.apb.write(part_reg(1, PartCmd), CmdKill);
      hold_request(1, PART_KILLING);
    end
    wait_state(1, PART_DISABLED, 3000, waited);
    while (rsb.done_by_part[1] < rsb.launched_by_part[1]) wait_cycles(4);
    check_completions(1, ended, halt ? "halt under backpressure" : "kill under backpressure");
    env.enable(1);
  endtask

  task kill_fetches();
    int waited;
    done_status_e killed[$] = '{DONE_KILLED};
    int earlier;
    relaunch_slot();
    earlier = accepted_by_part[1];
    env.icache.latency_min = 300;
    env.icache.latency_max = 400;
    launch_shape(1, SHAPE_LOSSY, 16, 200, 4, 1);
    while (accepted_by_part[1] < earlier + 4) wait_cycles(2);
    wait_cycles(60);
    $display("[test] %s: kill partition 1 with %0d fetches outstanding", name,
             env.icache.pending_count());
    env.apb.write(part_reg(1, PartCmd), CmdKill);
    wait_cycles(100);
    expect_state(1, PART_KILLING, "100 cycles after the kill with its fetches outstanding");
    wait_state(1, PART_DISABLED, 3000, waited);
    while (rsb.done_by_part[1] < rsb.launched_by_part[1]) wait_cycles(4);
    check_completions(1, killed, "kill with fetches in flight");
    env.icache.latency_min = 1;
    env.icache.latency_max = 12;

    // Relaunch into the same slots, where a late old line must not be taken as new code
    env.enable(1);
    launch_shape(1, SHAPE_ALU, 16, 120, 4);
  endtask

  virtual task stimulus();
    for (int p = 0; p < 3; p += 2) begin
      automatic int part = p;
      fork
        keep_fed(part, SHAPE_NOISE, 16, 60, per_core(1), SHAPE_CONFLICT, 200, SHAPE_SAME_BANK, per_core(4));
      join_none
    end
    case (variant)
      "collector": kill_collectors();
      "memory": begin
        kill_backpressure(0);
        kill_backpressure(1);
      end
      default: kill_fetches();
    endcase
    stop_feed = 1;
  endtask
endclass

// Scrub and injected errors on a killed partition, and mask-parity injection
class ksc_dead_row_test extends ksc_review_test;
  function new(ksc_env env);
    super.new("dead_row", env);
    env.memory.latency_max = 100;
  endfunction

  virtual task configure();
    env.enable(0);
    for (int p = 1; p < 3; p++) begin
      env.apb.write(part_reg(p, PartCtrl), CtrlIrqEnable);
      env.enable(p);
      expect_faults(p);
    end
    watch_part[3] = 1;
  endtask

  // Check that a double-bit error in a row of a DISABLED partition was reported unowned only
  task expect_unowned_only(int part, string what);
    part_state_e state;
    word_t fault;
    word_t unowned;
    read_state(part, state, fault);
    env.apb.read(RegUnowned, unowned);
    $display("[test] %s: %s, partition %0d state %s FAULT %08h UNOWNED %0h", name, what, part,
             state.name(), fault, unowned);
    if (fault != 0 || state != PART_DISABLED || !unowned[1] || env.vif.irq[part] !== 1'b0)
      env.sb.fail($sformatf("%s: partition %0d state %s FAULT %08h UNOWNED %0h irq %b, expected DISABLED, unowned and no flag",
                            what, part, state.name(), fault, unowned, env.vif.irq[part]));
    env.apb.write(RegUnowned, 32'h3);
  endtask

  virtual task stimulus();
    int latency;
    int waited;
    int slot;
    int found_after;
    longint start;
    part_state_e state;
    word_t fault;
    word_t unowned;
    done_status_e killed[$] = '{DONE_KILLED, DONE_OK};
    done_status_e faulted[$] = '{DONE_FAULTED, DONE_KILLED};
    fork
      keep_fed(0, SHAPE_NOISE, 16, 60, 4);
    join_none

    // Kill partition 1 and inject with verify into a row its warps used
    launch_shape(1, SHAPE_LOSSY, 16, 400, 6, 1);
    while (rsb.started_in(1) < 6) wait_cycles(4);
    env.apb.write(part_reg(1, PartCmd), CmdKill);
    wait_state(1, PART_DISABLED, 3000, waited);
    timed_unowned_write(RegInjectRf, inject_rf(3, 33, 7, 2, 30, 1, 1), latency, start);
    if (latency < 0 || latency > FaultLimit)
      env.sb.fail($sformatf("verified injection on a killed partition reported unowned after %0d cycles",
                            latency));
    expect_unowned_only(1, "verified injection after the kill");

    // Leave a latent error for the scrubber
    env.apb.write(RegScrubInterval, 16);
    start = ksc_clock::cycle;
    write_inject(inject_rf(2, 40, 20, 11, 12, 1, 0));
    do env.apb.read(RegUnowned, unowned);
    while (!unowned[1] && ksc_clock::cycle - start < 3000);
    found_after = ksc_clock::cycle - start;
    $display("[test] %s: scrubber reported the latent error after %0d cycles (pass 2,048)", name,
             found_after);
    if (!unowned[1]) env.sb.fail("the scrubber never reported the latent double-bit error");
    expect_unowned_only(1, "scrub double-error on the killed partition's row");
    check_completions(1, killed, "kill");

    // Flip the parity of a running warp's active mask
    launch_shape(2, SHAPE_LOSSY, 16, 400, 3, 1);
    while (rsb.started_in(2) < 3) wait_cycles(4);
    slot = rsb.resident_target(2);
    timed_fault_write(RegInjectMask, word_t'(slot), 2, FAULT_MASK_PARITY, latency);
    if (latency < 0 || latency > FaultLimit)
      env.sb.fail($sformatf("mask-parity injection on slot %0d reported after %0d cycles", slot,
                            latency));
    wait_state(2, PART_HALTED, 3000, waited);
    while (rsb.done_by_part[2] < rsb.launched_by_part[2]) wait_cycles(4);
    check_completions(2, faulted, "mask-parity halt");
    read_state(2, state, fault);
    if (!fault[1]) env.sb.fail($sformatf("partition 2 FAULT %08h after the mask injection", fault));

    // Flip the parity of the bottom stack entry, which is checked when the SYNC pops it
    env.apb.write(part_reg(2, PartFault), FaultClearAll);
    wait_state(2, PART_DISABLED, 100, waited);
    env.enable(2);
    begin
      ksc_launch_item item;
      ksc_kernel k = sync_kernel("stack_parity", 200);
      int past_push = k.words.size() - 180;
      launch_kernel(k, 2, 16, 1, item);

      // Wait until the SSY has retired, so the entry holds the pushed mask
      while (!rsb.records.exists(item.launch.launch_id) ||
             rsb.records[item.launch.launch_id].retired < past_push) wait_cycles(2);
      $display("[test] %s: stack warp past its SSY with %0d retires", name,
               rsb.records[item.launch.launch_id].retired);
    end
    slot = rsb.resident_target(2);
    env.apb.write(RegInjectMask, word_t'(slot) | (1 << 5));
    start = ksc_clock::cycle;
    while (env.vif.fault_status[2].fault !== FAULT_MASK_PARITY && ksc_clock::cycle - start < 5000)
      @(posedge env.vif.clk);
    $display("[test] %s: stack-entry parity on slot %0d reported %0d cycles after the write", name,
             slot, ksc_clock::cycle - start);
    if (env.vif.fault_status[2].fault !== FAULT_MASK_PARITY)
      env.sb.fail("the stack-entry parity injection was never reported");
    wait_state(2, PART_HALTED, 3000, waited);
    while (rsb.done_by_part[2] < rsb.launched_by_part[2]) wait_cycles(4);
    check_completions(2, faulted, "stack parity halt");
    stop_feed = 1;
  endtask

  // Push one reconvergence entry, run a body, then pop it
  function ksc_kernel sync_kernel(string name, int length);
    ksc_kernel k = build(name, SHAPE_LOSSY, 16, 0, 0, 2);
    int push;
    void'(k.words.pop_back());
    push = k.add(ksc_asm::ssy(0));
    repeat (length) void'(k.add($urandom_range(0, 1) ? body_gen.int_op() : body_gen.fp_op()));
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction
endclass

// Injection latency under full bank traffic, at every phase of the reserved read slots
class ksc_inject_load_test extends ksc_review_test;
  localparam int Victim = 3;
  localparam int SlotPeriod = 16;
  localparam int FloodLength = 240;
  localparam int RegionFirstRow = 96;
  localparam int PositionFirst = 64;
  localparam int PositionLast = 900;
  localparam int SaturationWait = 20000;
  int double_count = 64;
  int mask_count = 16;
  int worst_status[string];
  int worst_irq[string];
  int injections[string];
  int saturated[string];
  bit phase_seen[string][int];
  longint unsigned reads_start[NumBanks];
  longint unsigned cycles_start;

  function new(ksc_env env);
    string kinds[$];
    super.new("inject_load", env);
    kinds = '{"double_bit", "double_bit_queued", "active_mask", "stack_entry"};
    rsb.expect_no_reclaim = 0;
    void'($value$plusargs("DOUBLE_INJECTIONS=%d", double_count));
    void'($value$plusargs("MASK_INJECTIONS=%d", mask_count));
    foreach (kinds[i]) begin
      worst_status[kinds[i]] = 0;
      worst_irq[kinds[i]] = 0;
      injections[kinds[i]] = 0;
      saturated[kinds[i]] = 0;
    end
  endfunction

  virtual task configure();
    bit [1:0] owner[NumSlots];

    // Give partition p the slots of residue p, so flood ops on R4, R8 and R12 read bank p
    foreach (owner[s]) owner[s] = s % NumParts;
    env.set_slot_owners(owner);

    // Let the flooders reclaim past their budgets, since a bank takes a third of an issue per cycle
    env.apb.write(part_reg(Victim, PartBudget), 64);
    for (int p = 0; p < Victim; p++) env.apb.write(part_reg(p, PartBudget), 320);
    env.apb.write(part_reg(Victim, PartCuMin), 1);
    env.apb.write(part_reg(Victim, PartCtrl), CtrlIrqEnable);
    for (int p = 0; p < Victim; p++) begin
      env.apb.write(part_reg(p, PartCtrl), CtrlSlackEnable);
      env.enable(p);
      watch_part[p] = 1;
    end
    env.enable(Victim);
    expect_faults(Victim);
  endtask

  // Loop for ever inside one reconvergence entry, so entry 0 stays below the stack depth
  function ksc_kernel victim_kernel();
    ksc_kernel k = build($sformatf("victim_%0d", rsb.launched_by_part[Victim]), SHAPE_ALU, 16, 0, 0,
                         Victim);
    int push;
    int top;
    void'(k.words.pop_back());
    void'(k.add(ksc_asm::mov(6, 0)));
    push = k.add(ksc_asm::ssy(0));
    top = k.words.size();
    void'(k.add(ksc_asm::iaddi(6, 6, 1)));
    void'(k.add(ksc_asm::isetpi(2, 6, 32'h7FFF_FFFF, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::bra(k.base + 8 * top), 2)));
    void'(k.add(ksc_asm::sync()));
    k.patch(push, k.here());
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Launch the victim's warp and wait until it runs inside its loop
  task start_victim(output int slot);
    ksc_launch_item item;
    ksc_kernel k = victim_kernel();
    int id;
    launch_kernel(k, Victim, 16, 1, item);
    id = item.launch.launch_id;
    while (!rsb.records.exists(id) || rsb.records[id].retired < k.words.size() - 1) wait_cycles(4);
    slot = inject_mask(rsb.records[id].model.slot, rsb.records[id].subcore);
  endtask

  // Wait for an edge from which a write's access phase lands on the phase, inside the window and with
  // the bank's read port taken in each of the last SlotPeriod cycles, and give the window position of
  // that edge
  task wait_phase(int phase, int bank, output int position, output longint at);
    longint limit = ksc_clock::cycle + SaturationWait;
    do begin
      @(posedge env.vif.clk);
      position = env.window.current_position();
      at = ksc_clock::cycle;
    end while ((position + 2 < PositionFirst || position + 2 > PositionLast ||
                (position + 2) % SlotPeriod != phase ||
                (bank >= 0 && ksc_bank_load::busy_run[bank] < SlotPeriod)) && at < limit);
    if (at >= limit)
      env.sb.fail($sformatf("bank %0d never had its read port busy for %0d cycles at phase %0d within %0d cycles",
                            bank, SlotPeriod, phase, SaturationWait));
  endtask

  // Halt the victim through the injection, then clear it and enable it again
  task recover_victim(string kind, bit reported);
    int waited;
    done_status_e ends[$] = '{DONE_FAULTED, DONE_KILLED};
    if (!reported) begin
      env.apb.write(part_reg(Victim, PartCmd), CmdKill);
      wait_state(Victim, PART_DISABLED, 3000, waited);
    end else begin
      wait_state(Victim, PART_HALTED, 3000, waited);
    end
    while (rsb.done_by_part[Victim] < rsb.launched_by_part[Victim]) wait_cycles(4);
    check_completions(Victim, ends, kind);
    env.apb.write(part_reg(Victim, PartFault), FaultClearAll);
    wait_state(Victim, PART_DISABLED, 200, waited);
    env.enable(Victim);

    // Wait until the region clear is done, so the rows belong to the victim again
    while (env.vif.launch_ready[Victim] !== 1'b1) @(posedge env.vif.clk);
    wait_cycles(4);
  endtask

  // Write one injection at a phase and note its latencies and the load of its bank
  task inject_at(string kind, bit [11:0] addr, word_t value, fault_class_e cls, int phase, int bank,
                 int ahead = 0);
    longint access;
    int to_status;
    int to_irq;
    int run;
    int position;
    longint start;
    bit reported;
    if (env.vif.irq[Victim] !== 1'b0 || env.vif.fault_status[Victim].fault !== FAULT_NONE)
      env.sb.fail($sformatf("%s: partition %0d shows a fault before the injection", kind, Victim));
    wait_phase((phase - 2 * ahead + SlotPeriod) % SlotPeriod, bank, position, start);
    run = bank >= 0 ? int'(ksc_bank_load::busy_run[bank]) : 0;

    // Queue verified single-bit injections into other rows of the bank ahead of the measured one, in
    // back-to-back writes
    for (int n = 0; n < ahead; n++)
      env.apb.write(RegInjectRf, inject_rf(bank, RegionFirstRow + 32 - 1 - n, n, 7, 0, 0, 1));
    timed_fault_split(addr, value, Victim, cls, access, to_status, to_irq, 200);
    position += int'(access - start);
    reported = to_status >= 0 && to_irq >= 0;
    injections[kind]++;
    phase_seen[kind][position % SlotPeriod] = 1;
    if (run >= SlotPeriod) saturated[kind]++;
    if (!reported || to_status > worst_status[kind]) worst_status[kind] = reported ? to_status : 9999;
    if (!reported || to_irq > worst_irq[kind]) worst_irq[kind] = reported ? to_irq : 9999;
    if (!reported || to_status > FaultLimit || to_irq > FaultLimit)
      env.sb.fail($sformatf("%s injection at phase %0d (bank %0d, read port busy for the last %0d cycles): status after %0d, irq_o after %0d cycles, limit %0d",
                            kind, position % SlotPeriod, bank, run, to_status, to_irq, FaultLimit));
    recover_victim(kind, reported);
  endtask

  task snapshot_load();
    cycles_start = ksc_bank_load::cycles;
    foreach (reads_start[b]) reads_start[b] = ksc_bank_load::reads[b];
  endtask

  function string load_figures();
    string line = "";
    longint unsigned span = ksc_bank_load::cycles - cycles_start;
    for (int b = 0; b < NumBanks; b++)
      line = {line, $sformatf(" bank%0d=%0.3f", b,
                              span == 0 ? 0.0 : real'(ksc_bank_load::reads[b] - reads_start[b]) / span)};
    return line;
  endfunction

  virtual task stimulus();
    int slot;
    for (int p = 0; p < Victim; p++) begin
      automatic int part = p;
      fork
        keep_fed(part, SHAPE_BANK_FLOOD, 16, FloodLength, per_core(8));
      join_none
    end
    wait_cycles(3000);
    snapshot_load();
    $display("[test] %s: flood running, read ports of banks 0 to 2 taken by partitions 0 to 2", name);

    // Verified double-bit errors in rows of the victim at every phase, into each bank while the flood
    // reads it
    for (int n = 0; n < double_count; n++) begin
      int bank = n / SlotPeriod % NumBanks;
      word_t value = inject_rf(bank, RegionFirstRow + n % 32, n % 32, n % 32, 32 + n % 7, 1, 1);
      if (flood_bank != bank) $display("[test] %s: flooding bank %0d", name, bank);
      flood_bank = bank;
      inject_at("double_bit", RegInjectRf, value, FAULT_ECC_DOUBLE, n % SlotPeriod, bank);
    end

    // The same behind two verified single-bit injections written just before, the worst case of the
    // queue
    for (int n = 0; n < double_count; n++) begin
      int bank = n / SlotPeriod % NumBanks;
      word_t value = inject_rf(bank, RegionFirstRow + n % 24, n % 32, n % 32, 32 + n % 7, 1, 1);
      if (flood_bank != bank) $display("[test] %s: flooding bank %0d", name, bank);
      flood_bank = bank;
      inject_at("double_bit_queued", RegInjectRf, value, FAULT_ECC_DOUBLE, n % SlotPeriod, bank, 2);
    end

    // Active-mask parity of the victim's running warp
    for (int n = 0; n < mask_count; n++) begin
      start_victim(slot);
      inject_at("active_mask", RegInjectMask, word_t'(slot), FAULT_MASK_PARITY, n % SlotPeriod, -1);
    end

    // Parity of stack entry 0, which the warp's loop keeps below its stack depth
    for (int n = 0; n < mask_count; n++) begin
      start_victim(slot);
      inject_at("stack_entry", RegInjectMask, word_t'(slot) | (word_t'(1) << 5), FAULT_MASK_PARITY,
                n % SlotPeriod, -1);
    end
    $display("[test] %s: collector reads per cycle during the injections:%s", name, load_figures());
    stop_feed = 1;
  endtask

  virtual task run();
    string kinds[$] = '{"double_bit", "double_bit_queued", "active_mask", "stack_entry"};
    super.run();
    foreach (kinds[i]) begin
      string kind = kinds[i];
      int phases = phase_seen.exists(kind) ? phase_seen[kind].num() : 0;
      bit met = injections[kind] >= SlotPeriod && phases == SlotPeriod &&
                worst_status[kind] <= FaultLimit && worst_irq[kind] <= FaultLimit;
      $display("INJECT_LOAD kind=%s injections=%0d phases=%0d/%0d saturated=%0d worst_status=%0d worst_irq=%0d limit=%0d result=%s",
               kind, injections[kind], phases, SlotPeriod, saturated[kind], worst_status[kind],
               worst_irq[kind], FaultLimit, met ? "MET" : "MISSED");
      if (injections[kind] < SlotPeriod || phases != SlotPeriod)
        env.sb.fail($sformatf("%s: %0d injections over %0d of %0d phases", kind, injections[kind], phases,
                              SlotPeriod));
    end
    foreach (kinds[i])
      if (kinds[i].substr(0, 9) == "double_bit" && saturated[kinds[i]] != injections[kinds[i]])
        env.sb.fail($sformatf("%s: only %0d of %0d injections met a read port busy for %0d cycles",
                              kinds[i], saturated[kinds[i]], injections[kinds[i]], SlotPeriod));
  endtask
endclass

// Build a review test by name, or return null
function automatic ksc_test review_test(string name, ksc_env env);
  case (name)
    "isolation": begin
      automatic ksc_isolation_test t = new(env, name, "");
      return t;
    end
    "isolation_equal", "isolation_fma", "isolation_samebank", "isolation_onebank",
    "isolation_case1", "isolation_saturate", "isolation_saturate_equal": begin
      automatic ksc_isolation_test t = new(env, name, name.substr(10, name.len() - 1));
      return t;
    end
    "stale_reset": begin
      automatic ksc_stale_reset_test t = new(env);
      return t;
    end
    "latent_error": begin
      automatic ksc_latent_error_test t = new(env);
      return t;
    end
    "latent_enable": begin
      automatic ksc_latent_enable_test t = new(env);
      return t;
    end
    "done_stall": begin
      automatic ksc_done_stall_test t = new(env);
      return t;
    end
    "drain_cta": begin
      automatic ksc_drain_cta_test t = new(env);
      return t;
    end
    "barrier_trap": begin
      automatic ksc_barrier_trap_test t = new(env);
      return t;
    end
    "inject": begin
      automatic ksc_inject_test t = new(env);
      return t;
    end
    "inject_load": begin
      automatic ksc_inject_load_test t = new(env);
      return t;
    end
    "war_readless": begin
      automatic ksc_war_test t = new(env);
      return t;
    end
    "kill_collector", "kill_memory", "kill_fetch": begin
      automatic ksc_kill_test t = new(env, name, name.substr(5, name.len() - 1));
      return t;
    end
    "dead_row": begin
      automatic ksc_dead_row_test t = new(env);
      return t;
    end
    "scrub_loss", "scrub_visit", "scrub_visit_spaced", "throughput_packed":
      return target_test(name, env);
    "nest16", "exit32", "budget_rollover", "kill_holding", "cover_corners", "watchdog_starve_64":
      return corner_test(name, env);
    default: return sched_test(name, env);
  endcase
endfunction
