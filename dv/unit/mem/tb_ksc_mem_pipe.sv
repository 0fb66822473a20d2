// Memory pipe unit test

`timescale 1ns / 1ps

module tb_ksc_mem_pipe #(
    parameter int unsigned SubCores = 1
);
  import ksc_isa_pkg::*;
  import ksc_pkg::*;

  localparam int unsigned NumQueues = SubCores * NumParts;

  localparam time Period = 2.5ns;
  localparam int unsigned RegionShift = 12;
  localparam int unsigned LendLag = 4;
  localparam int unsigned HandoffDelay = 4;
  localparam int unsigned RateWindow = 4096;

  logic clk;
  logic rst_n;
  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_req_ready;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic mem_rsp_ready;
  logic mem_idle;
  part_cfg_t [NumParts-1:0] part_cfg;
  rank_t [SubCores-1:0] rank;
  slot_info_t [SubCores-1:0][NumSlots-1:0] slot_info;
  issue_t [SubCores-1:0] issue;
  logic [SubCores-1:0][NumSlots-1:0] trk_avail;
  logic [SubCores-1:0][NumSlots-1:0] store_pending;
  mem_in_t [SubCores-1:0] mem_in;
  logic [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] mem_credit;
  ld_wr_t [SubCores-1:0] ld_wr;
  logic [SubCores-1:0][NumBanks-1:0] ld_wr_free;
  logic [SubCores-1:0][NumBanks-1:0] ld_wr_reclaim_free;
  ld_lend_t [SubCores-1:0][NumBanks-1:0] ld_lend;
  sb_clr_t [SubCores-1:0] sb_clr;
  retire_t [SubCores-1:0] retire;
  logic [NumParts-1:0] part_flush;
  logic [NumParts-1:0] part_busy;
  logic [NumParts-1:0][TagCountW-1:0] tags_held;
  fault_evt_t unowned;

  ksc_mem_pipe #(
      .SubCores(SubCores)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready),
      .mem_rsp_valid_i(mem_rsp_valid),
      .mem_rsp_i      (mem_rsp),
      .mem_rsp_ready_o(mem_rsp_ready),
      .mem_idle_i     (mem_idle),
      .part_cfg_i     (part_cfg),
      .rank_i         (rank),
      .slot_info_i    (slot_info),
      .issue_i        (issue),
      .trk_avail_o    (trk_avail),
      .store_pending_o(store_pending),
      .mem_in_i       (mem_in),
      .mem_credit_o   (mem_credit),
      .ld_wr_o        (ld_wr),
      .ld_wr_free_i   (ld_wr_free),
      .ld_wr_reclaim_free_i(ld_wr_reclaim_free),
      .ld_lend_o      (ld_lend),
      .sb_clr_o       (sb_clr),
      .retire_o       (retire),
      .part_flush_i   (part_flush),
      .part_busy_o    (part_busy),
      .tags_held_o    (tags_held),
      .unowned_o      (unowned)
  );

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  // Response port open in every cycle out of reset
  RspAlwaysReady :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rsp_ready)
  else $error("[mem] mem_rsp_ready_o low after reset");

  // One memory instruction as the testbench expects it
  typedef struct {
    int                 id;
    int                 sc;
    slot_t              slot;
    part_t              part;
    logic [SeqW-1:0]    seq;
    logic [PcW-1:0]     pc;
    logic               reclaimed;
    win_t               win;
    logic               store;
    logic               shared;
    logic [RegIdxW-1:0] rd;
    logic [BankW-1:0]   bank;
    logic [RowW-1:0]    row;
    mask_t              mask;
    warp_data_t         addr;
    warp_data_t         data;
    logic [31:0]        imm;
    trap_cause_e        pre_trap;
    logic               misaligned;
    logic               err;
    logic               flushed;
    int                 lines_expected;
    int                 lines_seen;
    mask_t              requested;
    mask_t              written;
    mask_t              placed;
    int                 extra_delay;
    int                 ready_cycle;
    int                 issue_cycle;
    int                 handoff_cycle;
    int                 first_req_cycle;
    int                 retire_cycle;
    trap_cause_e        retire_cause;
  } minst_t;

  // One response waiting in the memory model
  typedef struct {
    int                   due;
    logic [MemTagW-1:0]   tag;
    logic [LineDataW-1:0] data;
    logic                 err;
    logic                 stale;
  } pend_rsp_t;

  // Grant of the scheduler model, issued two cycles later
  typedef struct {
    int id;
    int due;
  } grant_t;

  // Load write held by the writeback model
  typedef struct {
    int    id;
    mask_t mask;
    part_t owner;
    int    due;
  } held_t;

  int errors = 0;
  int cycle = 0;
  int next_id = 1;
  minst_t insts[int];
  int by_slot_seq[string];
  int by_dst[int];
  // Queues of the models are indexed by sub-core and partition, as qi() numbers them
  int part_q[NumQueues][$];
  grant_t grant_q[SubCores][$];
  int handoff_q[NumQueues][$];
  logic [SeqW-1:0] next_seq[SubCores][NumSlots];
  int last_req_id[NumQueues];
  logic [DataW-1:0] memory[logic [32:0]];
  pend_rsp_t rsp_q[$];
  int tag_owner[int];
  part_t tag_part[int];
  int outstanding[NumParts];
  int retired = 0;
  int killed_count = 0;
  int flushed_fault_count = 0;
  int flushed_late_fault_count = 0;
  int requests = 0;
  int responses = 0;
  int loads_written = 0;
  int unowned_seen = 0;
  int min_latency = 1;
  int max_latency = 400;
  int req_ready_pct = 80;
  int err_pct = 0;
  logic model_on = 1'b1;
  logic full_mask = 1'b0;
  logic rsp_consumed = 1'b0;
  logic hold_grants = 1'b0;
  logic rate_mode = 1'b0;
  logic [NumQueues-1:0] topup = '0;
  int handoff_first = -1;
  int force_sc = -1;
  int force_bank = -1;
  int force_reclaimed = -1;
  // Class of every new instruction of a partition, when not -1
  int part_reclaimed[NumParts] = '{-1, -1, -1, -1};
  int force_pattern = -1;
  int causes[trap_cause_e];

  // Scheduler and collector model state, per sub-core and partition
  int issued_count[NumQueues];
  int handed_count[NumQueues];
  int issued_before[NumQueues];
  int handed_before[NumQueues];
  logic [NumParts-1:0] flush_seen = '0;
  int flush_start[NumParts];

  // Writeback model of each sub-core: ordinary places and one reclaim place per bank, returned by
  // pulses
  held_t held[SubCores][NumBanks][$];
  logic [SubCores-1:0][NumBanks-1:0] free_next = '0;
  held_t free_rec[SubCores][NumBanks];
  held_t pulse_rec[SubCores][NumBanks];
  held_t reclaim_held[SubCores][NumBanks][$];
  logic [SubCores-1:0][NumBanks-1:0] reclaim_free_next = '0;
  held_t reclaim_free_rec[SubCores][NumBanks];
  int reclaim_writes = 0;
  logic [NumParts-1:0] wb_flush_q = '0;
  logic [SubCores-1:0][NumBanks-1:0] bank_hold = '0;
  int wb_min = 2;
  int wb_max = 6;
  int max_held_seen = 0;
  int wr_count[SubCores];
  int both_wr_cycles = 0;
  int req_order[$];
  logic record_order = 1'b0;

  // Queue pick model: the reclaimed bit of every queued instruction, the rank and flush of the
  // cycle before, and the sub-core due to win the next tie of each kind
  logic model_queue[NumQueues][$];
  rank_t [SubCores-1:0] model_rank_q;
  logic [NumParts-1:0] model_flush_q;
  logic model_pick_q;
  int model_part_turn[2];
  int model_own_turn[2][NumParts];
  // Class of each queue in the cycle before, and counts of the intake rule for reclaimed queues
  logic [SubCores-1:0][NumParts-1:0] model_cls_q;
  int reclaimed_takes;
  int reclaim_held_back;
  int intake_breaks;
  logic model_exp_valid;
  int model_exp_sc;
  int model_exp_part;
  int model_mismatches;
  logic [SubCores-1:0][NumParts-1:0] model_eligible;
  int model_tie_kind;
  // The take seen on the queue's output in this cycle, with the model's view of the cycle before
  logic obs_valid;
  int obs_sc;
  int obs_part;
  logic [SubCores-1:0][NumParts-1:0] obs_eligible;
  int obs_tie_kind;
  int watch_part = -1;
  int ctx_contests;
  int queue_contests;
  int own_last_sc[NumParts];
  int repeats;
  int served[NumQueues];
  int own_ties[NumParts];
  int part_ties;
  // Flood of three-line loads into the marked queues
  logic [NumQueues-1:0] flood = '0;

  // Outputs as they left the last clock edge
  typedef struct packed {
    logic                                               mem_req_valid;
    mem_req_t                                           mem_req;
    logic                                               mem_rsp_ready;
    logic [SubCores-1:0][NumSlots-1:0]                  trk_avail;
    logic [SubCores-1:0][NumSlots-1:0]                  store_pending;
    logic [SubCores-1:0][NumParts-1:0][MemCreditW-1:0]  mem_credit;
    ld_wr_t [SubCores-1:0]                              ld_wr;
    ld_lend_t [SubCores-1:0][NumBanks-1:0]              ld_lend;
    sb_clr_t [SubCores-1:0]                             sb_clr;
    retire_t [SubCores-1:0]                             retire;
    logic [NumParts-1:0]                                part_busy;
    logic [NumParts-1:0][TagCountW-1:0]  tags_held;
    fault_evt_t                          unowned;
  } outputs_t;

  outputs_t edge_outputs;
  logic edge_valid = 1'b0;

  function automatic outputs_t sample_outputs();
    outputs_t now;
    now.mem_req_valid = mem_req_valid;
    now.mem_req = mem_req;
    now.mem_rsp_ready = mem_rsp_ready;
    now.trk_avail = trk_avail;
    now.store_pending = store_pending;
    now.mem_credit = mem_credit;
    now.ld_wr = ld_wr;
    now.ld_lend = ld_lend;
    now.sb_clr = sb_clr;
    now.retire = retire;
    now.part_busy = part_busy;
    now.tags_held = tags_held;
    now.unowned = unowned;
    return now;
  endfunction

  // Lent rank model: load lines accepted and not yet written, per instruction
  int wait_lines[int];
  int lend_miss[int];
  int lend_hist[SubCores][NumBanks][LendLag+1];
  ld_lend_t [SubCores-1:0][NumBanks-1:0] lend_prev1 = '0;
  ld_lend_t [SubCores-1:0][NumBanks-1:0] lend_prev2 = '0;

  function automatic logic [DataW-1:0] rotl(logic [DataW-1:0] value, int amount);
    if (amount == 0) return value;
    return (value << amount) | (value >> (DataW - amount));
  endfunction

  // Contents of a word that was never stored
  function automatic logic [DataW-1:0] initial_word(logic shared, logic [31:0] addr);
    return (addr * 32'h9E37_79B1) ^ (shared ? 32'h5A5A_0000 : 32'h0000_A5A5);
  endfunction

  function automatic logic [DataW-1:0] read_word(logic shared, logic [31:0] addr);
    logic [32:0] key;
    key = {shared, addr & ~32'h3};
    if (memory.exists(key)) return memory[key];
    return initial_word(shared, addr & ~32'h3);
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic string slot_seq(int sc, slot_t slot, logic [SeqW-1:0] seq);
    return $sformatf("%0d/%0d/%0d", sc, slot, seq);
  endfunction

  // Queue number of a sub-core and partition
  function automatic int qi(int sc, int part);
    return sc * NumParts + part;
  endfunction

  // Destination register of a load, in the register file of its sub-core
  function automatic int dst_of(int sc, logic [BankW-1:0] bank, logic [RowW-1:0] row);
    return (sc << (BankW + RowW)) | int'({bank, row});
  endfunction

  function automatic int key_of(int sc, part_t part, logic reclaimed);
    return int'(rank_key(rank[sc], part, reclaimed));
  endfunction

  // Lane addresses after the immediate
  function automatic logic [31:0] lane_addr(minst_t inst, int l);
    return inst.addr[l] + inst.imm;
  endfunction

  // Build an instruction with one addressing pattern
  typedef enum int {
    PAT_COALESCED,
    PAT_SCATTERED,
    PAT_FEW_LINES,
    PAT_SAME_WORD,
    PAT_THREE_LINES
  } pattern_e;

  function automatic int make_inst(part_t part, logic store, pattern_e pattern, logic misalign,
                                   logic empty_mask, trap_cause_e pre_trap);
    minst_t inst;
    logic [31:0] base;
    int dst_key;
    if (force_pattern >= 0) pattern = pattern_e'(force_pattern);
    inst.id = next_id++;
    if (force_sc >= 0) inst.sc = force_sc;
    else if (SubCores > 1) inst.sc = $urandom_range(0, SubCores - 1);
    else inst.sc = 0;
    inst.slot = slot_t'({3'($urandom_range(0, 7)), part});
    inst.part = part;
    inst.pc = $urandom() & ~32'h7;
    inst.reclaimed = (part_reclaimed[part] >= 0) ? 1'(part_reclaimed[part]) :
                     (force_reclaimed >= 0) ? 1'(force_reclaimed) : ($urandom_range(0, 5) == 0);
    inst.win = win_t'($urandom());
    inst.store = store;
    inst.shared = 1'($urandom());
    inst.rd = 6'($urandom());
    do begin
      inst.bank = (force_bank >= 0) ? BankW'(force_bank) : 2'($urandom());
      inst.row  = 7'($urandom());
      dst_key   = dst_of(inst.sc, inst.bank, inst.row);
    end while (by_dst.exists(
        dst_key
    ));
    if (!store) by_dst[dst_key] = inst.id;
    if (empty_mask) inst.mask = '0;
    else if (full_mask || $urandom_range(0, 2) != 0) inst.mask = '1;
    else inst.mask = mask_t'($urandom());
    inst.imm = $urandom_range(0, 3) == 0 ? 32'($urandom_range(0, 255)) * 4 : 0;
    base = 32'(inst.id) << RegionShift;
    for (int l = 0; l < WarpSize; l++) begin
      logic [31:0] target;
      unique case (pattern)
        PAT_COALESCED: target = base + 32'(4 * l);
        PAT_SCATTERED: target = base + 32'(128 * l) + 32'(4 * $urandom_range(0, 31));
        PAT_FEW_LINES:
        target = base + 32'(128 * $urandom_range(0, 2)) + 32'(4 * $urandom_range(0, 31));
        PAT_THREE_LINES: target = base + 32'(128 * (l % 3)) + 32'(4 * (l / 3));
        default: target = base + 32'(4 * $urandom_range(0, 3));
      endcase
      inst.addr[l] = target - inst.imm;
      inst.data[l] = $urandom();
    end
    inst.misaligned = 1'b0;
    if (misalign && inst.mask != '0) begin
      int lane;
      do lane = $urandom_range(0, 31); while (!inst.mask[lane]);
      inst.addr[lane] += 32'($urandom_range(1, 3));
      inst.misaligned = 1'b1;
    end
    inst.pre_trap = pre_trap;
    inst.err = 1'b0;
    inst.flushed = 1'b0;
    inst.lines_seen = 0;
    inst.requested = '0;
    inst.written = '0;
    inst.placed = '0;
    inst.extra_delay = 0;
    inst.ready_cycle = 0;
    inst.issue_cycle = -1;
    inst.handoff_cycle = -1;
    inst.first_req_cycle = -1;
    inst.retire_cycle = -1;
    inst.retire_cause = TRAP_NONE;
    inst.lines_expected = 0;
    begin
      bit lines[logic [24:0]];
      for (int l = 0; l < WarpSize; l++) begin
        if (inst.mask[l]) lines[25'(lane_addr(inst, l)>>7)] = 1'b1;
      end
      inst.lines_expected = lines.num();
    end
    insts[inst.id] = inst;
    part_q[qi(inst.sc, part)].push_back(inst.id);
    return inst.id;
  endfunction

  function automatic int random_inst(part_t part);
    pattern_e pattern;
    pattern = pattern_e'($urandom_range(0, 3));
    return make_inst(
        part,
        1'($urandom()),
        pattern,
        $urandom_range(
            0, 15
        ) == 0,
        $urandom_range(
            0, 30
        ) == 0,
        ($urandom_range(
            0, 30) == 0) ? TRAP_FAULT : TRAP_NONE
    );
  endfunction

  // One-line load or store with a full mask, from the partition's warps in turn
  int line_warp[NumQueues];

  function automatic int line_inst(part_t part);
    int id;
    int q;
    full_mask = 1'b1;
    id = make_inst(part, 1'($urandom()), PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE);
    full_mask = 1'b0;
    q = qi(insts[id].sc, part);
    insts[id].slot = slot_t'({3'(line_warp[q]), part});
    line_warp[q] = (line_warp[q] + 1) % (NumSlots / NumParts);
    return id;
  endfunction

  function automatic int line_inst_sc(int sc, part_t part);
    int id;
    int saved;
    saved = force_sc;
    force_sc = sc;
    id = line_inst(part);
    force_sc = saved;
    return id;
  endfunction

  // In-budget load of three lines with a full mask, so that its context is still busy at the
  // partition's next turn
  function automatic int flood_inst(int sc, part_t part);
    int id;
    int saved_sc;
    int saved_reclaimed;
    int q;
    saved_sc = force_sc;
    saved_reclaimed = force_reclaimed;
    force_sc = sc;
    force_reclaimed = 0;
    full_mask = 1'b1;
    id = make_inst(part, 1'b0, PAT_THREE_LINES, 1'b0, 1'b0, TRAP_NONE);
    full_mask = 1'b0;
    force_sc = saved_sc;
    force_reclaimed = saved_reclaimed;
    q = qi(sc, part);
    insts[id].slot = slot_t'({3'(line_warp[q]), part});
    line_warp[q] = (line_warp[q] + 1) % (NumSlots / NumParts);
    return id;
  endfunction

  // Count the grants of a sub-core's partition that the credit does not show yet
  function automatic int unseen_grants(int sc, part_t part, logic issued_now, part_t issued_part);
    int count;
    count = (issued_now && issued_part == part) ? 1 : 0;
    for (int i = 0; i < grant_q[sc].size(); i++) begin
      if (insts[grant_q[sc][i].id].part == part) count++;
    end
    return count;
  endfunction

  function automatic logic slot_granted(int sc, slot_t slot);
    for (int i = 0; i < grant_q[sc].size(); i++) begin
      if (insts[grant_q[sc][i].id].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Issue the grant of two cycles ago and grant the next, as the scheduler's two stages do, in
  // each sub-core
  task automatic drive_issue();
    issue = '0;
    for (int q = 0; q < NumQueues; q++) begin
      issued_before[q] = issued_count[q];
      handed_before[q] = handed_count[q];
    end
    for (int sc = 0; sc < SubCores; sc++) drive_issue_sc(sc);
  endtask

  task automatic drive_issue_sc(int sc);
    minst_t inst;
    int pick;
    if (grant_q[sc].size() != 0 && grant_q[sc][0].due == cycle) begin
      inst = insts[grant_q[sc].pop_front().id];
      issue[sc].valid = 1'b1;
      issue[sc].slot = inst.slot;
      issue[sc].part = inst.part;
      inst.seq = next_seq[sc][inst.slot]++;
      issue[sc].seq = inst.seq;
      issue[sc].reclaimed = inst.reclaimed;
      issue[sc].win = inst.win;
      issue[sc].active = '1;
      issue[sc].inst = '0;
      issue[sc].inst.opcode = inst.store ? (inst.shared ? OP_STS : OP_STG) :
                                           (inst.shared ? OP_LDS : OP_LDG);
      issue[sc].inst.pipe = PIPE_MEM;
      issue[sc].inst.rd = inst.rd;
      issue[sc].inst.wr_kind = inst.store ? WR_NONE : WR_REG;
      issue[sc].inst.pc = inst.pc;
      inst.issue_cycle = cycle;
      inst.ready_cycle = cycle + HandoffDelay + inst.extra_delay +
          (rate_mode ? 0 : $urandom_range(0, 3));
      if (part_flush[inst.part]) inst.flushed = 1'b1;
      insts[inst.id] = inst;
      by_slot_seq[slot_seq(sc, inst.slot, inst.seq)] = inst.id;
      handoff_q[qi(sc, inst.part)].push_back(inst.id);
      issued_count[qi(sc, inst.part)]++;
    end

    // Grant the oldest head whose partition has a place not yet spoken for
    if (hold_grants) return;
    pick = -1;
    for (int p = 0; p < NumParts; p++) begin
      minst_t head;
      if (part_q[qi(sc, p)].size() == 0 || part_flush[p]) continue;
      head = insts[part_q[qi(sc, p)][0]];
      if (!trk_avail[sc][head.slot] || slot_granted(sc, head.slot)) continue;
      if (issue[sc].valid && issue[sc].slot == head.slot) continue;
      if (int'(mem_credit[sc][p]) <= unseen_grants(sc, part_t'(p), issue[sc].valid, issue[sc].part))
        continue;
      if (pick < 0 || head.id < insts[part_q[qi(sc, pick)][0]].id) pick = p;
    end
    if (pick >= 0) begin
      grant_t grant;
      grant.id  = part_q[qi(sc, pick)].pop_front();
      grant.due = cycle + 2;
      grant_q[sc].push_back(grant);
    end
  endtask

  // Hand one instruction per sub-core to the pipe, in issue order per partition. The collector sees
  // the flush one cycle late and sends the units of a flushed partition killed, with an empty mask,
  // except that a unit whose fault it has met keeps TRAP_FAULT.
  task automatic drive_handoff();
    mem_in = '0;
    for (int sc = 0; sc < SubCores; sc++) drive_handoff_sc(sc);
  endtask

  task automatic drive_handoff_sc(int sc);
    int first;
    first = (handoff_first >= 0) ? handoff_first : $urandom_range(0, NumParts - 1);
    for (int k = 0; k < NumParts; k++) begin
      int p;
      int q;
      p = (first + k) % NumParts;
      q = qi(sc, p);
      if (handoff_q[q].size() != 0 && insts[handoff_q[q][0]].ready_cycle <= cycle) begin
        minst_t inst;
        inst = insts[handoff_q[q].pop_front()];
        mem_in[sc].valid = 1'b1;
        mem_in[sc].meta = '0;
        mem_in[sc].meta.slot = inst.slot;
        mem_in[sc].meta.part = inst.part;
        mem_in[sc].meta.seq = inst.seq;
        mem_in[sc].meta.pc = inst.pc;
        mem_in[sc].meta.reclaimed = inst.reclaimed;
        mem_in[sc].meta.win = inst.win;
        mem_in[sc].meta.wr_kind = inst.store ? WR_NONE : WR_REG;
        mem_in[sc].meta.rd = inst.rd;
        mem_in[sc].meta.dst_bank = inst.bank;
        mem_in[sc].meta.dst_row = inst.row;
        mem_in[sc].meta.trap = inst.pre_trap;
        mem_in[sc].opcode = inst.store ? (inst.shared ? OP_STS : OP_STG) :
                                         (inst.shared ? OP_LDS : OP_LDG);
        mem_in[sc].imm = inst.imm;
        mem_in[sc].mask = inst.mask;
        mem_in[sc].addr = inst.addr;
        mem_in[sc].data = inst.data;
        if (flush_seen[p]) begin
          mem_in[sc].meta.trap = (inst.pre_trap == TRAP_FAULT) ? TRAP_FAULT : TRAP_KILLED;
          mem_in[sc].mask = '0;
        end
        inst.handoff_cycle = cycle;
        insts[inst.id] = inst;
        handed_count[q]++;
        break;
      end
    end
  endtask

  // Drive the inputs of this cycle
  task automatic drive_inputs();
    drive_issue();
    drive_handoff();

    // Return the places freed in the writeback models last cycle
    ld_wr_free = free_next;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (free_next[sc][b]) begin
          pulse_rec[sc][b] = free_rec[sc][b];
          if (insts.exists(free_rec[sc][b].id))
            insts[free_rec[sc][b].id].placed |= free_rec[sc][b].mask;
        end
      end
    end
    free_next = '0;
    ld_wr_reclaim_free = reclaim_free_next;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (reclaim_free_next[sc][b] && insts.exists(reclaim_free_rec[sc][b].id))
          insts[reclaim_free_rec[sc][b].id].placed |= reclaim_free_rec[sc][b].mask;
      end
    end
    reclaim_free_next = '0;

    // Present the earliest due response
    if (model_on) begin
      mem_rsp_valid = 1'b0;
      mem_rsp = '0;
      foreach (rsp_q[i]) begin
        if (rsp_q[i].due <= cycle) begin
          mem_rsp_valid = 1'b1;
          mem_rsp.tag   = rsp_q[i].tag;
          mem_rsp.data  = rsp_q[i].data;
          mem_rsp.err   = rsp_q[i].err;
          break;
        end
      end
    end
    mem_req_ready = ($urandom_range(1, 100) <= req_ready_pct);
  endtask

  // Perform an accepted line request in the memory model
  task automatic accept_request();
    int id;
    minst_t inst;
    pend_rsp_t rsp;
    logic [31:0] line_base;
    mask_t lanes;
    logic [LineBytes-1:0] be;
    logic [LineWords-1:0][DataW-1:0] words;
    requests++;
    if (!mem_idle) fail("request before the memory side was idle");
    if (tag_owner.exists(mem_req.tag))
      fail($sformatf("tag %0d sent while outstanding", mem_req.tag));
    line_base = {mem_req.line, 7'd0};
    id = int'(line_base >> RegionShift);
    if (!insts.exists(id)) begin
      fail($sformatf("request to unknown region %h", line_base));
      return;
    end
    inst = insts[id];
    if (inst.part != mem_req.part) fail("request carries the wrong partition");
    outstanding[inst.part]++;
    if (outstanding[inst.part] > int'(part_cfg[inst.part].tag_quota)) begin
      fail($sformatf("partition %0d over its tag quota", inst.part));
    end
    tag_owner[mem_req.tag] = id;
    tag_part[mem_req.tag] = inst.part;
    rsp.tag = mem_req.tag;
    rsp.due = cycle + $urandom_range(min_latency, max_latency);
    rsp.err = ($urandom_range(1, 100) <= err_pct);
    rsp.stale = 1'b0;
    rsp.data = '0;
    if (inst.first_req_cycle < 0) inst.first_req_cycle = cycle;
    if (record_order) req_order.push_back(inst.sc);

    // Orphaned requests of a killed partition are only answered
    if (inst.flushed) begin
      insts[id] = inst;
      rsp_q.push_back(rsp);
      return;
    end
    if (inst.misaligned || inst.pre_trap != TRAP_NONE) fail("request for a trapping instruction");
    if (inst.store != mem_req.write || inst.shared != mem_req.shared) fail("request kind wrong");
    if (id < last_req_id[qi(inst.sc, inst.part)])
      fail($sformatf("sub-core %0d partition %0d requests out of issue order", inst.sc, inst.part));
    last_req_id[qi(inst.sc, inst.part)] = id;

    // Expected lanes, byte enables and store data of this line
    lanes = '0;
    be = '0;
    words = '0;
    for (int l = 0; l < WarpSize; l++) begin
      if (inst.mask[l] && (lane_addr(inst, l) >> 7) == mem_req.line) begin
        int w;
        w = int'(lane_addr(inst, l) >> 2) % LineWords;
        lanes[l] = 1'b1;
        be[w*4+:4] = 4'hF;
        words[w] = inst.data[l];
      end
    end
    if ((lanes & inst.requested) != '0) fail("lane requested twice");
    if (lanes == '0) fail("request with no lane of its instruction");
    inst.requested |= lanes;
    inst.lines_seen++;
    if (mem_req.be != be) fail($sformatf("byte enables wrong for instruction %0d", id));
    if (inst.store && mem_req.data != words)
      fail($sformatf("store data wrong for instruction %0d", id));

    for (int w = 0; w < LineWords; w++) begin
      logic [31:0] addr;
      addr = line_base + 32'(4 * w);
      if (!inst.store) rsp.data[w*DataW+:DataW] = read_word(inst.shared, addr);
      else if (!rsp.err && be[w*4]) memory[{inst.shared, addr}] = words[w];
    end
    if (rsp.err) inst.err = 1'b1;
    if (!inst.store) begin
      if (!wait_lines.exists(id)) begin
        wait_lines[id] = 0;
        lend_miss[id]  = 0;
      end
      wait_lines[id]++;
    end
    insts[id] = inst;
    rsp_q.push_back(rsp);
  endtask

  // Drop a load line from the lent rank model
  task automatic line_left(int id);
    if (!wait_lines.exists(id)) return;
    wait_lines[id]--;
    if (wait_lines[id] <= 0) begin
      wait_lines.delete(id);
      lend_miss.delete(id);
    end
  endtask

  // Remove a consumed response
  task automatic consume_response();
    responses++;
    foreach (rsp_q[i]) begin
      if (rsp_q[i].tag == mem_rsp.tag && rsp_q[i].due <= cycle) begin
        if (!rsp_q[i].stale && tag_owner.exists(mem_rsp.tag)) begin
          int id;
          id = tag_owner[mem_rsp.tag];
          outstanding[tag_part[mem_rsp.tag]]--;
          tag_owner.delete(mem_rsp.tag);
          if (rsp_q[i].err) line_left(id);
        end
        rsp_q.delete(i);
        break;
      end
    end
  endtask

  // Check a load write against the memory contents and take it into the writeback model
  task automatic check_load_write(int sc);
    int id;
    minst_t inst;
    held_t entry;
    int taken;
    loads_written++;
    if (ld_wr[sc].own_reclaimed) begin
      taken = reclaim_held[sc][ld_wr[sc].bank].size() +
              (ld_wr_reclaim_free[sc][ld_wr[sc].bank] ? 1 : 0);
      if (taken >= 1)
        fail($sformatf("reclaimed load write to bank %0d with its reclaim place taken", ld_wr[sc].bank));
    end else begin
      taken = held[sc][ld_wr[sc].bank].size() + (ld_wr_free[sc][ld_wr[sc].bank] ? 1 : 0);
      if (taken >= LdWrSlots)
        fail($sformatf("load write to bank %0d with no free place", ld_wr[sc].bank));
    end
    if (!by_dst.exists(dst_of(sc, ld_wr[sc].bank, ld_wr[sc].row))) begin
      fail("load write to a row no load targets");
      return;
    end
    id   = by_dst[dst_of(sc, ld_wr[sc].bank, ld_wr[sc].row)];
    inst = insts[id];
    if (ld_wr[sc].own_reclaimed != inst.reclaimed)
      fail($sformatf("load write of instruction %0d (reclaimed %0d) sent with own_reclaimed %0d", id,
                     inst.reclaimed, ld_wr[sc].own_reclaimed));
    if (ld_wr[sc].own_reclaimed && (ld_wr[sc].part != inst.part || !ld_wr[sc].reclaimed))
      fail($sformatf("reclaimed load write of instruction %0d carries a rank not its own", id));
    if (!ld_wr[sc].own_reclaimed && ld_wr[sc].reclaimed)
      fail($sformatf("in-budget load write of instruction %0d carries a reclaimed rank", id));
    if (inst.sc != sc)
      fail($sformatf("load write of sub-core %0d instruction %0d sent to sub-core %0d", inst.sc, id, sc));
    if (ld_wr[sc].owner != inst.part)
      fail($sformatf("load write of instruction %0d names owner %0d", id, ld_wr[sc].owner));
    // The sender takes the flush a cycle late, so a write can still leave in the second cycle of
    // the flush. The writeback drops it, because its own copy of the flush is set by then.
    if (inst.flushed && cycle > flush_start[inst.part] + 1)
      fail($sformatf("load write for killed instruction %0d after the second cycle of the flush", id
           ));
    if ((ld_wr[sc].mask & ~inst.mask) != '0) fail("load write outside the execution mask");
    if ((ld_wr[sc].mask & inst.written) != '0) fail("lane written twice");
    for (int l = 0; l < WarpSize; l++) begin
      if (ld_wr[sc].mask[l] && ld_wr[sc].data[l] != read_word(inst.shared, lane_addr(inst, l))) begin
        fail($sformatf(
             "instruction %0d lane %0d loaded %h, expected %h",
             id,
             l,
             ld_wr[sc].data[l],
             read_word(
                 inst.shared, lane_addr(inst, l)
             )
             ));
      end
    end
    if (!inst.flushed && key_of(sc, 
            ld_wr[sc].part, ld_wr[sc].reclaimed
        ) < key_of(sc, 
            inst.part, inst.reclaimed
        )) begin
      fail("load write ranked below its own partition");
    end

    // Take the lend of the bank at send time, which is one or two cycles old here
    if (!ld_wr[sc].own_reclaimed && lend_prev1[sc][ld_wr[sc].bank].valid && lend_prev2[sc][ld_wr[sc].bank].valid) begin
      int lent_before;
      lent_before = key_of(sc, lend_prev1[sc][ld_wr[sc].bank].part, lend_prev1[sc][ld_wr[sc].bank].reclaimed);
      if (key_of(sc, lend_prev2[sc][ld_wr[sc].bank].part, lend_prev2[sc][ld_wr[sc].bank].reclaimed) < lent_before)
        lent_before = key_of(sc, lend_prev2[sc][ld_wr[sc].bank].part, lend_prev2[sc][ld_wr[sc].bank].reclaimed);
      if (key_of(sc, ld_wr[sc].part, ld_wr[sc].reclaimed) < lent_before)
        fail($sformatf("load write to bank %0d ranked below the lend of its bank", ld_wr[sc].bank));
    end
    inst.written |= ld_wr[sc].mask;
    insts[id] = inst;
    line_left(id);
    entry.id = id;
    entry.mask = ld_wr[sc].mask;
    entry.owner = ld_wr[sc].owner;
    entry.due = cycle + $urandom_range(wb_min - 1, wb_max - 1);
    if (ld_wr[sc].own_reclaimed) begin
      reclaim_held[sc][ld_wr[sc].bank].push_back(entry);
      reclaim_writes++;
      return;
    end
    held[sc][ld_wr[sc].bank].push_back(entry);
    if (held[sc][ld_wr[sc].bank].size() > max_held_seen) max_held_seen = held[sc][ld_wr[sc].bank].size();
  endtask

  // Write or drop the oldest held load of each bank, and pulse its place back next cycle
  task automatic writeback_model();
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (held[sc][b].size() != 0) begin
          held_t head;
          head = held[sc][b][0];
          if (wb_flush_q[head.owner] || (!bank_hold[sc][b] && head.due <= cycle)) begin
            free_rec[sc][b]  = held[sc][b].pop_front();
            free_next[sc][b] = 1'b1;
          end
        end
        if (reclaim_held[sc][b].size() != 0) begin
          held_t head;
          head = reclaim_held[sc][b][0];
          if (wb_flush_q[head.owner] || (!bank_hold[sc][b] && head.due <= cycle)) begin
            reclaim_free_rec[sc][b]  = reclaim_held[sc][b].pop_front();
            reclaim_free_next[sc][b] = 1'b1;
          end
        end
      end
    end
    wb_flush_q = part_flush;
  endtask

  // Compare the lent ranks with the loads waiting for each bank
  task automatic check_lend(int sc);
    int best_now[NumBanks];
    for (int b = 0; b < NumBanks; b++) best_now[b] = -1;
    foreach (wait_lines[id]) begin
      minst_t inst;
      int key;
      inst = insts[id];
      if (inst.sc != sc || inst.reclaimed) continue;
      key  = key_of(sc, inst.part, inst.reclaimed);
      if (key > best_now[inst.bank]) best_now[inst.bank] = key;
      if (!inst.flushed) begin
        if (!ld_lend[sc][inst.bank].valid || key_of(sc, 
                ld_lend[sc][inst.bank].part, ld_lend[sc][inst.bank].reclaimed
            ) < key) begin
          lend_miss[id]++;
        end else begin
          lend_miss[id] = 0;
        end
        if (lend_miss[id] == LendLag) begin
          fail($sformatf(
               "sub-core %0d bank %0d lends %0d/%0d while instruction %0d of partition %0d waits",
               sc,
               inst.bank,
               ld_lend[sc][inst.bank].valid,
               ld_lend[sc][inst.bank].part,
               id,
               inst.part
               ));
        end
      end
    end
    if (mem_req_valid && !mem_req.write) begin
      int id;
      id = int'({mem_req.line, 7'd0} >> RegionShift);
      if (insts.exists(id) && !insts[id].store && insts[id].sc == sc && !insts[id].reclaimed) begin
        int key;
        key = key_of(sc, insts[id].part, insts[id].reclaimed);
        if (key > best_now[insts[id].bank]) best_now[insts[id].bank] = key;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      int best;
      for (int i = LendLag; i > 0; i--) lend_hist[sc][b][i] = lend_hist[sc][b][i-1];
      lend_hist[sc][b][0] = best_now[b];
      best = -1;
      for (int i = 0; i <= LendLag; i++) if (lend_hist[sc][b][i] > best) best = lend_hist[sc][b][i];
      if (ld_lend[sc][b].valid && ld_lend[sc][b].reclaimed)
        fail($sformatf("sub-core %0d bank %0d lends a reclaimed class", sc, b));
      if (ld_lend[sc][b].valid) begin
        if (best < 0) fail($sformatf("bank %0d lends a rank with no load waiting", b));
        else if (key_of(sc, ld_lend[sc][b].part, ld_lend[sc][b].reclaimed) > best) begin
          fail($sformatf(
               "bank %0d lends partition %0d above every load waiting for it", b, ld_lend[sc][b].part));
        end
      end
    end
  endtask

  // Check a retire against the instruction
  task automatic check_retire(int sc);
    int id;
    minst_t inst;
    trap_cause_e cause;
    logic [DataW-1:0] sig;
    string key;
    key = slot_seq(sc, retire[sc].slot, retire[sc].seq);
    if (!by_slot_seq.exists(key)) begin
      fail($sformatf("unexpected or repeated retire %s", key));
      return;
    end
    id = by_slot_seq[key];
    by_slot_seq.delete(key);
    inst = insts[id];
    retired++;
    causes[retire[sc].cause] = causes.exists(retire[sc].cause) ? causes[retire[sc].cause] + 1 : 1;
    if (retire[sc].part != inst.part || retire[sc].pc != inst.pc || retire[sc].reclaimed != inst.reclaimed ||
        retire[sc].launch_id != slot_info[sc][inst.slot].launch_id) begin
      fail($sformatf("retire fields wrong for instruction %0d", id));
    end
    if (retire[sc].win != inst.win) begin
      fail($sformatf(
           "instruction %0d retired with win %0d, issued with %0d", id, retire[sc].win, inst.win));
    end
    // A flushed instruction keeps a fault from the collector, whether its operands reached the
    // pipe before or after the flush did, and it retires only once they have arrived
    if (inst.flushed && inst.pre_trap == TRAP_FAULT) begin
      if (retire[sc].cause != TRAP_FAULT) begin
        fail($sformatf(
             "flushed instruction %0d with a collector fault, %s, retired with %s, expected TRAP_FAULT",
             id, (inst.handoff_cycle < 0) ? "not handed over yet" :
             $sformatf("handed over %0d cycles into the flush", inst.handoff_cycle - flush_start[inst.part]),
             retire[sc].cause.name()));
      end
      if (inst.handoff_cycle >= flush_start[inst.part]) flushed_late_fault_count++;
      if (retire[sc].cause == TRAP_FAULT) flushed_fault_count++;
    end
    if (retire[sc].cause == TRAP_KILLED) begin
      killed_count++;
      if (!inst.flushed) fail($sformatf("instruction %0d killed without a flush", id));
    end else if (inst.flushed && inst.pre_trap == TRAP_FAULT) begin
      if (retire[sc].sig != '0) fail($sformatf("instruction %0d signature %h, expected 0", id,
                                               retire[sc].sig));
    end else begin
      // An entry noted finished just before the flush can still retire with its own cause in the
      // first or second cycle of the flush
      if (inst.flushed && cycle > flush_start[inst.part] + 1) begin
        fail($sformatf(
             "instruction %0d of partition %0d retired with %s %0d cycles into its flush (issued %0d, handed over %0d, first request %0d)",
             id,
             inst.part,
             retire[sc].cause.name(),
             cycle - flush_start[inst.part],
             inst.issue_cycle - flush_start[inst.part],
             inst.handoff_cycle - flush_start[inst.part],
             inst.first_req_cycle - flush_start[inst.part]
             ));
      end
      if (inst.pre_trap != TRAP_NONE) cause = inst.pre_trap;
      else if (inst.misaligned) cause = TRAP_MISALIGNED;
      else if (inst.err) cause = TRAP_MEM_ERR;
      else cause = TRAP_NONE;
      if (retire[sc].cause != cause) begin
        fail($sformatf(
             "instruction %0d retired with %s, expected %s", id, retire[sc].cause.name(), cause.name()
             ));
      end
      if (cause == TRAP_NONE || cause == TRAP_MEM_ERR) begin
        if (inst.lines_seen != inst.lines_expected || inst.requested != inst.mask) begin
          fail($sformatf(
               "instruction %0d sent %0d lines, expected %0d",
               id,
               inst.lines_seen,
               inst.lines_expected
               ));
        end
      end
      if (!inst.store && inst.placed != inst.written) begin
        fail($sformatf("load %0d retired before the places of its writes came back", id));
      end
      sig = '0;
      if (cause == TRAP_NONE && !inst.store) begin
        if (inst.written != inst.mask)
          fail($sformatf("instruction %0d retired before its data", id));
        for (int l = 0; l < WarpSize; l++) begin
          if (inst.mask[l]) sig ^= rotl(read_word(inst.shared, lane_addr(inst, l)), l);
        end
      end
      if (retire[sc].sig != sig)
        fail($sformatf("instruction %0d signature %h, expected %h", id, retire[sc].sig, sig));
    end
    if (!inst.store) begin
      if (!(sb_clr[sc].valid && sb_clr[sc].slot == inst.slot && sb_clr[sc].kind == WR_REG && sb_clr[sc].idx == inst.rd)) begin
        fail($sformatf("scoreboard release wrong for instruction %0d", id));
      end
      by_dst.delete(dst_of(sc, inst.bank, inst.row));
    end else if (sb_clr[sc].valid) begin
      fail("scoreboard release for a store");
    end
    inst.retire_cycle = cycle;
    inst.retire_cause = retire[sc].cause;
    if (!inst.flushed) begin
      insts.delete(id);
      wait_lines.delete(id);
      lend_miss.delete(id);
    end else begin
      insts[id] = inst;
    end
  endtask

  // Forget the queue pick model at a reset of the pipe
  task automatic model_reset();
    for (int q = 0; q < NumQueues; q++) model_queue[q].delete();
    model_rank_q = '0;
    model_flush_q = '0;
    model_pick_q = 1'b0;
    model_part_turn = '{0, 0};
    model_cls_q = '0;
    for (int p = 0; p < NumParts; p++) begin
      model_own_turn[0][p] = 0;
      model_own_turn[1][p] = 0;
      own_last_sc[p] = -1;
    end
    model_exp_valid = 1'b0;
    model_eligible = '0;
    model_tie_kind = 0;
  endtask

  // Compare the take of the cycle before with the model, then predict this cycle's take from the
  // queues, the rank and flush of the cycle before and the free contexts. Each sub-core offers its
  // best queue, lowest partition first at equal keys. Equal offers of one partition go to the
  // sub-core that did not win that partition's last such tie, and equal offers of different
  // partitions to the sub-core that did not win the last tie of that kind (sub-core 0 at first),
  // with separate records for in-budget and reclaimed ties. A queue holding only reclaimed
  // instructions is eligible only when no queue could be taken in the next cycle for an in-budget
  // instruction, by the queue's contents, this cycle's hand-overs and the contexts that the
  // coalescer may free in the next cycle.
  task automatic model_pick();
    logic [NumParts-1:0] ctx_free;
    logic [NumParts-1:0] ctx_free_next;
    logic [SubCores-1:0][NumParts-1:0] cls;
    logic blocked;
    int key[SubCores][NumParts];
    int best[SubCores];
    int win_sc;

    // Compare the queue's output with the expected take
    obs_valid = u_dut.u_queue.inst_valid_o;
    obs_sc = int'(u_dut.u_queue.inst_subcore_o);
    obs_part = int'(u_dut.u_queue.inst_o.meta.part);
    obs_eligible = model_eligible;
    obs_tie_kind = model_tie_kind;
    if (obs_valid !== model_exp_valid ||
        (obs_valid && (obs_sc != model_exp_sc || obs_part != model_exp_part))) begin
      model_mismatches++;
      if (model_mismatches > 10) errors++;
      else
        fail($sformatf("queue took %s, the model expected %s", obs_valid ?
             $sformatf("sub-core %0d partition %0d", obs_sc, obs_part) : "nothing",
             model_exp_valid ? $sformatf("sub-core %0d partition %0d", model_exp_sc,
             model_exp_part) : "nothing"));
    end

    // Follow the queue's own take, so that one wrong take is reported once
    if (obs_valid) begin
      int c;
      c = model_cls_q[obs_sc][obs_part];
      served[qi(obs_sc, obs_part)]++;
      if (model_queue[qi(obs_sc, obs_part)].size() != 0)
        void'(model_queue[qi(obs_sc, obs_part)].pop_front());
      if (obs_tie_kind == 1) begin
        own_ties[obs_part]++;
        model_own_turn[c][obs_part] = 1 - obs_sc;
      end else if (obs_tie_kind == 2) begin
        part_ties++;
        model_part_turn[c] = 1 - obs_sc;
      end
    end

    // Check that a reclaimed take left this cycle, in which the adders are held, to no queue
    // that could be taken for an in-budget instruction
    ctx_free = u_dut.u_queue.ctx_free_i;
    if (obs_valid && model_cls_q[obs_sc][obs_part]) begin
      reclaimed_takes++;
      for (int sc = 0; sc < SubCores; sc++) begin
        for (int p = 0; p < NumParts; p++) begin
          logic budget;
          budget = 1'b0;
          foreach (model_queue[qi(sc, p)][i]) if (!model_queue[qi(sc, p)][i]) budget = 1'b1;
          if (budget && ctx_free[p] && !model_flush_q[p]) begin
            intake_breaks++;
            fail($sformatf(
                 "reclaimed take of sub-core %0d partition %0d holds the adders while the in-budget queue of sub-core %0d partition %0d could be taken",
                 obs_sc, obs_part, sc, p));
          end
        end
      end
    end

    // Hold reclaimed queues back while an in-budget queue could be taken in the next cycle
    ctx_free_next = u_dut.u_queue.ctx_free_next_i;
    blocked = 1'b0;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int p = 0; p < NumParts; p++) begin
        logic budget;
        budget = mem_in[sc].valid && mem_in[sc].meta.part == part_t'(p) && !mem_in[sc].meta.reclaimed;
        foreach (model_queue[qi(sc, p)][i]) if (!model_queue[qi(sc, p)][i]) budget = 1'b1;
        if (budget && ctx_free_next[p]) blocked = 1'b1;
      end
    end

    // Find the eligible queues and the best offer of each sub-core
    for (int sc = 0; sc < SubCores; sc++) begin
      best[sc] = -1;
      for (int p = 0; p < NumParts; p++) begin
        logic reclaimed;
        int q;
        q = qi(sc, p);
        reclaimed = 1'b1;
        foreach (model_queue[q][i]) if (!model_queue[q][i]) reclaimed = 1'b0;
        cls[sc][p] = reclaimed;
        model_eligible[sc][p] = (model_queue[q].size() != 0) && ctx_free[p] && !model_flush_q[p] &&
                                !obs_valid;
        if (model_eligible[sc][p] && reclaimed && blocked) begin
          model_eligible[sc][p] = 1'b0;
          reclaim_held_back++;
        end
        key[sc][p] = int'(rank_key(model_rank_q[sc], part_t'(p), reclaimed));
        if (model_eligible[sc][p] && (best[sc] < 0 || key[sc][p] > key[sc][best[sc]])) best[sc] = p;
      end
    end
    model_cls_q = cls;

    // Compare the offers of the sub-cores
    win_sc = -1;
    model_tie_kind = 0;
    for (int sc = 0; sc < SubCores; sc++) begin
      if (best[sc] < 0) continue;
      if (win_sc < 0 || key[sc][best[sc]] > key[win_sc][best[win_sc]]) begin
        win_sc = sc;
      end else if (key[sc][best[sc]] == key[win_sc][best[win_sc]]) begin
        if (best[sc] == best[win_sc]) begin
          model_tie_kind = 1;
          win_sc = model_own_turn[cls[sc][best[sc]]][best[sc]];
        end else begin
          model_tie_kind = 2;
          win_sc = model_part_turn[cls[sc][best[sc]]];
        end
      end
    end
    model_exp_valid = (win_sc >= 0);
    model_exp_sc = (win_sc >= 0) ? win_sc : 0;
    model_exp_part = (win_sc >= 0) ? best[win_sc] : 0;

    // Write the hand-overs and empty the flushed queues
    for (int sc = 0; sc < SubCores; sc++) begin
      if (mem_in[sc].valid && !part_flush[mem_in[sc].meta.part])
        model_queue[qi(sc, mem_in[sc].meta.part)].push_back(mem_in[sc].meta.reclaimed);
    end
    for (int p = 0; p < NumParts; p++) begin
      if (part_flush[p]) begin
        for (int sc = 0; sc < SubCores; sc++) model_queue[qi(sc, p)].delete();
      end
    end
    model_rank_q = rank;
    model_flush_q = part_flush;
  endtask

  // Check that a partition ranked first in both sub-cores wins every take and every stage A pick
  // that it enters, and that the ties of its own two queues alternate
  task automatic watch_first_part();
    int p;
    logic others;
    p = watch_part;
    if (obs_valid && (obs_eligible[0][p] || (SubCores > 1 && obs_eligible[SubCores-1][p]))) begin
      others = 1'b0;
      for (int sc = 0; sc < SubCores; sc++) begin
        for (int o = 0; o < NumParts; o++) if (o != p && obs_eligible[sc][o]) others = 1'b1;
      end
      if (others) queue_contests++;
      if (obs_part != p)
        fail($sformatf("partition %0d took the queue turn of partition %0d, which ranks first", obs_part, p));
    end
    if (obs_valid && obs_tie_kind == 1 && obs_part == p) begin
      if (own_last_sc[p] >= 0 && obs_sc == own_last_sc[p]) begin
        repeats++;
        if (repeats > 10) errors++;
        else fail($sformatf("sub-core %0d won two ties of partition %0d in a row", obs_sc, p));
      end
      own_last_sc[p] = obs_sc;
    end
    if (u_dut.u_coalescer.eligible[p]) begin
      if (u_dut.u_coalescer.eligible != (NumParts'(1) << p)) ctx_contests++;
      if (!u_dut.u_coalescer.pick_valid || int'(u_dut.u_coalescer.pick) != p)
        fail($sformatf("stage A passed over the context of partition %0d, which ranks first", p));
    end
  endtask

  // Check one cycle of outputs
  task automatic check_cycle();
    if (edge_valid && sample_outputs() != edge_outputs) begin
      fail("an output changed after the inputs of the cycle were driven");
    end
    model_pick();
    if (watch_part >= 0) watch_first_part();
    rsp_consumed = mem_rsp_valid && mem_rsp_ready;
    if (mem_req_valid && mem_req_ready) accept_request();
    if (mem_rsp_valid && mem_rsp_ready) consume_response();
    if (SubCores > 1 && ld_wr[0].valid && ld_wr[1].valid) both_wr_cycles++;
    for (int sc = 0; sc < SubCores; sc++) begin
      if (ld_wr[sc].valid) wr_count[sc]++;
      if (ld_wr[sc].valid) check_load_write(sc);
      if (retire[sc].valid) check_retire(sc);
      else if (sb_clr[sc].valid) fail($sformatf("sub-core %0d scoreboard release without retire", sc));
    end
    if (unowned.valid) begin
      unowned_seen++;
      if (!unowned.unowned) fail("unowned event without the unowned flag");
    end
    for (int p = 0; p < NumParts; p++) begin
      if (tags_held[p] > part_cfg[p].tag_quota)
        fail($sformatf("partition %0d holds %0d tags", p, tags_held[p]));
      for (int sc = 0; sc < SubCores; sc++) begin
        int q;
        q = qi(sc, p);
        if (int'(mem_credit[sc][p]) + issued_before[q] - handed_before[q] > int'(MemCredits)) begin
          fail($sformatf(
               "sub-core %0d partition %0d shows %0d free places with %0d instructions not handed over",
               sc,
               p,
               mem_credit[sc][p],
               issued_before[q] - handed_before[q]
               ));
        end
      end
    end
    for (int sc = 0; sc < SubCores; sc++) check_lend(sc);
    writeback_model();
    lend_prev2 = lend_prev1;
    lend_prev1 = ld_lend;
  endtask

  // Run one clock
  task automatic step();
    for (int q = 0; q < NumQueues; q++) begin
      while (topup[q] && part_q[q].size() < 6) void'(line_inst_sc(q / NumParts, part_t'(q % NumParts)));
      while (flood[q] && part_q[q].size() < 6) void'(flood_inst(q / NumParts, part_t'(q % NumParts)));
    end
    drive_inputs();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #0.05;
    edge_outputs = sample_outputs();
    edge_valid   = 1'b1;
    #0.05;
    flush_seen = part_flush;
    cycle++;
  endtask

  function automatic int in_flight();
    int count;
    count = by_slot_seq.size();
    for (int sc = 0; sc < SubCores; sc++) count += grant_q[sc].size();
    for (int q = 0; q < NumQueues; q++) count += part_q[q].size() + handoff_q[q].size();
    return count;
  endfunction

  function automatic int writes_held();
    int count;
    count = 0;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) count += held[sc][b].size() + reclaim_held[sc][b].size();
    end
    return count;
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((in_flight() != 0 || rsp_q.size() != 0 || writes_held() != 0) && cycle - start < limit)
      step();
    if (in_flight() != 0)
      fail($sformatf("%0d instructions not retired after %0d cycles", in_flight(), limit));
    repeat (4) step();
    if (part_busy != '0) fail($sformatf("part_busy %b after the drain", part_busy));
    for (int p = 0; p < NumParts; p++) begin
      if (tags_held[p] != '0)
        fail($sformatf("partition %0d still holds %0d tags", p, tags_held[p]));
      for (int sc = 0; sc < SubCores; sc++) begin
        if (mem_credit[sc][p] != MemCreditW'(MemCredits))
          fail($sformatf("sub-core %0d partition %0d shows %0d free places after the drain", sc, p,
                         mem_credit[sc][p]));
      end
    end
  endtask

  // Check nothing of a partition is left once its busy flag has fallen
  task automatic check_idle_part(part_t part);
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int i = 0; i < held[sc][b].size(); i++) begin
          if (held[sc][b][i].owner == part)
            fail($sformatf("partition %0d idle with a load write held for sub-core %0d bank %0d",
                           part, sc, b));
        end
        if (reclaim_held[sc][b].size() != 0 && reclaim_held[sc][b][0].owner == part)
          fail($sformatf("partition %0d idle with a reclaimed load write held for sub-core %0d bank %0d",
                         part, sc, b));
        if (reclaim_free_next[sc][b] && reclaim_free_rec[sc][b].owner == part)
          fail($sformatf("partition %0d idle before its reclaim place of sub-core %0d bank %0d returned",
                         part, sc, b));
        if (free_next[sc][b] && free_rec[sc][b].owner == part)
          fail($sformatf(
               "partition %0d idle before the place of its write to sub-core %0d bank %0d returned",
               part, sc, b));
      end
      if (ld_wr[sc].valid && ld_wr[sc].owner == part)
        fail("partition idle while sending a load write");
      if (issued_count[qi(sc, part)] != handed_count[qi(sc, part)])
        fail($sformatf(
             "sub-core %0d partition %0d idle with %0d instructions not handed over",
             sc,
             part,
             issued_count[qi(sc, part)] - handed_count[qi(sc, part)]
             ));
    end
  endtask

  // Flush a partition until it holds nothing, the collector handing its units over killed
  task automatic kill_partition(part_t part, int limit);
    int start;
    part_flush[part]  = 1'b1;
    flush_start[part] = cycle;
    foreach (insts[id]) begin
      if (insts[id].part == part) insts[id].flushed = 1'b1;
    end
    for (int sc = 0; sc < SubCores; sc++) begin
      int q;
      q = qi(sc, part);
      for (int i = 0; i < part_q[q].size(); i++) begin
        int id;
        id = part_q[q][i];
        if (!insts[id].store) by_dst.delete(dst_of(sc, insts[id].bank, insts[id].row));
        insts.delete(id);
      end
      part_q[q].delete();
    end
    start = cycle;
    step();
    while (part_busy[part] && cycle - start < limit) step();
    if (part_busy[part]) begin
      fail($sformatf("partition %0d still busy %0d cycles into its kill", part, limit));
    end else begin
      check_idle_part(part);
    end
    step();
    for (int sc = 0; sc < SubCores; sc++) begin
      if (mem_credit[sc][part] != MemCreditW'(MemCredits))
        fail($sformatf("sub-core %0d partition %0d shows %0d free places after its kill", sc, part,
                       mem_credit[sc][part]));
    end
    foreach (by_slot_seq[key]) begin
      if (insts[by_slot_seq[key]].part == part) begin
        fail($sformatf("instruction %0d of the killed partition did not retire", by_slot_seq[key]));
      end
    end
    foreach (wait_lines[id]) begin
      if (insts[id].part == part) begin
        wait_lines.delete(id);
        lend_miss.delete(id);
      end
    end
    part_flush[part] = 1'b0;
  endtask

  task automatic set_quota(int q0, int q1, int q2, int q3);
    part_cfg[0].tag_quota = 7'(q0);
    part_cfg[1].tag_quota = 7'(q1);
    part_cfg[2].tag_quota = 7'(q2);
    part_cfg[3].tag_quota = 7'(q3);
  endtask

  // Set the memory model's latency range and the chance of accepting a request
  task automatic set_memory(int min_cycles, int max_cycles, int ready_pct);
    min_latency   = min_cycles;
    max_latency   = max_cycles;
    req_ready_pct = ready_pct;
  endtask

  task automatic set_rank_sc(int sc, part_t first, part_t second, part_t third, part_t fourth);
    rank[sc].pos[first]  = 2'd0;
    rank[sc].pos[second] = 2'd1;
    rank[sc].pos[third]  = 2'd2;
    rank[sc].pos[fourth] = 2'd3;
    rank[sc].in_budget   = '1;
  endtask

  task automatic set_rank(part_t first, part_t second, part_t third, part_t fourth);
    for (int sc = 0; sc < SubCores; sc++) set_rank_sc(sc, first, second, third, fourth);
  endtask

  task automatic clear_models();
    for (int q = 0; q < NumQueues; q++) begin
      issued_count[q]  = 0;
      handed_count[q]  = 0;
      issued_before[q] = 0;
      handed_before[q] = 0;
    end
    for (int p = 0; p < NumParts; p++) flush_start[p] = -1;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int b = 0; b < NumBanks; b++) begin
        held[sc][b].delete();
        reclaim_held[sc][b].delete();
        for (int i = 0; i <= LendLag; i++) lend_hist[sc][b][i] = -1;
      end
      grant_q[sc].delete();
    end
    free_next  = '0;
    reclaim_free_next = '0;
    wb_flush_q = '0;
    lend_prev1 = '0;
    lend_prev2 = '0;
    wait_lines.delete();
    lend_miss.delete();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    issue = '0;
    mem_in = '0;
    ld_wr_free = '0;
    ld_wr_reclaim_free = '0;
    clear_models();
    model_reset();
    edge_valid = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  // Stop the streams and forget what was never granted
  task automatic stop_streams();
    topup = '0;
    flood = '0;
    for (int q = 0; q < NumQueues; q++) begin
      for (int i = 0; i < part_q[q].size(); i++) begin
        int id;
        id = part_q[q][i];
        if (!insts[id].store) by_dst.delete(dst_of(insts[id].sc, insts[id].bank, insts[id].row));
        insts.delete(id);
      end
      part_q[q].delete();
    end
  endtask

  // Run one kind of traffic and count retires per cycle over the rate window
  int rate_issued[SubCores];
  int rate_served[NumQueues];

  task automatic measure_rate(logic [NumQueues-1:0] queues, output real rate);
    int start_retired;
    int start_requests;
    int start_issued;
    int start;
    rate_mode = 1'b1;
    set_memory(1, 4, 100);
    wb_min = 2;
    wb_max = 3;
    topup  = queues;
    repeat (300) step();
    for (int sc = 0; sc < SubCores; sc++) rate_issued[sc] = 0;
    start = cycle;
    start_retired = retired;
    start_requests = requests;
    start_issued = 0;
    for (int q = 0; q < NumQueues; q++) start_issued += issued_count[q];
    for (int q = 0; q < NumQueues; q++) rate_issued[q / NumParts] -= issued_count[q];
    for (int q = 0; q < NumQueues; q++) rate_served[q] = -served[q];
    while (cycle - start < RateWindow) step();
    for (int q = 0; q < NumQueues; q++) rate_served[q] += served[q];
    rate = real'(retired - start_retired) / real'(RateWindow);
    for (int q = 0; q < NumQueues; q++) start_issued -= issued_count[q];
    $display("[mem]   %0d retired, %0d issued and %0d lines requested in %0d cycles",
             retired - start_retired, -start_issued, requests - start_requests, RateWindow);
    $display("[mem]   taken from each queue (sub-core, partition): %p", rate_served);
    for (int q = 0; q < NumQueues; q++) rate_issued[q / NumParts] += issued_count[q];
    stop_streams();
    drain(4000);
    rate_mode = 1'b0;
    wb_max = 6;
    req_ready_pct = 80;
  endtask

  initial begin
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    mem_idle = 1'b0;
    ld_wr_free = '0;
    ld_wr_reclaim_free = '0;
    part_flush = '0;
    part_cfg = '0;
    set_quota(16, 16, 16, 16);
    rank = '0;
    set_rank(0, 1, 2, 3);
    for (int q = 0; q < NumQueues; q++) begin
      last_req_id[q] = 0;
      line_warp[q]   = 0;
    end
    for (int p = 0; p < NumParts; p++) outstanding[p] = 0;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_info[sc][s] = '0;
        slot_info[sc][s].launch_id = 16'($urandom());
        slot_info[sc][s].part = part_t'(s);
        next_seq[sc][s] = '0;
      end
    end
    do_reset();

    // Stale responses before the memory side reports idle
    $display("[mem] stale responses after reset");
    begin
      int stale_taken;
      stale_taken = 0;
      void'(make_inst(2'd0, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      model_on = 1'b0;
      for (int i = 0; i < 30; i++) begin
        mem_rsp_valid = 1'b1;
        mem_rsp.tag   = 6'(i);
        mem_rsp.data  = {32{$urandom()}};
        mem_rsp.err   = 1'($urandom());
        step();
        if (!rsp_consumed) fail("stale response not accepted");
        else stale_taken++;
        if (mem_req_valid) fail("request before idle");
        if (any_ld_wr() || unowned.valid) fail("stale response was not dropped");
      end
      mem_rsp_valid = 1'b0;
      model_on = 1'b1;
      mem_idle = 1'b1;
      drain(2000);
      $display("[mem]   %0d stale responses dropped", stale_taken);
    end

    // Coalesced, scattered and same-word patterns with short latency
    $display("[mem] coalesced and scattered loads and stores");
    min_latency = 1;
    max_latency = 20;
    for (int i = 0; i < 60; i++) begin
      void'(make_inst(part_t'(i % 4), 1'(i % 3 == 0), pattern_e'(i % 4), 1'b0, 1'b0, TRAP_NONE));
    end
    drain(20000);

    // One scattered instruction sends one line per cycle
    $display("[mem] line rate");
    begin
      int first;
      int last;
      int sent_before;
      int lines;
      set_quota(32, 8, 8, 8);
      req_ready_pct = 100;
      min_latency = 100;
      max_latency = 100;
      first = -1;
      sent_before = requests;
      lines = insts[make_inst(2'd0, 1'b1, PAT_SCATTERED, 1'b0, 1'b0, TRAP_NONE)].lines_expected;
      for (int i = 0; i < 100; i++) begin
        int seen;
        seen = requests;
        step();
        if (requests != seen) begin
          if (first < 0) first = cycle;
          last = cycle;
        end
      end
      $display("[mem]   %0d lines presented in %0d cycles", requests - sent_before,
               last - first + 1);
      if (requests - sent_before != lines || last - first + 1 != lines) begin
        fail($sformatf("%0d lines took %0d cycles", lines, last - first + 1));
      end
      drain(2000);
      set_quota(16, 16, 16, 16);
      req_ready_pct = 80;
    end

    // Scattered loads of every partition answered in 1 to 4 cycles, so responses arrive back to
    // back. Each partition loads into its own bank. The first pass returns places slowly.
    $display("[mem] response rate");
    for (int pass = 0; pass < 2; pass++) begin
      int  start;
      int  taken_before;
      int  held_cycles;
      real rate;
      set_quota(16, 16, 16, 16);
      set_memory(1, 4, 100);
      wb_min = 2;
      wb_max = (pass == 0) ? 12 : 2;
      full_mask = 1'b1;
      for (int i = 0; i < 96; i++) begin
        force_bank = i % 4;
        void'(make_inst(part_t'(i % 4), 1'b0, PAT_SCATTERED, 1'b0, 1'b0, TRAP_NONE));
      end
      force_bank = -1;
      full_mask  = 1'b0;
      repeat (200) step();
      start = cycle;
      taken_before = responses;
      held_cycles = 0;
      while (cycle - start < 2048) begin
        step();
        if (mem_rsp_valid && !rsp_consumed) held_cycles++;
      end
      rate = real'(responses - taken_before) / 2048.0;
      $display(
          "[mem]   places back after %0d to %0d cycles: %0d responses in 2048 cycles (%.3f per cycle), port held %0d cycles",
          wb_min, wb_max, responses - taken_before, rate, held_cycles);
      if (pass == 1 && rate < 0.9) begin
        fail($sformatf("%.3f responses accepted per cycle, at least 0.9 required", rate));
      end
      if (held_cycles != 0) fail($sformatf("response port held %0d cycles", held_cycles));
      drain(20000);
    end
    wb_max = 6;
    req_ready_pct = 80;

    // One-line loads and stores, memory answering in 1 to 4 cycles
    $display("[mem] memory instruction rate");
    begin
      real alone;
      real four;
      measure_rate(NumQueues'(1), alone);
      $display("[mem]   partition 0 alone: %.3f instructions per cycle over %0d cycles", alone,
               RateWindow);
      if (alone < 0.25)
        fail($sformatf("one partition reached %.3f, at least 0.25 required", alone));
      measure_rate(NumQueues'(4'hF), four);
      $display("[mem]   four partitions: %.3f instructions per cycle over %0d cycles", four,
               RateWindow);
      if (four < 0.45)
        fail($sformatf("four partitions reached %.3f, at least 0.45 required", four));
    end

    // Misaligned lanes, collector traps and empty masks
    $display("[mem] misaligned, trapped and empty instructions");
    for (int i = 0; i < 12; i++) begin
      void'(make_inst(
          part_t'(i % 4),
          1'(i % 2),
          PAT_SCATTERED,
          i % 3 == 0,
          i % 3 == 1,
          (i % 3 == 2) ? TRAP_FAULT : TRAP_NONE
      ));
    end
    drain(2000);

    // Random traffic, latency 1 to 400, errors, slow places and small quotas
    $display("[mem] random traffic with long latency, errors and backpressure");
    min_latency = 1;
    max_latency = 400;
    err_pct = 4;
    req_ready_pct = 60;
    wb_max = 20;
    set_quota(2, 6, 24, 32);
    for (int i = 0; i < 300; i++) void'(random_inst(part_t'($urandom())));
    drain(100000);
    err_pct = 0;
    wb_max  = 6;
    $display(
        "[mem]   %0d requests, %0d responses, %0d load writes, %0d retired, %0d writes held in one bank at most",
        requests, responses, loads_written, retired, max_held_seen);

    // Responses with tags that are not outstanding
    $display("[mem] unknown tags");
    begin
      int sent;
      int seen_before;
      sent = 0;
      seen_before = unowned_seen;
      model_on = 1'b0;
      for (int t = 0; t < 8; t++) begin
        mem_rsp_valid = 1'b1;
        mem_rsp.tag   = 6'(t * 7);
        mem_rsp.err   = 1'b0;
        step();
        sent++;
      end
      mem_rsp_valid = 1'b0;
      model_on = 1'b1;
      repeat (4) step();
      if (unowned_seen - seen_before != sent)
        fail($sformatf("%0d unowned events for %0d unknown tags", unowned_seen - seen_before, sent
             ));
    end

    // A second response with the tag of the one just taken is unowned, for a store and a load
    $display("[mem] duplicate response right behind the first");
    for (int kind = 0; kind < 2; kind++) begin
      int seen_before;
      pend_rsp_t first;
      set_memory(1, 1, 100);
      model_on = 1'b0;
      mem_rsp_valid = 1'b0;
      void'(make_inst(2'd2, 1'(kind == 0), PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      while (rsp_q.size() == 0) step();
      first = rsp_q[0];
      seen_before = unowned_seen;
      mem_rsp_valid = 1'b1;
      mem_rsp.tag = first.tag;
      mem_rsp.data = first.data;
      mem_rsp.err = first.err;
      step();
      step();
      mem_rsp_valid = 1'b0;
      model_on = 1'b1;
      repeat (4) step();
      if (unowned_seen != seen_before + 1) begin
        fail($sformatf(
             "%0d unowned events for one duplicate %s response",
             unowned_seen - seen_before,
             kind == 0 ? "store" : "load"
             ));
      end
      drain(2000);
      req_ready_pct = 80;
    end

    // Issue into the last free place, back to back from several warps of one partition, with
    // the place of the queue head freed at every cycle position around the burst
    $display("[mem] back-to-back issue into the last free place");
    set_memory(1, 4, 100);
    for (int offset = -3; offset <= 10; offset++) begin
      int freed_at;
      int first_issue;
      int last_issue;
      int burst[$];
      int bsc;
      bsc = (offset + 3) % SubCores;
      force_sc = bsc;
      burst.delete();
      part_cfg[1].tag_quota = '0;
      for (int i = 0; i < MemCredits; i++) begin
        int id;
        id = line_inst(2'd1);
        insts[id].slot = slot_t'({3'(i), 2'd1});
      end
      repeat (20) step();
      if (mem_credit[bsc][1] != MemCreditW'(1)) begin
        fail($sformatf(
             "offset %0d: %0d free places with one instruction in the context and the rest queued",
             offset,
             mem_credit[bsc][1]
             ));
      end
      for (int i = 0; i < 4; i++) begin
        int id;
        id = line_inst(2'd1);
        insts[id].slot = slot_t'({3'(3 + i), 2'd1});
        burst.push_back(id);
      end
      freed_at = cycle + offset + 2;
      while (cycle < freed_at) step();
      part_cfg[1].tag_quota = 7'd16;
      while (cycle - freed_at < 300 && insts.exists(
          burst[3]
      ) && insts[burst[3]].issue_cycle < 0)
      step();
      first_issue = insts.exists(burst[0]) ? insts[burst[0]].issue_cycle : -1;
      last_issue  = insts.exists(burst[3]) ? insts[burst[3]].issue_cycle : -1;
      $display(
          "[mem]   quota back %0d cycles after the first grant: burst issued from %0d to %0d cycles after it",
          offset + 2, first_issue - freed_at, last_issue - freed_at);
      drain(2000);
      force_sc = -1;
    end
    set_quota(16, 16, 16, 16);
    req_ready_pct = 80;

    // A request presented across a kill is held, accepted and orphaned
    $display("[mem] kill with a request presented under backpressure");
    begin
      int presented_for;
      set_memory(30, 60, 0);
      for (int i = 0; i < 4; i++)
      void'(make_inst(2'd1, 1'b0, PAT_FEW_LINES, 1'b0, 1'b0, TRAP_NONE));
      presented_for = 0;
      while (!(mem_req_valid && mem_req.part == 2'd1) && presented_for < 200) begin
        step();
        presented_for++;
      end
      if (!mem_req_valid) fail("no request presented");
      $display("[mem]   partition 1 request for tag %0d presented, killing", mem_req.tag);
      fork
        kill_partition(2'd1, 2000);
        begin
          mem_req_t held_req;
          held_req = mem_req;
          repeat (20) begin
            step_check_held(held_req);
          end
          if (!part_busy[1]) fail("partition idle while its request is presented");
          if (tags_held[1] == '0) fail("presented tag not counted");
          req_ready_pct = 100;
        end
      join
      if (tags_held[1] != '0) fail("orphaned tag not freed");
      req_ready_pct = 80;
      drain(4000);
    end

    // Kill a partition in the middle of random traffic
    $display("[mem] kill in mid-traffic");
    set_quota(8, 16, 16, 24);
    set_memory(1, 400, 70);
    for (int i = 0; i < 120; i++) void'(random_inst(part_t'($urandom())));
    repeat (300) step();
    kill_partition(2'd2, 3000);
    drain(100000);
    $display("[mem]   %0d killed instructions retired", killed_count);

    // Kill each partition in turn at random points of continuous traffic
    $display("[mem] repeated kills under traffic");
    begin
      int killed_before;
      killed_before = killed_count;
      set_memory(1, 60, 80);
      wb_max = 10;
      for (int round = 0; round < 8; round++) begin
        for (int i = 0; i < 40; i++) void'(random_inst(part_t'($urandom())));
        repeat ($urandom_range(5, 150)) step();
        kill_partition(part_t'(round % NumParts), 3000);
      end
      drain(100000);
      wb_max = 6;
      $display("[mem]   8 kills, %0d instructions retired killed", killed_count - killed_before);
    end

    // Kill, and a halt whose first flush cycle still sees a live hand-off, with instructions
    // queued, in the collector and in flight. The partition then runs loads again.
    $display("[mem] kill and halt with instructions queued and in flight");
    for (int variant = 0; variant < 2; variant++) begin
      int killed_before;
      int retired_before;
      int ids[$];
      int live_id;
      int ksc;
      int kq;
      ksc = variant % SubCores;
      kq = qi(ksc, 2);
      ids.delete();
      set_quota(16, 16, 2, 16);
      set_memory(150, 200, 100);
      killed_before = killed_count;
      for (int i = 0; i < 10; i++) begin
        int id;
        force_pattern = int'(PAT_FEW_LINES);
        force_sc = ksc;
        id = make_inst(2'd2, 1'($urandom()), PAT_FEW_LINES, 1'b0, 1'b0, TRAP_NONE);
        force_sc = -1;
        force_pattern = -1;
        if (i == 2) insts[id].extra_delay = (variant == 0) ? 60 : 1000;
        ids.push_back(id);
      end
      for (int i = 0; i < 10; i++) void'(random_inst(part_t'(i % 2 == 0 ? 0 : 3)));
      begin
        int start;
        start = cycle;
        while (!(mem_credit[ksc][2] == '0 && tags_held[2] != '0 && handoff_q[kq].size() != 0 &&
                 insts[handoff_q[kq][0]].extra_delay != 0) && cycle - start < 400) begin
          step();
        end
      end
      repeat (10) step();
      live_id = -1;
      if (variant == 1 && handoff_q[kq].size() != 0) begin
        live_id = handoff_q[kq][0];
        insts[live_id].ready_cycle = cycle;
        handoff_first = 2;
      end
      $display("[mem]   %s: %0d places free, %0d tags held, %0d in the collector",
               variant == 0 ? "kill" : "halt", mem_credit[ksc][2], tags_held[2], handoff_q[kq].size());
      if (!(mem_credit[ksc][2] == '0 && tags_held[2] != '0 && handoff_q[kq].size() != 0))
        fail("flush case did not reach instructions queued, in the collector and in flight");
      kill_partition(2'd2, 3000);
      handoff_first = -1;
      if (variant == 1) begin
        if (live_id < 0 || !insts.exists(live_id)) fail("halt case found no unit to hand over");
        else if (insts[live_id].handoff_cycle != flush_start[2])
          fail("halt case did not hand over a live instruction in the first cycle of the flush");
      end
      foreach (ids[i]) begin
        if (insts.exists(ids[i]) && insts[ids[i]].issue_cycle >= 0) begin
          if (insts[ids[i]].retire_cycle < 0)
            fail($sformatf("instruction %0d of the flushed partition never retired", ids[i]));
          else if (insts[ids[i]].retire_cause != TRAP_KILLED)
            fail($sformatf(
                 "instruction %0d queued or in flight at the flush retired with %s",
                 ids[i],
                 insts[ids[i]].retire_cause.name()
                 ));
        end
      end
      $display("[mem]   %0d instructions retired killed", killed_count - killed_before);
      if (variant == 1) repeat (50) step();

      // Run loads of the partition again
      set_quota(16, 16, 16, 16);
      min_latency = 1;
      max_latency = 20;
      retired_before = retired;
      for (int i = 0; i < 12; i++) begin
        void'(make_inst(2'd2, 1'b0, pattern_e'(i % 4), 1'b0, 1'b0, TRAP_NONE));
      end
      drain(4000);
      if (retired - retired_before < 12) fail("loads did not run again after the flush");
    end
    req_ready_pct = 80;

    // Kill a partition whose faulted instructions wait in its queue behind a slow scattered load.
    // Those handed over before the kill retire with TRAP_FAULT, the others with TRAP_KILLED.
    $display("[mem] kill with faulted instructions in the queue");
    begin
      int ids[$];
      int faults_before;
      int waited;
      set_quota(16, 16, 2, 16);
      set_memory(150, 200, 100);
      faults_before = flushed_fault_count;
      force_sc = 0;
      ids.push_back(make_inst(2'd2, 1'b0, PAT_SCATTERED, 1'b0, 1'b0, TRAP_NONE));
      ids.push_back(make_inst(2'd2, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_FAULT));
      ids.push_back(make_inst(2'd2, 1'b1, PAT_COALESCED, 1'b0, 1'b0, TRAP_FAULT));
      force_sc = -1;
      waited = 0;
      while (!(insts[ids[1]].handoff_cycle >= 0 && insts[ids[2]].handoff_cycle >= 0) && waited < 400) begin
        step();
        waited++;
      end
      repeat (10) step();
      if (!(insts[ids[1]].handoff_cycle >= 0 && insts[ids[2]].handoff_cycle >= 0) ||
          insts[ids[1]].retire_cycle >= 0 || insts[ids[2]].retire_cycle >= 0) begin
        fail("faulted instructions were not waiting in the pipe at the kill");
      end
      kill_partition(2'd2, 3000);
      foreach (ids[i]) begin
        $display("[mem]   %s retired with %s", i == 0 ? "scattered load" :
                 i == 1 ? "faulted load" : "faulted store", insts[ids[i]].retire_cause.name());
        if (insts[ids[i]].retire_cycle < 0) fail($sformatf("instruction %0d never retired", ids[i]));
        else if (insts[ids[i]].retire_cause != ((i == 0) ? TRAP_KILLED : TRAP_FAULT))
          fail($sformatf("instruction %0d retired with %s", ids[i],
                         insts[ids[i]].retire_cause.name()));
      end
      set_quota(16, 16, 16, 16);
      set_memory(1, 20, 80);
      drain(4000);
      if (flushed_fault_count == faults_before) fail("no faulted instruction retired with TRAP_FAULT under the kill");
    end

    // Kill a partition while its faulted store and load are issued but not handed over, so that
    // their operands reach the pipe only during the flush. Both must retire with TRAP_FAULT, and
    // only after their hand-over.
    $display("[mem] kill before the hand-over of faulted instructions");
    begin
      int ids[$];
      int late_before;
      int waited;
      set_memory(1, 20, 100);
      late_before = flushed_late_fault_count;
      force_sc = 0;
      ids.push_back(make_inst(2'd3, 1'b1, PAT_COALESCED, 1'b0, 1'b0, TRAP_FAULT));
      ids.push_back(make_inst(2'd3, 1'b0, PAT_SCATTERED, 1'b0, 1'b0, TRAP_FAULT));
      ids.push_back(make_inst(2'd3, 1'b1, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      force_sc = -1;
      foreach (ids[i]) insts[ids[i]].extra_delay = 40;
      waited = 0;
      while (insts[ids[2]].issue_cycle < 0 && waited < 200) begin
        step();
        waited++;
      end
      if (insts[ids[2]].issue_cycle < 0) fail("faulted instructions were not issued");
      foreach (ids[i]) begin
        if (insts[ids[i]].handoff_cycle >= 0)
          fail($sformatf("instruction %0d was handed over before the kill", ids[i]));
      end
      kill_partition(2'd3, 3000);
      foreach (ids[i]) begin
        trap_cause_e want;
        want = (i == 2) ? TRAP_KILLED : TRAP_FAULT;
        $display("[mem]   %s handed over %0d cycles into the flush, retired %0d cycles into it with %s",
                 i == 0 ? "faulted store" : i == 1 ? "faulted load" : "plain store",
                 insts[ids[i]].handoff_cycle - flush_start[3],
                 insts[ids[i]].retire_cycle - flush_start[3], insts[ids[i]].retire_cause.name());
        if (insts[ids[i]].retire_cycle < 0) fail($sformatf("instruction %0d never retired", ids[i]));
        else if (insts[ids[i]].retire_cause != want)
          fail($sformatf("instruction %0d retired with %s, expected %s", ids[i],
                         insts[ids[i]].retire_cause.name(), want.name()));
        else if (insts[ids[i]].retire_cycle <= insts[ids[i]].handoff_cycle)
          fail($sformatf("instruction %0d retired before its hand-over", ids[i]));
      end
      if (flushed_late_fault_count - late_before != 2)
        fail($sformatf("%0d faulted instructions handed over during the flush retired with TRAP_FAULT, expected 2",
                       flushed_late_fault_count - late_before));
      set_quota(16, 16, 16, 16);
      drain(4000);
    end

    // Reclaimed floods beside in-budget instructions that arrive at random: a reclaimed queue is
    // taken only when no in-budget queue can be taken in the cycle of its hold, which the pick
    // model and the check in model_pick compare on every take
    $display("[mem] intake of reclaimed queues beside in-budget arrivals");
    begin
      int takes_before;
      int held_before;
      int budget_ids[$];
      int worst;
      set_rank(0, 1, 2, 3);
      set_memory(1, 4, 100);
      rate_mode = 1'b1;
      wb_max = 3;
      takes_before = reclaimed_takes;
      held_before = reclaim_held_back;
      part_reclaimed = '{0, 1, 1, 0};
      for (int sc = 0; sc < SubCores; sc++) topup[qi(sc, 0)+:NumParts] = 4'b0110;
      for (int i = 0; i < 1500; i++) begin
        if ($urandom_range(0, 5) == 0) begin
          budget_ids.push_back(line_inst_sc($urandom_range(0, SubCores - 1), 2'd0));
          if ($urandom_range(0, 3) == 0)
            budget_ids.push_back(line_inst_sc($urandom_range(0, SubCores - 1), 2'd3));
        end
        step();
      end
      stop_streams();
      drain(4000);
      part_reclaimed = '{-1, -1, -1, -1};
      rate_mode = 1'b0;
      wb_max = 6;
      $display("[mem]   %0d reclaimed takes checked, %0d reclaimed queues held back for in-budget ones, %0d in-budget instructions",
               reclaimed_takes - takes_before, reclaim_held_back - held_before, budget_ids.size());
      if (reclaimed_takes - takes_before < 100) fail("too few reclaimed takes to check the intake rule");
      if (reclaim_held_back - held_before == 0) fail("no reclaimed queue was held back");
    end

    // A reclaimed head must not hold an in-budget instruction behind it below reclaimed floods
    // of better-ranked partitions
    $display("[mem] in-budget instruction behind a reclaimed head");
    begin
      int head_id;
      int next;
      int alone_id;
      int start;
      set_rank(1, 2, 3, 0);
      set_memory(1, 4, 100);
      rate_mode = 1'b1;
      wb_max = 3;
      force_reclaimed = 1;
      for (int sc = 0; sc < SubCores; sc++) topup[qi(sc, 0)+:NumParts] = 4'b1110;
      repeat (200) step();

      // A reclaimed instruction alone, for comparison
      alone_id = line_inst_sc(0, 2'd0);
      start = cycle;
      while (insts.exists(
          alone_id
      ) && insts[alone_id].first_req_cycle < 0 && cycle - start < 400)
      step();
      if (insts.exists(alone_id) && insts[alone_id].first_req_cycle >= 0) begin
        $display("[mem]   reclaimed instruction alone: first request %0d cycles after its hand-off",
                 insts[alone_id].first_req_cycle - insts[alone_id].handoff_cycle);
      end else if (insts.exists(alone_id) && insts[alone_id].retire_cycle < 0) begin
        $display("[mem]   reclaimed instruction alone: no request within 400 cycles of the flood");
      end else begin
        $display("[mem]   reclaimed instruction alone: served");
      end

      // A reclaimed head with an in-budget instruction behind it
      head_id = line_inst_sc(0, 2'd0);
      force_reclaimed = 0;
      next = line_inst_sc(0, 2'd0);
      force_reclaimed = 1;
      start = cycle;
      while (insts.exists(next) && insts[next].handoff_cycle < 0 && cycle - start < 600) step();
      start = cycle;
      while (insts.exists(next) && insts[next].first_req_cycle < 0 && cycle - start < 200) step();
      if (!insts.exists(next) || insts[next].first_req_cycle < 0) begin
        fail("in-budget instruction behind a reclaimed head not served within 200 cycles");
      end else begin
        $display(
            "[mem]   reclaimed head: first request %0d cycles after the in-budget hand-off, in-budget instruction %0d cycles",
            insts[head_id].first_req_cycle - insts[next].handoff_cycle,
            insts[next].first_req_cycle - insts[next].handoff_cycle);
        if (insts[next].first_req_cycle - insts[next].handoff_cycle > 40)
          fail("in-budget instruction behind a reclaimed head waited more than 40 cycles");
      end
      force_reclaimed = -1;
      stop_streams();
      drain(4000);
      rate_mode = 1'b0;
      wb_max = 6;
      set_rank(0, 1, 2, 3);
      req_ready_pct = 80;
    end

    // Bank 0 keeps its places while partition 2 loads into bank 1
    $display("[mem] one bank held while loads to another bank flow");
    begin
      int held_ids[$];
      int flow_ids[$];
      int start;
      int done;
      held_ids.delete();
      flow_ids.delete();
      set_memory(1, 10, 100);
      for (int sc = 0; sc < SubCores; sc++) bank_hold[sc][0] = 1'b1;
      force_bank   = 0;
      for (int i = 0; i < 12; i++) begin
        held_ids.push_back(make_inst(2'd1, 1'b0, pattern_e'(i % 3), 1'b0, 1'b0, TRAP_NONE));
      end
      repeat (100) step();
      force_bank = 1;
      for (int i = 0; i < 40; i++) begin
        flow_ids.push_back(make_inst(2'd2, 1'b0, pattern_e'(i % 3), 1'b0, 1'b0, TRAP_NONE));
      end
      force_bank = -1;
      start = cycle;
      done = 0;
      while (done < flow_ids.size() && cycle - start < 3000) begin
        step();
        done = 0;
        foreach (flow_ids[i]) if (!insts.exists(flow_ids[i])) done++;
      end
      $display(
          "[mem]   %0d of %0d partition 2 loads retired in %0d cycles, bank 0 holding %0d writes",
          done, flow_ids.size(), cycle - start, held_in_bank(0));
      if (done != flow_ids.size()) fail("loads to a free bank stalled behind a held bank");
      foreach (held_ids[i]) begin
        if (!insts.exists(held_ids[i])) begin
          fail($sformatf("load %0d to the held bank retired", held_ids[i]));
        end
      end
      bank_hold = '0;
      drain(4000);
      req_ready_pct = 80;
    end

    // Loads waiting for a held bank lend the rank of partition 0 to it
    // Held in-budget loads lend their rank to their bank. Held reclaimed loads wait in the bank's
    // reclaim place and lend nothing, and an in-budget load behind them lends its own rank.
    $display("[mem] rank lent to held load data");
    for (int variant = 0; variant < 2; variant++) begin
      int   lent;
      int   lsc;
      logic reclaimed;
      reclaimed = (variant == 1);
      lsc = (variant + 1) % SubCores;
      set_memory(1, 5, 100);
      bank_hold[lsc][2] = 1'b1;
      force_sc = lsc;
      force_bank = 2;
      force_reclaimed = reclaimed;
      for (int i = 0; i < 4; i++)
      void'(make_inst(2'd3, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      for (int i = 0; i < 200 && (reclaimed ? reclaim_held[lsc][2].size() < 1 :
                                  held[lsc][2].size() < LdWrSlots); i++) step();
      repeat (20) step();
      if (reclaimed) begin
        if (reclaim_held[lsc][2].size() != 1 || held[lsc][2].size() != 0)
          fail($sformatf("bank 2 holds %0d reclaimed and %0d ordinary writes of reclaimed loads",
                         reclaim_held[lsc][2].size(), held[lsc][2].size()));
        if (ld_lend[lsc][2].valid) fail("bank 2 lends a rank while only reclaimed loads wait for it");
      end else if (!(ld_lend[lsc][2].valid && ld_lend[lsc][2].part == 2'd3)) begin
        fail("bank 2 does not lend the rank of the partition 3 loads waiting for it");
      end
      min_latency = 400;
      max_latency = 400;
      force_reclaimed = 0;
      void'(make_inst(2'd0, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      force_bank = -1;
      force_reclaimed = -1;
      force_sc = -1;
      lent = -1;
      for (int i = 0; i < 60; i++) begin
        step();
        if (ld_lend[lsc][2].valid && ld_lend[lsc][2].part == 2'd0) lent = i;
        if (lent >= 0) break;
      end
      if (lent < 0) fail("bank 2 did not lend the rank of the partition 0 load");
      else if (ld_lend[lsc][2].reclaimed) fail("lent reclaimed bit set");
      else
        $display("[mem]   in-budget partition 0 load lent to bank 2 beside held %s loads",
                 reclaimed ? "reclaimed" : "in-budget");
      bank_hold = '0;
      drain(2000);
    end

    // Reset in mid-traffic, then stale responses from before it
    $display("[mem] reset in mid-traffic");
    begin
      min_latency = 20;
      max_latency = 200;
      for (int i = 0; i < 40; i++) void'(random_inst(part_t'($urandom())));
      repeat (150) step();
      mem_idle = 1'b0;
      foreach (rsp_q[i]) rsp_q[i].stale = 1'b1;
      for (int q = 0; q < NumQueues; q++) begin
        part_q[q].delete();
        handoff_q[q].delete();
        last_req_id[q] = 0;
      end
      for (int p = 0; p < NumParts; p++) outstanding[p] = 0;
      by_slot_seq.delete();
      by_dst.delete();
      insts.delete();
      tag_owner.delete();
      tag_part.delete();
      for (int sc = 0; sc < SubCores; sc++) begin
        for (int s = 0; s < NumSlots; s++) next_seq[sc][s] = '0;
      end
      do_reset();
      void'(make_inst(2'd1, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      while (rsp_q.size() != 0) begin
        step();
        if (mem_rsp_valid && !rsp_consumed) fail("stale response held after reset");
        if (any_ld_wr() || unowned.valid || any_retire()) fail("stale response reached the pipe");
      end
      mem_idle = 1'b1;
      drain(3000);
    end

    if (SubCores > 1) two_subcore_tests();

    repeat (4) step();
    foreach (causes[c]) $display("[mem]   retired with %s: %0d", c.name(), causes[c]);
    $display("[mem]   queue takes checked against the model: %0d, %0d mismatches", served.sum(),
             model_mismatches);
    $display("[mem]   flushed instructions that kept a collector fault: %0d (%0d handed over during the flush)",
             flushed_fault_count, flushed_late_fault_count);
    $display("[mem]   reclaimed takes checked against the intake rule: %0d, %0d held back, %0d reclaimed load writes",
             reclaimed_takes, reclaim_held_back, reclaim_writes);
    if (errors == 0) begin
      $display("[mem] PASS: %0d retired (%0d killed), %0d requests, %0d load writes", retired,
               killed_count, requests, loads_written);
    end else begin
      $fatal(1, "[mem] FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Compare every credit with the model: free places are MemCredits less the instructions issued
  // and not yet taken into the context
  task automatic check_credits(string when, int in_context[NumQueues]);
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int p = 0; p < NumParts; p++) begin
        int expected;
        expected = int'(MemCredits) - issued_count[qi(sc, p)] + in_context[qi(sc, p)];
        if (int'(mem_credit[sc][p]) != expected)
          fail($sformatf("%s: sub-core %0d partition %0d shows %0d free places, expected %0d", when,
                         sc, p, mem_credit[sc][p], expected));
      end
    end
  endtask

  task automatic two_subcore_tests();
    // Same and different partitions from both sub-cores, random traffic
    $display("[mem] two sub-cores: random traffic of the same and different partitions");
    begin
      int wr_before[SubCores];
      set_memory(1, 100, 80);
      set_quota(8, 16, 24, 16);
      err_pct = 2;
      for (int sc = 0; sc < SubCores; sc++) wr_before[sc] = wr_count[sc];
      for (int i = 0; i < 200; i++) begin
        force_sc = i % SubCores;
        void'(random_inst(part_t'((i / 2) % NumParts)));
      end
      force_sc = -1;
      drain(100000);
      err_pct = 0;
      set_quota(16, 16, 16, 16);
      $display("[mem]   load writes: %0d to sub-core 0, %0d to sub-core 1", wr_count[0] - wr_before[0],
               wr_count[1] - wr_before[1]);
    end

    // Credits of each sub-core and partition while partition 1 has no tag quota, so that its
    // context keeps the first instruction taken and both queues fill, then a kill
    $display("[mem] two sub-cores: credits per sub-core and partition, kill with both queues full");
    begin
      int in_context[NumQueues];
      int ids[$];
      ids.delete();
      for (int q = 0; q < NumQueues; q++) in_context[q] = 0;
      clear_counts();
      set_memory(1, 4, 100);
      part_cfg[1].tag_quota = '0;
      for (int i = 0; i < MemCredits; i++) begin
        ids.push_back(line_inst_sc(0, 2'd1));
        insts[ids[$]].slot = slot_t'({3'(i), 2'd1});
      end
      repeat (30) step();
      in_context[qi(0, 1)] = 1;
      check_credits("three from sub-core 0", in_context);
      for (int i = 0; i < MemCredits; i++) begin
        ids.push_back(line_inst_sc(1, 2'd1));
        insts[ids[$]].slot = slot_t'({3'(i), 2'd1});
      end
      repeat (30) step();
      check_credits("three from each sub-core", in_context);
      ids.push_back(line_inst_sc(0, 2'd1));
      insts[ids[$]].slot = slot_t'({3'(4), 2'd1});
      repeat (30) step();
      check_credits("four from sub-core 0", in_context);
      if (mem_credit[0][1] != '0 || mem_credit[1][1] != '0)
        fail("the queues of partition 1 are not both full");

      // Keep the other partitions busy from both sub-cores across the kill
      for (int i = 0; i < 24; i++) void'(random_inst(part_t'((i % 3 == 0) ? 0 : ((i % 3 == 1) ? 2 : 3))));
      repeat (5) step();
      $display("[mem]   partition 1: %0d and %0d places free in sub-cores 0 and 1, killing",
               mem_credit[0][1], mem_credit[1][1]);
      kill_partition(2'd1, 3000);
      foreach (ids[i]) begin
        if (!insts.exists(ids[i]) || insts[ids[i]].retire_cause != TRAP_KILLED ||
            insts[ids[i]].retire_cycle < 0)
          fail($sformatf("instruction %0d of the full queues did not retire killed", ids[i]));
      end
      part_cfg[1].tag_quota = 7'd16;
      drain(20000);
    end

    // Load writes of both sub-cores: the banks of sub-core 0 held while those of sub-core 1 take
    // writes, then both released together. The held loads of partitions 0 and 1 keep their tags
    // in the buffer, so they stay well within the quotas that sub-core 1 shares.
    $display("[mem] two sub-cores: load writes with the banks of sub-core 0 held");
    begin
      int held_ids[$];
      int flow_ids[$];
      int start;
      int done;
      int both_before;
      int wr1_before;
      held_ids.delete();
      flow_ids.delete();
      set_memory(1, 4, 100);
      bank_hold[0] = '1;
      force_sc = 0;
      force_reclaimed = 0;
      for (int i = 0; i < 16; i++) begin
        force_bank = i % NumBanks;
        held_ids.push_back(make_inst(part_t'(i % 2), 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      end
      force_reclaimed = -1;
      force_bank = -1;
      repeat (100) step();
      force_sc = 1;
      for (int i = 0; i < 40; i++) begin
        flow_ids.push_back(make_inst(part_t'(i % NumParts), 1'b0, pattern_e'(i % 3), 1'b0, 1'b0,
                                     TRAP_NONE));
      end
      force_sc = -1;
      start = cycle;
      done = 0;
      wr1_before = wr_count[1];
      while (done < flow_ids.size() && cycle - start < 4000) begin
        step();
        done = 0;
        foreach (flow_ids[i]) if (!insts.exists(flow_ids[i])) done++;
      end
      $display(
          "[mem]   %0d of %0d sub-core 1 loads retired in %0d cycles (%0d writes), sub-core 0 holding %0d writes",
          done, flow_ids.size(), cycle - start, wr_count[1] - wr1_before, held_in_sc(0));
      if (done != flow_ids.size()) fail("sub-core 1 loads stalled behind the held banks of sub-core 0");
      foreach (held_ids[i]) begin
        if (!insts.exists(held_ids[i])) fail($sformatf("sub-core 0 load %0d retired while held", held_ids[i]));
      end
      if (held_in_sc(0) != NumBanks * LdWrSlots)
        fail($sformatf("sub-core 0 holds %0d writes, expected every place of every bank (%0d)",
                       held_in_sc(0), NumBanks * LdWrSlots));

      // Hold sub-core 1 too and give it loads, then open both sub-cores in one cycle
      bank_hold = '1;
      force_sc = 1;
      for (int i = 0; i < 16; i++) begin
        flow_ids.push_back(make_inst(part_t'(i % NumParts), 1'b0, PAT_COALESCED, 1'b0, 1'b0,
                                     TRAP_NONE));
      end
      force_sc = -1;
      repeat (200) step();
      both_before = both_wr_cycles;
      bank_hold = '0;
      repeat (20) step();
      $display("[mem]   both released: %0d cycles with a load write to each sub-core in the first 20",
               both_wr_cycles - both_before);
      if (both_wr_cycles == both_before)
        fail("no cycle with load writes to both sub-cores after both were released");
      drain(4000);
    end

    // Memory instruction rate from both sub-cores, one-line loads and stores
    $display("[mem] two sub-cores: memory instruction rate");
    begin
      real one_part;
      real all_parts;
      measure_rate(NumQueues'(1) | (NumQueues'(1) << NumParts), one_part);
      $display("[mem]   partition 0 from both sub-cores: %.3f instructions per cycle (%0d and %0d taken from sub-cores 0 and 1)",
               one_part, rate_issued[0], rate_issued[1]);
      if (one_part < 0.25)
        fail($sformatf("partition 0 from both sub-cores reached %.3f, at least 0.25 required", one_part));
      measure_rate('1, all_parts);
      $display("[mem]   four partitions from both sub-cores: %.3f instructions per cycle (%0d and %0d taken from sub-cores 0 and 1)",
               all_parts, rate_issued[0], rate_issued[1]);
      if (all_parts < 0.45)
        fail($sformatf("four partitions from both sub-cores reached %.3f, at least 0.45 required",
                       all_parts));
      // Equal ranks in both sub-cores tie at every take, and ties alternate
    end

    // Both queues of partition 2 full behind a context without tag quota, at equal ranks: once
    // the quota returns, every take is a tie between the sub-cores, so they alternate
    $display("[mem] two sub-cores: ties between the sub-cores alternate");
    begin
      int order[$];
      int alternations;
      set_memory(1, 4, 100);
      part_cfg[2].tag_quota = '0;
      force_reclaimed = 0;
      void'(line_inst_sc(0, 2'd2));
      repeat (30) step();
      for (int i = 0; i < MemCredits; i++) begin
        void'(line_inst_sc(0, 2'd2));
        void'(line_inst_sc(1, 2'd2));
      end
      repeat (30) step();
      if (mem_credit[0][2] != '0 || mem_credit[1][2] != '0)
        fail("the queues of partition 2 are not both full");
      force_reclaimed = -1;
      req_order.delete();
      record_order = 1'b1;
      part_cfg[2].tag_quota = 7'd16;
      drain(2000);
      record_order = 1'b0;
      alternations = 0;
      for (int i = 2; i < req_order.size(); i++) begin
        if (req_order[i] != req_order[i-1]) alternations++;
      end
      $display("[mem]   sub-cores of the %0d requests in order: %p", req_order.size(), req_order);
      if (req_order.size() != 2 * MemCredits + 1) fail("partition 2 sent the wrong number of lines");
      else if (alternations != 2 * MemCredits - 1)
        fail("the takes of two full queues did not alternate between the sub-cores");
    end

    // Partition 1 ranks above partition 2, and both flood three-line loads from both sub-cores,
    // so each context is still busy at its partition's next turn and the two partitions take
    // turns. Both queues of each partition must be served, within 2:1 of each other.
    $display("[mem] two sub-cores: two partitions taking turns with both queues of each full");
    begin
      int served_before[NumQueues];
      int own_before[NumParts];
      int part_before;
      set_memory(1, 4, 100);
      set_rank(0, 1, 2, 3);
      for (int q = 0; q < NumQueues; q++) served_before[q] = served[q];
      for (int p = 0; p < NumParts; p++) own_before[p] = own_ties[p];
      part_before = part_ties;
      for (int sc = 0; sc < SubCores; sc++) begin
        flood[qi(sc, 1)] = 1'b1;
        flood[qi(sc, 2)] = 1'b1;
      end
      repeat (3000) step();
      for (int p = 1; p <= 2; p++) begin
        int count0;
        int count1;
        count0 = served[qi(0, p)] - served_before[qi(0, p)];
        count1 = served[qi(1, p)] - served_before[qi(1, p)];
        $display("[mem]   partition %0d: %0d and %0d taken from sub-cores 0 and 1, %0d ties of its own queues",
                 p, count0, count1, own_ties[p] - own_before[p]);
        if (count0 == 0 || count1 == 0)
          fail($sformatf("a queue of partition %0d was never served", p));
        else if (count0 > 2 * count1 || count1 > 2 * count0)
          fail($sformatf("the queues of partition %0d were served %0d and %0d times, more than 2:1 apart",
                         p, count0, count1));
        if (own_ties[p] == own_before[p]) fail($sformatf("the queues of partition %0d never tied", p));
      end
      $display("[mem]   %0d ties between partitions", part_ties - part_before);
      stop_streams();
      drain(4000);
    end

    // Partition 2 ranks first in both sub-cores and the others in different orders, all traffic
    // in budget. Partition 2 must win every queue turn and stage A pick that it enters.
    $display("[mem] two sub-cores: a partition ranked first in both sub-cores");
    begin
      logic [NumQueues-1:0] three_line;
      logic [NumQueues-1:0] one_line;
      set_memory(1, 4, 100);
      set_rank_sc(0, 2, 0, 1, 3);
      set_rank_sc(1, 2, 1, 0, 3);
      force_reclaimed = 0;

      // Three-line loads of partition 2 from sub-core 1 alone against one-line loads and stores
      // of the others from both sub-cores, so that partition 2 meets another partition's offer
      three_line = '0;
      one_line = '0;
      three_line[qi(1, 2)] = 1'b1;
      for (int sc = 0; sc < SubCores; sc++) begin
        for (int p = 0; p < NumParts; p++) if (p != 2) one_line[qi(sc, p)] = 1'b1;
      end
      first_part_run("from sub-core 1 alone", three_line, one_line, 1'b1, 1'b0);

      // Three-line loads of partition 2 from both sub-cores against one-line traffic of the
      // others, so that the ties of its own queues come between ties of the others and must still
      // alternate
      three_line[qi(0, 2)] = 1'b1;
      one_line[qi(1, 2)] = 1'b0;
      first_part_run("from both sub-cores", three_line, one_line, 1'b1, 1'b1);

      // Three-line loads of every partition from both sub-cores, so that older contexts still
      // have lines when the context of partition 2 starts
      first_part_run("every partition three-line loads", '1, '0, 1'b0, 1'b0);
      force_reclaimed = -1;
      set_rank(0, 1, 2, 3);
    end
  endtask

  // Flood the queues and watch partition 2, which ranks first in both sub-cores
  task automatic first_part_run(string what, logic [NumQueues-1:0] three_line,
                                logic [NumQueues-1:0] one_line, logic need_queue_contest,
                                logic need_ties);
    int served_before[NumQueues];
    int own_before;
    int part_before;
    int count0;
    int count1;
    for (int q = 0; q < NumQueues; q++) served_before[q] = served[q];
    ctx_contests = 0;
    queue_contests = 0;
    repeats = 0;
    own_last_sc[2] = -1;
    flood = three_line;
    topup = one_line;
    repeat (20) step();
    own_before = own_ties[2];
    part_before = part_ties;
    watch_part = 2;
    repeat (3000) step();
    watch_part = -1;
    count0 = served[qi(0, 2)] - served_before[qi(0, 2)];
    count1 = served[qi(1, 2)] - served_before[qi(1, 2)];
    $display("[mem]   %s: partition 2 taken %0d and %0d times from sub-cores 0 and 1, %0d ties of its own queues",
             what, count0, count1, own_ties[2] - own_before);
    $display("[mem]   %0d queue turns and %0d stage A picks contested, %0d ties between other partitions, %0d repeated tie winners",
             queue_contests, ctx_contests, part_ties - part_before, repeats);
    for (int p = 0; p < NumParts; p++) begin
      if (p != 2)
        $display("[mem]   partition %0d taken %0d and %0d times", p,
                 served[qi(0, p)] - served_before[qi(0, p)], served[qi(1, p)] - served_before[qi(1, p)]);
    end
    if (ctx_contests == 0) fail("partition 2 never met another context in stage A");
    if (need_queue_contest && queue_contests == 0)
      fail("partition 2 never met another partition at a queue turn");
    if (need_ties) begin
      if (own_ties[2] == own_before) fail("the queues of partition 2 never tied");
      if (part_ties == part_before) fail("no tie between other partitions came between");
      if (count0 == 0 || count1 == 0 || count0 > 2 * count1 || count1 > 2 * count0)
        fail($sformatf("the queues of partition 2 were served %0d and %0d times", count0, count1));
    end
    stop_streams();
    drain(4000);
  endtask

  // Forget the issue counts of a drained pipe, so that credits can be compared exactly
  task automatic clear_counts();
    for (int q = 0; q < NumQueues; q++) begin
      if (issued_count[q] != handed_count[q]) fail("issue counts cleared with work in flight");
      issued_count[q] = 0;
      handed_count[q] = 0;
    end
  endtask

  function automatic int held_in_sc(int sc);
    int count;
    count = 0;
    for (int b = 0; b < NumBanks; b++) count += held[sc][b].size();
    return count;
  endfunction

  function automatic int held_in_bank(int bank);
    int count;
    count = 0;
    for (int sc = 0; sc < SubCores; sc++) count += held[sc][bank].size();
    return count;
  endfunction

  function automatic logic any_ld_wr();
    for (int sc = 0; sc < SubCores; sc++) if (ld_wr[sc].valid) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic any_retire();
    for (int sc = 0; sc < SubCores; sc++) if (retire[sc].valid) return 1'b1;
    return 1'b0;
  endfunction

  // Check the presented request does not change
  task automatic step_check_held(mem_req_t held_req);
    @(negedge clk);
    if (mem_req_valid && mem_req != held_req) fail("presented request changed");
    if (!mem_req_valid) fail("presented request withdrawn");
    @(posedge clk);
    #0.2;
  endtask

  // Stop a hung run
  initial begin
    #(800000 * Period);
    $fatal(1, "[mem] watchdog: test did not finish");
  end

endmodule
