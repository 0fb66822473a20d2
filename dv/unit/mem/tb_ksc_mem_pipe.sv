// Memory pipe unit test

`timescale 1ns / 1ps

module tb_ksc_mem_pipe;
  import ksc_isa_pkg::*;
  import ksc_pkg::*;

  localparam time Period = 2.5ns;
  localparam int unsigned RegionShift = 12;
  localparam int unsigned WordsPerRegion = 1024;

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
  rank_t rank;
  slot_info_t [NumSlots-1:0] slot_info;
  issue_t issue;
  logic [NumSlots-1:0] trk_avail;
  logic [NumSlots-1:0] store_pending;
  mem_in_t mem_in;
  logic [NumParts-1:0] ctx_ready;
  logic [NumParts-1:0][MemCreditW-1:0] mem_credit;
  ld_wr_t ld_wr;
  logic ld_wr_ready;
  sb_clr_t sb_clr;
  retire_t retire;
  logic [NumParts-1:0] part_flush;
  logic [NumParts-1:0] part_busy;
  logic [NumParts-1:0][TagCountW-1:0] tags_held;
  fault_evt_t unowned;

  ksc_mem_pipe u_dut (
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
      .ctx_ready_o    (ctx_ready),
      .mem_credit_o   (mem_credit),
      .ld_wr_o        (ld_wr),
      .ld_wr_ready_i  (ld_wr_ready),
      .sb_clr_o       (sb_clr),
      .retire_o       (retire),
      .part_flush_i   (part_flush),
      .part_busy_o    (part_busy),
      .tags_held_o    (tags_held),
      .unowned_o      (unowned)
  );

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  // One memory instruction as the testbench expects it
  typedef struct {
    int                 id;
    slot_t              slot;
    part_t              part;
    logic [SeqW-1:0]    seq;
    logic [PcW-1:0]     pc;
    logic               reclaimed;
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
    int                 ready_cycle;
  } minst_t;

  // One response waiting in the memory model
  typedef struct {
    int                   due;
    logic [MemTagW-1:0]   tag;
    logic [LineDataW-1:0] data;
    logic                 err;
    logic                 stale;
  } pend_rsp_t;

  int errors = 0;
  int cycle = 0;
  int next_id = 1;
  minst_t insts[int];
  int by_slot_seq[string];
  int by_dst[int];
  int issue_q[$];
  int handoff_q[NumParts][$];
  logic [SeqW-1:0] next_seq[NumSlots];
  int last_issue_slot = -1;
  int last_req_id[NumParts];
  logic [DataW-1:0] memory[logic [32:0]];
  pend_rsp_t rsp_q[$];
  int tag_owner[int];
  part_t tag_part[int];
  int outstanding[NumParts];
  int retired = 0;
  int killed_count = 0;
  int requests = 0;
  int responses = 0;
  int loads_written = 0;
  int unowned_seen = 0;
  int unowned_sent = 0;
  int min_latency = 1;
  int max_latency = 400;
  int req_ready_pct = 80;
  int ld_ready_pct = 80;
  int err_pct = 0;
  logic model_on = 1'b1;
  logic full_mask = 1'b0;
  logic hold_ld = 1'b0;
  logic rsp_consumed = 1'b0;
  int causes[trap_cause_e];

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

  function automatic string slot_seq(slot_t slot, logic [SeqW-1:0] seq);
    return $sformatf("%0d/%0d", slot, seq);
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
    PAT_SAME_WORD
  } pattern_e;

  function automatic int make_inst(part_t part, logic store, pattern_e pattern, logic misalign,
                                   logic empty_mask, trap_cause_e pre_trap);
    minst_t inst;
    logic [31:0] base;
    int dst_key;
    inst.id = next_id++;
    inst.slot = slot_t'({3'($urandom_range(0, 7)), part});
    inst.part = part;
    inst.pc = $urandom() & ~32'h7;
    inst.reclaimed = ($urandom_range(0, 5) == 0);
    inst.store = store;
    inst.shared = 1'($urandom());
    inst.rd = 6'($urandom());
    do begin
      inst.bank = 2'($urandom());
      inst.row  = 7'($urandom());
      dst_key   = {inst.bank, inst.row};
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
    inst.lines_expected = 0;
    begin
      bit lines[logic [24:0]];
      for (int l = 0; l < WarpSize; l++) begin
        if (inst.mask[l]) lines[25'(lane_addr(inst, l)>>7)] = 1'b1;
      end
      inst.lines_expected = lines.num();
    end
    insts[inst.id] = inst;
    issue_q.push_back(inst.id);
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

  // Drive the issue and operand ports for this cycle
  task automatic drive_inputs();
    issue  = '0;
    mem_in = '0;
    // Issue the oldest waiting instruction of a partition that has a credit
    begin
      minst_t inst;
      int pick;
      bit [NumParts-1:0] seen;
      pick = -1;
      seen = '0;
      foreach (issue_q[i]) begin
        inst = insts[issue_q[i]];
        if (!seen[inst.part] && trk_avail[inst.slot] && mem_credit[inst.part] != '0 &&
            int'(inst.slot) != last_issue_slot && !part_flush[inst.part]) begin
          pick = i;
          break;
        end
        seen[inst.part] = 1'b1;
      end
      if (pick >= 0) begin
        inst = insts[issue_q[pick]];
        issue_q.delete(pick);
        issue.valid = 1'b1;
        issue.slot = inst.slot;
        issue.part = inst.part;
        inst.seq = next_seq[inst.slot]++;
        issue.seq = inst.seq;
        issue.reclaimed = inst.reclaimed;
        issue.active = '1;
        issue.inst = '0;
        issue.inst.opcode = inst.store ? (inst.shared ? OP_STS : OP_STG) :
                                         (inst.shared ? OP_LDS : OP_LDG);
        issue.inst.pipe = PIPE_MEM;
        issue.inst.rd = inst.rd;
        issue.inst.wr_kind = inst.store ? WR_NONE : WR_REG;
        issue.inst.pc = inst.pc;
        inst.ready_cycle = cycle + 4 + $urandom_range(0, 3);
        insts[inst.id] = inst;
        by_slot_seq[slot_seq(inst.slot, inst.seq)] = inst.id;
        handoff_q[inst.part].push_back(inst.id);
        last_issue_slot = inst.slot;
      end else begin
        last_issue_slot = -1;
      end
    end
    begin
      int first;
      first = $urandom_range(0, NumParts - 1);
      for (int k = 0; k < NumParts; k++) begin
        int p;
        p = (first + k) % NumParts;
        if (handoff_q[p].size() != 0 && ctx_ready[p] && !part_flush[p] &&
            insts[handoff_q[p][0]].ready_cycle <= cycle) begin
          minst_t inst;
          inst = insts[handoff_q[p].pop_front()];
          mem_in.valid = 1'b1;
          mem_in.meta = '0;
          mem_in.meta.slot = inst.slot;
          mem_in.meta.part = inst.part;
          mem_in.meta.seq = inst.seq;
          mem_in.meta.pc = inst.pc;
          mem_in.meta.reclaimed = inst.reclaimed;
          mem_in.meta.wr_kind = inst.store ? WR_NONE : WR_REG;
          mem_in.meta.rd = inst.rd;
          mem_in.meta.dst_bank = inst.bank;
          mem_in.meta.dst_row = inst.row;
          mem_in.meta.trap = inst.pre_trap;
          mem_in.opcode = inst.store ? (inst.shared ? OP_STS : OP_STG) :
                                       (inst.shared ? OP_LDS : OP_LDG);
          mem_in.imm = inst.imm;
          mem_in.mask = inst.mask;
          mem_in.addr = inst.addr;
          mem_in.data = inst.data;
          break;
        end
      end
    end

    // Present the earliest due response, or hold the one presented
    if (model_on && !(mem_rsp_valid && !rsp_consumed)) begin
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
    ld_wr_ready   = !hold_ld && ($urandom_range(1, 100) <= ld_ready_pct);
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

    // Orphaned requests of a killed partition are only answered
    if (inst.flushed) begin
      rsp_q.push_back(rsp);
      return;
    end
    if (inst.misaligned || inst.pre_trap != TRAP_NONE) fail("request for a trapping instruction");
    if (inst.store != mem_req.write || inst.shared != mem_req.shared) fail("request kind wrong");
    if (id < last_req_id[inst.part])
      fail($sformatf("partition %0d requests out of issue order", inst.part));
    last_req_id[inst.part] = id;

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
    insts[id] = inst;
    rsp_q.push_back(rsp);
  endtask

  // Remove a consumed response
  task automatic consume_response();
    responses++;
    foreach (rsp_q[i]) begin
      if (rsp_q[i].tag == mem_rsp.tag && rsp_q[i].due <= cycle) begin
        if (!rsp_q[i].stale && tag_owner.exists(mem_rsp.tag)) begin
          outstanding[tag_part[mem_rsp.tag]]--;
          tag_owner.delete(mem_rsp.tag);
        end
        rsp_q.delete(i);
        break;
      end
    end
  endtask

  // Check a load write against the memory contents
  task automatic check_load_write();
    int id;
    minst_t inst;
    loads_written++;
    if (!by_dst.exists({ld_wr.bank, ld_wr.row})) begin
      fail("load write to a row no load targets");
      return;
    end
    id   = by_dst[{ld_wr.bank, ld_wr.row}];
    inst = insts[id];
    if (inst.flushed) fail($sformatf("load write for killed instruction %0d", id));
    if ((ld_wr.mask & ~inst.mask) != '0) fail("load write outside the execution mask");
    if ((ld_wr.mask & inst.written) != '0) fail("lane written twice");
    for (int l = 0; l < WarpSize; l++) begin
      if (ld_wr.mask[l] && ld_wr.data[l] != read_word(inst.shared, lane_addr(inst, l))) begin
        fail($sformatf(
             "instruction %0d lane %0d loaded %h, expected %h",
             id,
             l,
             ld_wr.data[l],
             read_word(
                 inst.shared, lane_addr(inst, l)
             )
             ));
      end
    end
    if (rank_key(
            rank, ld_wr.part, ld_wr.reclaimed
        ) < rank_key(
            rank, inst.part, inst.reclaimed
        )) begin
      fail("load write ranked below its own partition");
    end
    inst.written |= ld_wr.mask;
    insts[id] = inst;
  endtask

  // Check a retire against the instruction
  task automatic check_retire();
    int id;
    minst_t inst;
    trap_cause_e cause;
    logic [DataW-1:0] sig;
    string key;
    key = slot_seq(retire.slot, retire.seq);
    if (!by_slot_seq.exists(key)) begin
      fail($sformatf("unexpected or repeated retire %s", key));
      return;
    end
    id = by_slot_seq[key];
    by_slot_seq.delete(key);
    inst = insts[id];
    retired++;
    causes[retire.cause] = causes.exists(retire.cause) ? causes[retire.cause] + 1 : 1;
    if (retire.part != inst.part || retire.pc != inst.pc || retire.reclaimed != inst.reclaimed ||
        retire.launch_id != slot_info[inst.slot].launch_id) begin
      fail($sformatf("retire fields wrong for instruction %0d", id));
    end
    if (retire.cause == TRAP_KILLED) begin
      killed_count++;
      if (!inst.flushed) fail($sformatf("instruction %0d killed without a flush", id));
    end else begin
      if (inst.pre_trap != TRAP_NONE) cause = inst.pre_trap;
      else if (inst.misaligned) cause = TRAP_MISALIGNED;
      else if (inst.err) cause = TRAP_MEM_ERR;
      else cause = TRAP_NONE;
      if (retire.cause != cause) begin
        fail($sformatf(
             "instruction %0d retired with %s, expected %s", id, retire.cause.name(), cause.name()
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
      sig = '0;
      if (cause == TRAP_NONE && !inst.store) begin
        if (inst.written != inst.mask)
          fail($sformatf("instruction %0d retired before its data", id));
        for (int l = 0; l < WarpSize; l++) begin
          if (inst.mask[l]) sig ^= rotl(read_word(inst.shared, lane_addr(inst, l)), l);
        end
      end
      if (retire.sig != sig)
        fail($sformatf("instruction %0d signature %h, expected %h", id, retire.sig, sig));
    end
    if (!inst.store) begin
      if (!(sb_clr.valid && sb_clr.slot == inst.slot && sb_clr.kind == WR_REG && sb_clr.idx == inst.rd)) begin
        fail($sformatf("scoreboard release wrong for instruction %0d", id));
      end
      by_dst.delete({inst.bank, inst.row});
    end else if (sb_clr.valid) begin
      fail("scoreboard release for a store");
    end
    if (!inst.flushed) insts.delete(id);
  endtask

  // Check one cycle of outputs
  task automatic check_cycle();
    rsp_consumed = mem_rsp_valid && mem_rsp_ready;
    if (mem_req_valid && mem_req_ready) accept_request();
    if (mem_rsp_valid && mem_rsp_ready) consume_response();
    if (ld_wr.valid && ld_wr_ready) check_load_write();
    if (retire.valid) check_retire();
    else if (sb_clr.valid) fail("scoreboard release without retire");
    if (unowned.valid) begin
      unowned_seen++;
      if (!unowned.unowned) fail("unowned event without the unowned flag");
    end
    for (int p = 0; p < NumParts; p++) begin
      if (tags_held[p] > part_cfg[p].tag_quota)
        fail($sformatf("partition %0d holds %0d tags", p, tags_held[p]));
    end
  endtask

  // Run one clock
  task automatic step();
    drive_inputs();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #0.1;
    cycle++;
  endtask

  function automatic int in_flight();
    return issue_q.size() + by_slot_seq.size() + handoff_q[0].size() + handoff_q[1].size() +
           handoff_q[2].size() + handoff_q[3].size();
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((in_flight() != 0 || rsp_q.size() != 0) && cycle - start < limit) step();
    if (in_flight() != 0)
      fail($sformatf("%0d instructions not retired after %0d cycles", in_flight(), limit));
    repeat (4) step();
    if (part_busy != '0) fail($sformatf("part_busy %b after the drain", part_busy));
    for (int p = 0; p < NumParts; p++) begin
      if (tags_held[p] != '0)
        fail($sformatf("partition %0d still holds %0d tags", p, tags_held[p]));
    end
  endtask

  // Flush a partition until it holds nothing
  task automatic kill_partition(part_t part, int limit);
    int start;
    part_flush[part] = 1'b1;
    foreach (insts[id]) begin
      if (insts[id].part == part) insts[id].flushed = 1'b1;
    end
    handoff_q[part].delete();
    for (int i = issue_q.size() - 1; i >= 0; i--) begin
      if (insts[issue_q[i]].part == part) begin
        if (!insts[issue_q[i]].store)
          by_dst.delete({insts[issue_q[i]].bank, insts[issue_q[i]].row});
        insts.delete(issue_q[i]);
        issue_q.delete(i);
      end
    end
    start = cycle;
    step();
    while (part_busy[part] && cycle - start < limit) step();
    if (part_busy[part])
      fail($sformatf("partition %0d still busy %0d cycles into its kill", part, limit));
    foreach (by_slot_seq[key]) begin
      if (insts[by_slot_seq[key]].part == part) begin
        fail($sformatf("instruction %0d of the killed partition did not retire", by_slot_seq[key]));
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

  task automatic do_reset();
    rst_n  = 1'b0;
    issue  = '0;
    mem_in = '0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  initial begin
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    mem_idle = 1'b0;
    ld_wr_ready = 1'b0;
    part_flush = '0;
    part_cfg = '0;
    set_quota(16, 16, 16, 16);
    rank = '0;
    for (int p = 0; p < NumParts; p++) begin
      rank.pos[p] = 2'(p);
      last_req_id[p] = 0;
      outstanding[p] = 0;
    end
    rank.in_budget = '1;
    for (int s = 0; s < NumSlots; s++) begin
      slot_info[s] = '0;
      slot_info[s].launch_id = 16'($urandom());
      slot_info[s].part = part_t'(s);
      next_seq[s] = '0;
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
        if (ld_wr.valid || unowned.valid) fail("stale response was not dropped");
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
    // back. The first pass stalls the write port at random, the second never does and measures.
    $display("[mem] response rate");
    for (int pass = 0; pass < 2; pass++) begin
      int  start;
      int  taken_before;
      int  held_cycles;
      int  window;
      real rate;
      set_quota(16, 16, 16, 16);
      min_latency = 1;
      max_latency = 4;
      req_ready_pct = 100;
      ld_ready_pct = (pass == 0) ? 50 : 100;
      full_mask = 1'b1;
      for (int i = 0; i < 96; i++) begin
        void'(make_inst(part_t'(i % 4), 1'b0, PAT_SCATTERED, 1'b0, 1'b0, TRAP_NONE));
      end
      full_mask = 1'b0;
      repeat (200) step();
      window = 2048;
      start = cycle;
      taken_before = responses;
      held_cycles = 0;
      while (cycle - start < window) begin
        step();
        if (mem_rsp_valid && !rsp_consumed) held_cycles++;
      end
      rate = real'(responses - taken_before) / real'(window);
      $display(
          "[mem]   write port ready %0d%%: %0d responses in %0d cycles (%.3f per cycle), port held %0d cycles",
          ld_ready_pct, responses - taken_before, window, rate, held_cycles);
      if (pass == 1 && rate < 0.9) begin
        fail($sformatf("%.3f responses accepted per cycle, at least 0.9 required", rate));
      end
      if (pass == 1 && held_cycles != 0) begin
        fail($sformatf("port held %0d cycles with the write port always ready", held_cycles));
      end
      drain(20000);
    end
    ld_ready_pct  = 80;
    req_ready_pct = 80;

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

    // Random traffic, latency 1 to 400, errors, backpressure and small quotas
    $display("[mem] random traffic with long latency, errors and backpressure");
    min_latency = 1;
    max_latency = 400;
    err_pct = 4;
    req_ready_pct = 60;
    ld_ready_pct = 50;
    set_quota(2, 6, 24, 32);
    for (int i = 0; i < 300; i++) void'(random_inst(part_t'($urandom())));
    drain(100000);
    err_pct = 0;
    $display("[mem]   %0d requests, %0d responses, %0d load writes, %0d retired", requests,
             responses, loads_written, retired);

    // Responses with tags that are not outstanding
    $display("[mem] unknown tags");
    begin
      int sent;
      sent = 0;
      model_on = 1'b0;
      for (int t = 0; t < 8; t++) begin
        mem_rsp_valid = 1'b1;
        mem_rsp.tag   = 6'(t * 7);
        mem_rsp.err   = 1'b0;
        do step(); while (!rsp_consumed);
        sent++;
      end
      mem_rsp_valid = 1'b0;
      model_on = 1'b1;
      repeat (4) step();
      if (unowned_seen != sent)
        fail($sformatf("%0d unowned events for %0d unknown tags", unowned_seen, sent));
    end

    // A second response with the tag of the one just taken is unowned
    $display("[mem] duplicate response right behind the first");
    begin
      int id;
      int seen_before;
      pend_rsp_t first;
      min_latency = 1;
      max_latency = 1;
      req_ready_pct = 100;
      model_on = 1'b0;
      mem_rsp_valid = 1'b0;
      id = make_inst(2'd2, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE);
      while (rsp_q.size() == 0) step();
      first = rsp_q[0];
      seen_before = unowned_seen;
      mem_rsp_valid = 1'b1;
      mem_rsp.tag = first.tag;
      mem_rsp.data = first.data;
      mem_rsp.err = first.err;
      do step(); while (!rsp_consumed);
      step();
      if (!rsp_consumed) fail("duplicate response not taken in the next cycle");
      mem_rsp_valid = 1'b0;
      model_on = 1'b1;
      repeat (4) step();
      unowned_sent++;
      if (unowned_seen != seen_before + 1) begin
        fail($sformatf("%0d unowned events for one duplicate response", unowned_seen - seen_before
             ));
      end
      drain(2000);
      req_ready_pct = 80;
    end

    // A request presented across a kill is held, accepted and orphaned
    $display("[mem] kill with a request presented under backpressure");
    begin
      int presented_for;
      min_latency   = 30;
      max_latency   = 60;
      req_ready_pct = 0;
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
          mem_req_t held;
          held = mem_req;
          repeat (20) begin
            step_check_held(held);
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
    min_latency   = 1;
    max_latency   = 400;
    req_ready_pct = 70;
    for (int i = 0; i < 120; i++) void'(random_inst(part_t'($urandom())));
    repeat (300) step();
    kill_partition(2'd2, 3000);
    drain(100000);
    $display("[mem]   %0d killed instructions retired", killed_count);

    // Load data waiting for a bank takes the rank of partition 0 waiting behind it
    $display("[mem] rank lent to held load data");
    for (int variant = 0; variant < 2; variant++) begin
      int   lent;
      logic reclaimed;
      reclaimed = (variant == 1);
      min_latency = 1;
      max_latency = 5;
      req_ready_pct = 100;
      hold_ld = 1'b1;
      insts[make_inst(2'd3, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE)].reclaimed = reclaimed;
      while (!ld_wr.valid) step();
      min_latency = 400;
      max_latency = 400;
      insts[make_inst(2'd0, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE)].reclaimed = reclaimed;
      lent = -1;
      for (int i = 0; i < 60; i++) begin
        step();
        if (ld_wr.valid && ld_wr.part == 2'd0) lent = i;
        if (lent >= 0) break;
      end
      if (lent < 0) fail("held load data did not take the rank of partition 0");
      else if (ld_wr.reclaimed != reclaimed) fail("lent reclaimed bit wrong");
      hold_ld = 1'b0;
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
      issue_q.delete();
      for (int p = 0; p < NumParts; p++) begin
        handoff_q[p].delete();
        outstanding[p] = 0;
        last_req_id[p] = 0;
      end
      by_slot_seq.delete();
      by_dst.delete();
      insts.delete();
      tag_owner.delete();
      tag_part.delete();
      for (int s = 0; s < NumSlots; s++) next_seq[s] = '0;
      do_reset();
      void'(make_inst(2'd1, 1'b0, PAT_COALESCED, 1'b0, 1'b0, TRAP_NONE));
      while (rsp_q.size() != 0) begin
        step();
        if (mem_rsp_valid && !rsp_consumed) fail("stale response held after reset");
        if (ld_wr.valid || unowned.valid || retire.valid) fail("stale response reached the pipe");
      end
      mem_idle = 1'b1;
      drain(3000);
    end

    repeat (4) step();
    foreach (causes[c]) $display("[mem]   retired with %s: %0d", c.name(), causes[c]);
    if (errors == 0) begin
      $display("[mem] PASS: %0d retired (%0d killed), %0d requests, %0d load writes", retired,
               killed_count, requests, loads_written);
    end else begin
      $fatal(1, "[mem] FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Check the presented request does not change
  task automatic step_check_held(mem_req_t held);
    @(negedge clk);
    if (mem_req_valid && mem_req != held) fail("presented request changed");
    if (!mem_req_valid) fail("presented request withdrawn");
    @(posedge clk);
    #0.2;
  endtask

  // Stop a hung run
  initial begin
    #(400000 * Period);
    $fatal(1, "[mem] watchdog: test did not finish");
  end

endmodule
