// Operand collector testbench

`timescale 1ns / 1ps

module tb_ksc_collector;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned RandomIssues = 3000;
  localparam int unsigned WarpsPerPart = 4;
  localparam int unsigned WarpRegs = 16;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned FlushStart = 1500;
  localparam int unsigned FlushCycles = 80;
  localparam int unsigned FlushLimit = 1000;
  localparam int unsigned FlushPart = 3;
  localparam int unsigned MaxUnitsPerPart = 4;
  localparam int unsigned CtrlFlushEvery = 100;
  localparam int unsigned CtrlFlushDelay = 5;
  localparam int unsigned CtrlFlushLimit = 1000;
  localparam int unsigned DropDelayMax = 8;

  logic clk, rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  // DUT ports
  issue_t issue;
  block_table_t [NumSlots-1:0] block_table;
  slot_info_t [NumSlots-1:0] slot_info;
  part_cfg_t [NumParts-1:0] part_cfg;
  rank_t rank;
  mask_t [NumPreds-1:0] pred_rd_data;
  logic pred_rd_err;
  rf_rd_req_t [NumBanks-1:0] rf_rd_req;
  rf_rd_rsp_t [NumBanks-1:0] rf_rd_rsp;
  logic [NumBanks-1:0] rf_rd_blocked;
  logic [NumCu-1:0] cu_busy;
  part_t [NumCu-1:0] cu_part;
  logic [ReclaimUnits-1:0] cu_reclaim_busy;
  pipe_req_t int_req, fma_req;
  pipe_drop_t int_drop, fma_drop;
  pool_credit_t int_pool_credit, fma_pool_credit;
  mem_in_t mem_in;
  ctrl_in_t ctrl_in;
  logic [NumParts-1:0] part_flush;
  logic [NumParts-1:0] part_busy;
  fault_evt_t region_fault;

  ksc_collector u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .issue_i          (issue),
      .block_table_i    (block_table),
      .slot_info_i      (slot_info),
      .part_cfg_i       (part_cfg),
      .rank_i           (rank),
      .pred_rd_data_i   (pred_rd_data),
      .pred_rd_err_i    (pred_rd_err),
      .rf_rd_req_o      (rf_rd_req),
      .rf_rd_rsp_i      (rf_rd_rsp),
      .rf_rd_blocked_i  (rf_rd_blocked),
      .cu_busy_o        (cu_busy),
      .cu_part_o        (cu_part),
      .cu_reclaim_busy_o(cu_reclaim_busy),
      .int_req_o        (int_req),
      .fma_req_o        (fma_req),
      .int_drop_o       (int_drop),
      .fma_drop_o       (fma_drop),
      .int_pool_credit_i(int_pool_credit),
      .fma_pool_credit_i(fma_pool_credit),
      .mem_in_o         (mem_in),
      .ctrl_in_o        (ctrl_in),
      .part_flush_i     (part_flush),
      .part_busy_o      (part_busy),
      .region_fault_o   (region_fault)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Register file and predicate model
  // ------------------------------------------------------------------

  logic [DataW-1:0] regs[NumBanks][BankRows][WarpSize];
  bit poison[NumBanks][BankRows];
  mask_t preds[NumSlots][NumPreds];
  int unsigned block_percent = 25;
  bit block_hold[NumBanks];

  typedef struct {
    bit              valid;
    logic [RowW-1:0] row;
  } rd_stage_t;

  rd_stage_t rd1[NumBanks];
  rd_stage_t rd2[NumBanks];
  warp_data_t rd2_data[NumBanks];

  // Pending register writes of the writeback model
  typedef struct {
    int unsigned      due;
    int unsigned      slot;
    int unsigned      reg_idx;
    logic [BankW-1:0] bank;
    logic [RowW-1:0]  row;
    mask_t            mask;
    logic [DataW-1:0] base;
    int unsigned      pipe;
    bit               reclaimed;
  } write_t;

  write_t writes[$];
  bit hold_credits = 0;
  bit hold_kind[3] = '{0, 0, 0};
  int first_dispatch_part = 0;
  bit pending[NumSlots][MaxRegs];
  // Pool entries owed back to each pipe: ordinary, reclaim, drop
  localparam int unsigned KindOrdinary = 0;
  localparam int unsigned KindReclaim = 1;
  localparam int unsigned KindDrop = 2;
  int unsigned credits_due[2][3] = '{'{0, 0, 0}, '{0, 0, 0}};
  int unsigned drop_due[2][$];
  int last_drop_pulse[2] = '{-1, -1};

  // Serve reads two cycles after the request, then apply due writes
  // A read and a write of one row in one cycle return the old data.
  always @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (rst_n && rf_rd_req[b].valid && blocked_now[b]) begin
        $error("cycle %0d: read of blocked bank %0d", cycle, b);
        errors++;
      end
      rd2[b] <= rd1[b];
      if (rd1[b].valid) begin
        for (int l = 0; l < WarpSize; l++) begin
          rd2_data[b][l] <= regs[b][rd1[b].row][l];
        end
      end
      rd1[b] <= '{valid: rst_n && rf_rd_req[b].valid, row: rf_rd_req[b].row};
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_rd_rsp[b] = '0;
      rf_rd_rsp[b].valid = rd2[b].valid;
      rf_rd_rsp[b].data = rd2_data[b];
      rf_rd_rsp[b].err_double = rd2[b].valid && poison[b][rd2[b].row];
    end
  end

  // Return the predicates of the slot issued in the cycle before
  slot_t pred_slot_q = '0;

  always @(posedge clk) begin
    pred_slot_q <= issue.slot;
  end

  always_comb begin
    for (int p = 0; p < NumPreds; p++) begin
      pred_rd_data[p] = preds[pred_slot_q][p];
    end
  end

  // Block a bank at random, or hold it blocked for a directed case. The flag is given to the
  // collector one cycle ahead of the cycle it covers.
  logic [NumBanks-1:0] blocked_now = '1;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_rd_blocked[b] <= block_hold[b] || ($urandom_range(0, 99) < block_percent);
    end
    blocked_now <= rf_rd_blocked;
  end

  // Outputs as they left the last clock edge, compared once the inputs of the cycle are driven
  typedef struct packed {
    rf_rd_req_t [NumBanks-1:0] rf_rd_req;
    logic [NumCu-1:0]          cu_busy;
    part_t [NumCu-1:0]         cu_part;
    logic [ReclaimUnits-1:0]   cu_reclaim_busy;
    pipe_req_t                 int_req;
    pipe_req_t                 fma_req;
    pipe_drop_t                int_drop;
    pipe_drop_t                fma_drop;
    mem_in_t                   mem_in;
    ctrl_in_t                  ctrl_in;
    logic [NumParts-1:0]       part_busy;
    fault_evt_t                region_fault;
  } outputs_t;

  outputs_t edge_outputs;
  bit edge_valid = 0;

  function automatic outputs_t sample_outputs();
    outputs_t now;
    now.rf_rd_req = rf_rd_req;
    now.cu_busy = cu_busy;
    now.cu_part = cu_part;
    now.cu_reclaim_busy = cu_reclaim_busy;
    now.int_req = int_req;
    now.fma_req = fma_req;
    now.int_drop = int_drop;
    now.fma_drop = fma_drop;
    now.mem_in = mem_in;
    now.ctrl_in = ctrl_in;
    now.part_busy = part_busy;
    now.region_fault = region_fault;
    return now;
  endfunction

  always @(posedge clk) begin
    #0.5;
    edge_outputs = sample_outputs();
    edge_valid   = rst_n;
  end

  always @(negedge clk) begin
    if (edge_valid && sample_outputs() != edge_outputs) begin
      $error("cycle %0d: an output changed after the inputs of the cycle were driven", cycle);
      errors++;
    end
  end

  // ------------------------------------------------------------------
  // Expected instructions
  // ------------------------------------------------------------------

  typedef struct {
    pipe_e            pipe;
    meta_t            meta;
    opcode_e          opcode;
    logic [2:0]       func;
    logic [31:0]      imm;
    mask_t            exec;
    mask_t            active;
    mask_t            pa;
    mask_t            pb;
    bit [2:0]         check;
    warp_data_t       op[3];
    int unsigned      issued;
    int unsigned      order;
    bit               region_bad;
    bit [2:0]         need;
    logic [BankW-1:0] need_bank[3];
    logic [RowW-1:0]  need_row[3];
    int               fault_at;
    bit               fault_read;
  } expect_t;

  expect_t outstanding[int];
  int unsigned issued_count = 0;
  int unsigned retired_count = 0;
  int unsigned killed_count = 0;
  int unsigned fault_count = 0;
  int unsigned flushed_fault_count = 0;
  int flush_rise_cycle[NumParts];
  trap_cause_e leave_trap[int];
  string leave_route[int];
  int unsigned leave_cycle_of[int];
  int unsigned halves_seen[int];
  int unsigned last_mem_global[NumParts];
  int unsigned flush_seen_cycle[NumParts];
  logic [SeqW-1:0] next_seq[NumSlots];
  bit flushing[NumParts];

  // The collector takes the flush one cycle late, and the register file reports the predicate
  // parity check of an issue in the next cycle
  logic [NumParts-1:0] flush_seen = '0;
  logic [NumParts-1:0] flush_at_dispatch = '0;
  logic [NumParts-1:0] flush_before = '0;
  bit issue_pred_err = 1'b0;

  // The rank as the collector uses it in this cycle and in the cycle before
  rank_t rank_seen = '0;
  rank_t rank_at_dispatch = '0;

  // A half on int_req_o or fma_req_o was formed one cycle before it is seen, with the flush of then
  always @(posedge clk) begin
    flush_seen <= part_flush;
    flush_at_dispatch <= flush_seen;
    rank_seen <= rank;
    rank_at_dispatch <= rank_seen;
    flush_before <= flush_seen;
    pred_rd_err <= issue.valid && issue_pred_err;
  end

  function automatic int key_of(input slot_t slot, input logic [SeqW-1:0] seq);
    return int'(slot) * 65536 + int'(seq);
  endfunction

  function automatic logic [BankW-1:0] bank_of(input int unsigned slot, input int unsigned r);
    return BankW'((r % 4 + slot % 4) % 4);
  endfunction

  function automatic logic [RowW-1:0] row_of(input int unsigned slot, input int unsigned r);
    return RowW'(2 * int'(block_table[slot][r/8]) + (r / 4) % 2);
  endfunction

  function automatic bit in_region(input int unsigned part, input logic [RowW-1:0] row);
    return (int'(row) >= 2 * int'(part_cfg[part].reg_base)) &&
           (int'(row) < 2 * int'(part_cfg[part].reg_limit));
  endfunction

  // ------------------------------------------------------------------
  // Output checks
  // ------------------------------------------------------------------

  // Compare one handed-off instruction with its expectation
  task automatic check_out(input string route, input pipe_e pipe, input meta_t meta,
                           input opcode_e opcode, input mask_t mask, input warp_data_t a,
                           input warp_data_t b, input warp_data_t c, input mask_t pa,
                           input mask_t pb, input bit has_preds, input bit flush_at_send,
                           input bit dropped = 1'b0);
    int key;
    expect_t item;
    trap_cause_e want_trap;
    bit killed;
    bit flushed;
    bit fault_met;
    bit fault_early;
    key = key_of(meta.slot, meta.seq);
    if (!outstanding.exists(key)) begin
      $error("cycle %0d %s: slot %0d seq %0d not outstanding", cycle, route, meta.slot, meta.seq);
      errors++;
      return;
    end
    item = outstanding[key];
    outstanding.delete(key);
    retired_count++;
    leave_trap[key] = meta.trap;
    leave_route[key] = route;
    leave_cycle_of[key] = cycle;
    killed = (meta.trap == TRAP_KILLED);
    flushed = killed || flush_at_send;
    if (killed) begin
      killed_count++;
      if (!flush_seen[item.meta.part] && flush_seen_cycle[item.meta.part] < item.issued) begin
        $error("cycle %0d %s: slot %0d seq %0d killed without a flush", cycle, route, meta.slot,
               meta.seq);
        errors++;
      end
    end else if (flush_at_send && meta.trap != TRAP_FAULT) begin
      $error("cycle %0d %s: slot %0d seq %0d left during a flush with %s, expected KILLED or FAULT",
             cycle, route, meta.slot, meta.seq, meta.trap.name());
      errors++;
    end

    // Judge the cause of a flushed instruction by its fault. A granted read of a poisoned row marks
    // it whenever the read returns, and a region or parity fault met within two cycles of the
    // collector's flush may go either way.
    if (flushed) begin
      fault_met = item.meta.trap == TRAP_FAULT && item.fault_at >= 0;
      fault_early = fault_met && (item.fault_read ||
                                  item.fault_at + 2 < flush_rise_cycle[item.meta.part]);
      if (killed && fault_early) begin
        $error("cycle %0d %s: slot %0d seq %0d met its fault at cycle %0d, before the flush at %0d, and left KILLED",
               cycle, route, meta.slot, meta.seq, item.fault_at, flush_rise_cycle[item.meta.part]);
        errors++;
      end
      if (meta.trap == TRAP_FAULT && !fault_met) begin
        $error("cycle %0d %s: flushed slot %0d seq %0d left with FAULT, but met no fault", cycle,
               route, meta.slot, meta.seq);
        errors++;
      end
      if (meta.trap == TRAP_FAULT) flushed_fault_count++;
    end
    if (item.pipe != pipe) begin
      $error("cycle %0d: slot %0d seq %0d on %s, expected pipe %0d", cycle, meta.slot, meta.seq,
             route, item.pipe);
      errors++;
    end
    want_trap = killed ? TRAP_KILLED : (flushed && meta.trap == TRAP_FAULT) ? TRAP_FAULT :
                                       item.meta.trap;
    if (meta.slot !== item.meta.slot || meta.part !== item.meta.part ||
        meta.pc !== item.meta.pc || meta.reclaimed !== item.meta.reclaimed ||
        meta.win !== item.meta.win ||
        meta.wr_kind !== item.meta.wr_kind || meta.rd !== item.meta.rd ||
        meta.dst_bank !== item.meta.dst_bank || meta.dst_row !== item.meta.dst_row ||
        meta.trap !== want_trap || opcode !== item.opcode) begin
      $error("cycle %0d %s: slot %0d seq %0d meta %p, expected %p trap %0d", cycle, route,
             meta.slot, meta.seq, meta, item.meta, want_trap);
      errors++;
    end
    if (want_trap != TRAP_NONE) begin
      fault_count += (want_trap == TRAP_FAULT);
      if (mask !== '0) begin
        $error("cycle %0d %s: trapped slot %0d seq %0d with mask %h", cycle, route, meta.slot,
               meta.seq, mask);
        errors++;
      end
    end else begin
      if (mask !== item.exec) begin
        $error("cycle %0d %s: slot %0d seq %0d mask %h, expected %h", cycle, route, meta.slot,
               meta.seq, mask, item.exec);
        errors++;
      end
      for (int l = 0; l < WarpSize; l++) begin
        if ((item.check[0] && a[l] !== item.op[0][l]) || (item.check[1] && b[l] !== item.op[1][l]) ||
            (item.check[2] && c[l] !== item.op[2][l])) begin
          $error("cycle %0d %s: slot %0d seq %0d lane %0d operands %h %h %h, expected %h %h %h",
                 cycle, route, meta.slot, meta.seq, l, a[l], b[l], c[l], item.op[0][l],
                 item.op[1][l], item.op[2][l]);
          errors++;
          break;
        end
      end
      if (has_preds && (pa !== item.pa || pb !== item.pb)) begin
        $error("cycle %0d %s: slot %0d seq %0d predicates wrong", cycle, route, meta.slot,
               meta.seq);
        errors++;
      end
    end

    // Schedule the write of the destination, or release it now
    if (!dropped && want_trap == TRAP_NONE && item.meta.wr_kind == WR_REG && opcode != OP_STG) begin
      write_t w;
      w.due = cycle + ((pipe == PIPE_MEM) ? $urandom_range(2, 30) : $urandom_range(5, 9));
      w.slot = meta.slot;
      w.reg_idx = meta.rd;
      w.bank = meta.dst_bank;
      w.row = meta.dst_row;
      w.mask = mask;
      w.base = $urandom();
      w.pipe = int'(pipe);
      w.reclaimed = item.meta.reclaimed;
      writes.push_back(w);
    end else begin
      if (item.meta.wr_kind == WR_REG) begin
        pending[meta.slot][meta.rd] = 1'b0;
      end
      if (dropped) drop_due[pipe].push_back(cycle + $urandom_range(1, DropDelayMax));
      else if (pipe == PIPE_INT || pipe == PIPE_FMA) credits_due[pipe][item.meta.reclaimed]++;
    end
  endtask

  // Assemble both halves of a pipe request
  typedef struct {
    bit          open;
    pipe_req_t   first;
    int unsigned dispatches;
    bit          flush_at_send;
  } half_state_t;

  half_state_t halves  [2];
  int unsigned inflight[2][3] = '{'{0, 0, 0}, '{0, 0, 0}};

  // Tell whether a pipe's pool holds or owes any entry of any kind
  function automatic bit pool_open(input pipe_e pipe);
    return (credits_due[pipe][0] + credits_due[pipe][1] + credits_due[pipe][2] +
            inflight[pipe][0] + inflight[pipe][1] + inflight[pipe][2] +
            drop_due[pipe].size()) != 0;
  endfunction

  task automatic collect(input string route, input pipe_e pipe, input pipe_req_t req);
    if (!req.valid) begin
      if (halves[pipe].open) begin
        $error("cycle %0d %s: half 1 missing", cycle, route);
        errors++;
        halves[pipe].open = 0;
      end
    end else if (!halves[pipe].open) begin
      if (req.half != 1'b0) begin
        $error("cycle %0d %s: half 1 without half 0", cycle, route);
        errors++;
      end else begin
        check_start(pipe, req);
        halves_seen[key_of(req.meta.slot, req.meta.seq)] = cycle;
        inflight[pipe][req.meta.reclaimed]++;
        if (inflight[pipe][req.meta.reclaimed] >
            (req.meta.reclaimed ? ReclaimPoolEntries : PoolEntries)) begin
          $error("cycle %0d %s: dispatch without pool credit of its kind (reclaimed %0b)", cycle,
                 route, req.meta.reclaimed);
          errors++;
        end
        halves[pipe].first = req;
        halves[pipe].flush_at_send = flush_at_dispatch[req.meta.part];
        halves[pipe].open = 1;
      end
    end else begin
      finish_pair(route, pipe, req);
    end
  endtask

  // Join half 1 to the stored half 0 and check the instruction
  task automatic finish_pair(input string route, input pipe_e pipe, input pipe_req_t req);
    warp_data_t a, b, c;
    mask_t mask, pa, pb;
    halves[pipe].open = 0;
    if (req.half != 1'b1 || req.meta !== halves[pipe].first.meta || req.opcode !== halves[pipe].first.opcode) begin
      $error("cycle %0d %s: halves differ", cycle, route);
      errors++;
    end
    for (int l = 0; l < HalfLanes; l++) begin
      a[l] = halves[pipe].first.a[l];
      a[l+HalfLanes] = req.a[l];
      b[l] = halves[pipe].first.b[l];
      b[l+HalfLanes] = req.b[l];
      c[l] = halves[pipe].first.c[l];
      c[l+HalfLanes] = req.c[l];
      mask[l] = halves[pipe].first.mask[l];
      mask[l+HalfLanes] = req.mask[l];
      pa[l] = halves[pipe].first.pa[l];
      pa[l+HalfLanes] = req.pa[l];
      pb[l] = halves[pipe].first.pb[l];
      pb[l+HalfLanes] = req.pb[l];
    end
    halves[pipe].dispatches++;
    check_out(route, pipe, req.meta, req.opcode, mask, a, b, c, pa, pb, 1'b1,
              halves[pipe].flush_at_send);
  endtask


  // ------------------------------------------------------------------
  // Units and staging places as seen from the ports
  // ------------------------------------------------------------------

  // An issue takes the lowest free ordinary unit or the reclaim unit, and a unit hands off in the
  // cycle before its busy bit falls. INT and FMA hand-offs are pushed into a place in that cycle.
  typedef struct {
    int          key;
    part_t       part;
    int unsigned push;
    int          started;
  } place_t;

  int unit_key[NumCu];
  pipe_e unit_pipe[NumCu];
  part_t unit_part[NumCu];
  int reclaim_unit_key = -1;
  pipe_e reclaim_unit_pipe;
  logic [NumCu-1:0] busy_before = '0;
  bit reclaim_busy_before = 0;
  int alloc_unit = -1;
  part_t alloc_part;
  int unsigned alloc_cycle = 0;
  int reclaim_fall_key = -1;
  pipe_e reclaim_fall_pipe;
  int unsigned reclaim_fall_cycle = 0;

  place_t ordinary_q[2][$];
  int reclaim_place_key[2] = '{-1, -1};
  int unsigned reclaim_place_push[2];

  // Cover counts of the reclaim place and the drop ports
  int unsigned starts_out_of_budget = 0;
  int unsigned starts_in_budget = 0;
  int unsigned starts_past_lower = 0;
  int unsigned drops_from_place[2] = '{0, 0};
  int unsigned drops_from_unit[2] = '{0, 0};
  int unsigned drops_faulted = 0;
  int unsigned drops_beside_half0 = 0;
  int unsigned drop_waits = 0;

  task automatic note_alloc(input int key, input pipe_e pipe, input part_t part, input bit reclaimed);
    int unit;
    if (reclaimed) begin
      if (cu_reclaim_busy != '0) begin
        $error("cycle %0d: reclaimed issue while the reclaim unit is busy", cycle);
        errors++;
      end
      reclaim_unit_key  = key;
      reclaim_unit_pipe = pipe;
      return;
    end
    unit = -1;
    for (int u = NumCu - 1; u >= 0; u--) if (!cu_busy[u]) unit = u;
    if (unit < 0) return;
    unit_key[unit] = key;
    unit_pipe[unit] = pipe;
    unit_part[unit] = part;
    alloc_unit = unit;
    alloc_part = part;
    alloc_cycle = cycle + 1;
  endtask

  // Note the hand-offs as the units' busy bits fall, ahead of any issue driven in the cycle
  always @(posedge clk) begin
    #0.5;
    for (int u = 0; u < NumCu; u++) begin
      if (busy_before[u] && !cu_busy[u] && unit_key[u] >= 0) begin
        if (unit_pipe[u] == PIPE_INT || unit_pipe[u] == PIPE_FMA) begin
          ordinary_q[unit_pipe[u]].push_back('{unit_key[u], unit_part[u], cycle - 1, -1});
        end
        unit_key[u] = -1;
      end
    end
    if (reclaim_busy_before && cu_reclaim_busy == '0 && reclaim_unit_key >= 0) begin
      reclaim_fall_key = reclaim_unit_key;
      reclaim_fall_pipe = reclaim_unit_pipe;
      reclaim_fall_cycle = cycle;
      reclaim_unit_key = -1;
    end
    busy_before = cu_busy;
    reclaim_busy_before = (cu_reclaim_busy != '0);
  end

  // Check the allocation and the place count before the halves and drops of the cycle are taken
  task automatic track_units();
    if (alloc_unit >= 0 && cycle == alloc_cycle) begin
      if (!cu_busy[alloc_unit] || cu_part[alloc_unit] != alloc_part) begin
        $error("cycle %0d: issue did not take unit %0d, the lowest free one (busy %b)", cycle,
               alloc_unit, cu_busy);
        errors++;
      end
      alloc_unit = -1;
    end

    // Free the places whose half 1 left in the cycle before, then count what is held
    for (int p = 0; p < 2; p++) begin
      for (int i = ordinary_q[p].size() - 1; i >= 0; i--) begin
        if (ordinary_q[p][i].started >= 0 && ordinary_q[p][i].started < int'(cycle)) begin
          ordinary_q[p].delete(i);
        end
      end
      if (ordinary_q[p].size() > 2) begin
        $error("cycle %0d: %0d in-budget instructions handed off to staging queue %0d, two places",
               cycle, ordinary_q[p].size(), p);
        errors++;
      end
    end
  endtask

  // Place a reclaimed hand-off of this cycle that did not go to the drop port directly
  task automatic place_reclaimed();
    if (reclaim_fall_key < 0 || reclaim_fall_cycle != cycle) return;
    if (reclaim_fall_pipe == PIPE_INT || reclaim_fall_pipe == PIPE_FMA) begin
      if (reclaim_place_key[reclaim_fall_pipe] >= 0) begin
        $error("cycle %0d: reclaimed slot %0d seq %0d handed off to a full reclaim place", cycle,
               reclaim_fall_key / 65536, reclaim_fall_key % 65536);
        errors++;
      end
      reclaim_place_key[reclaim_fall_pipe]  = reclaim_fall_key;
      reclaim_place_push[reclaim_fall_pipe] = cycle - 1;
    end
    reclaim_fall_key = -1;
  endtask

  // Judge a half 0 in the cycle it was chosen, one cycle before it is seen
  task automatic check_start(input pipe_e pipe, input pipe_req_t req);
    int key;
    int unsigned chosen;
    key = key_of(req.meta.slot, req.meta.seq);
    chosen = cycle - 1;
    if (!req.meta.reclaimed) begin
      foreach (ordinary_q[pipe][i]) begin
        if (ordinary_q[pipe][i].key == key) ordinary_q[pipe][i].started = cycle;
      end
      return;
    end
    if (reclaim_place_key[pipe] != key) begin
      $error("cycle %0d: reclaimed slot %0d seq %0d sent half 0 without being in the reclaim place",
             cycle, req.meta.slot, req.meta.seq);
      errors++;
    end
    reclaim_place_key[pipe] = -1;

    // A flushed partition's entry leaves by the drop port only
    if (flush_at_dispatch[req.meta.part]) begin
      $error("cycle %0d: reclaim place of pipe %0d sent half 0 of slot %0d seq %0d of flushed partition %0d down the pipe",
             cycle, pipe, req.meta.slot, req.meta.seq, req.meta.part);
      errors++;
    end else if (rank_at_dispatch.in_budget[req.meta.part]) begin
      bit past_lower;
      past_lower = 0;
      starts_in_budget++;
      foreach (ordinary_q[pipe][i]) begin
        if (ordinary_q[pipe][i].push < chosen && ordinary_q[pipe][i].started < 0) begin
          if (rank_at_dispatch.pos[ordinary_q[pipe][i].part] <= rank_at_dispatch.pos[req.meta.part]) begin
            $error("cycle %0d: in-budget-again reclaim entry of partition %0d (position %0d) started on pipe %0d ahead of slot %0d seq %0d of partition %0d (position %0d)",
                   cycle, req.meta.part, rank_at_dispatch.pos[req.meta.part], pipe,
                   ordinary_q[pipe][i].key / 65536, ordinary_q[pipe][i].key % 65536,
                   ordinary_q[pipe][i].part, rank_at_dispatch.pos[ordinary_q[pipe][i].part]);
            errors++;
          end else begin
            past_lower = 1;
          end
        end
      end
      if (past_lower) starts_past_lower++;
    end else begin
      starts_out_of_budget++;
      foreach (ordinary_q[pipe][i]) begin
        if (ordinary_q[pipe][i].push < chosen && ordinary_q[pipe][i].started < 0) begin
          $error("cycle %0d: out-of-budget reclaim entry slot %0d seq %0d started on pipe %0d with slot %0d seq %0d in an ordinary place",
                 cycle, req.meta.slot, req.meta.seq, pipe, ordinary_q[pipe][i].key / 65536,
                 ordinary_q[pipe][i].key % 65536);
          errors++;
        end else if (ordinary_q[pipe][i].push == chosen) begin
          $error("cycle %0d: out-of-budget reclaim entry slot %0d seq %0d started on pipe %0d in the cycle slot %0d seq %0d was pushed",
                 cycle, req.meta.slot, req.meta.seq, pipe, ordinary_q[pipe][i].key / 65536,
                 ordinary_q[pipe][i].key % 65536);
          errors++;
        end
      end
    end
  endtask

  // Take a killed reclaimed instruction from a drop port into the drop entry of its pool
  task automatic take_drop(input string route, input pipe_e pipe, input pipe_drop_t drop,
                           input pipe_req_t req);
    int key;
    opcode_e opcode;
    key = key_of(drop.meta.slot, drop.meta.seq);
    if (!drop.meta.reclaimed) begin
      $error("cycle %0d %s: in-budget slot %0d seq %0d dropped", cycle, route, drop.meta.slot,
             drop.meta.seq);
      errors++;
    end
    if (drop.meta.trap != TRAP_KILLED && drop.meta.trap != TRAP_FAULT) begin
      $error("cycle %0d %s: slot %0d seq %0d dropped with %s", cycle, route, drop.meta.slot,
             drop.meta.seq, drop.meta.trap.name());
      errors++;
    end
    if (!flush_at_dispatch[drop.meta.part]) begin
      $error("cycle %0d %s: slot %0d seq %0d dropped although partition %0d was not flushed in the cycle before",
             cycle, route, drop.meta.slot, drop.meta.seq, drop.meta.part);
      errors++;
    end
    check_held_busy(route, drop.meta);
    inflight[pipe][KindDrop]++;
    if (inflight[pipe][KindDrop] > DropPoolEntries) begin
      $error("cycle %0d %s: drop without a drop credit", cycle, route);
      errors++;
    end
    if (drop.meta.trap == TRAP_FAULT) drops_faulted++;
    if (req.valid && !req.half) drops_beside_half0++;
    if (reclaim_fall_key == key && reclaim_fall_cycle == cycle) begin
      drops_from_unit[pipe]++;
      reclaim_fall_key = -1;
    end else if (reclaim_place_key[pipe] == key) begin
      drops_from_place[pipe]++;
      reclaim_place_key[pipe] = -1;
    end else begin
      $error("cycle %0d %s: slot %0d seq %0d dropped from neither the reclaim place nor the reclaim unit",
             cycle, route, drop.meta.slot, drop.meta.seq);
      errors++;
    end
    opcode = outstanding.exists(key) ? outstanding[key].opcode : OP_NOP;
    check_out(route, pipe, drop.meta, opcode, '0, '0, '0, '0, '0, '0, 1'b0, 1'b1, 1'b1);
  endtask

  // Remember the order of memory hand-offs of each partition
  task automatic check_mem_order(input meta_t meta);
    int key;
    key = key_of(meta.slot, meta.seq);
    if (outstanding.exists(key)) begin
      if (outstanding[key].order < last_mem_global[meta.part]) begin
        $error("cycle %0d: memory instruction of partition %0d out of issue order", cycle,
               meta.part);
        errors++;
      end
      last_mem_global[meta.part] = outstanding[key].order;
    end
  endtask

  // Check a bank read belongs to the oldest instruction of its warp that still reads
  // Every warp owns its rows, so the row names the warp.
  task automatic check_read(input int unsigned bank, input logic [RowW-1:0] row, input part_t part);
    int oldest;
    int unsigned oldest_seq;
    bit found;
    oldest = -1;
    oldest_seq = 0;
    foreach (outstanding[key]) begin
      if (outstanding[key].need != '0 && outstanding[key].meta.part == part) begin
        for (int k = 0; k < 3; k++) begin
          if (outstanding[key].need[k] && outstanding[key].need_bank[k] == BankW'(bank) &&
              outstanding[key].need_row[k] == row &&
              (oldest < 0 || (key / 65536 == oldest / 65536 && key % 65536 < oldest_seq))) begin
            oldest = key;
            oldest_seq = key % 65536;
          end
        end
      end
    end
    if (oldest < 0) begin
      $error("cycle %0d: read of bank %0d row %0d that no instruction of partition %0d needs",
             cycle, bank, row, part);
      errors++;
      return;
    end
    foreach (outstanding[key]) begin
      if (key / 65536 == oldest / 65536 && key % 65536 < oldest_seq &&
          outstanding[key].need != '0) begin
        $error("cycle %0d: slot %0d seq %0d reads ahead of seq %0d of its warp", cycle,
               oldest / 65536, oldest_seq, key % 65536);
        errors++;
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (outstanding[oldest].need_bank[k] == BankW'(bank) &&
          outstanding[oldest].need_row[k] == row) begin
        outstanding[oldest].need[k] = 0;
      end
    end

    // Note when the double-bit error of a poisoned row comes back
    if (poison[bank][row] && outstanding[oldest].fault_at < 0) begin
      outstanding[oldest].fault_at = cycle + 2;
      outstanding[oldest].fault_read = 1;
    end
  endtask

  // Check a control hand-off against the flush of its partition
  // The control register holds an instruction only in the cycle it drives ctrl_in_o, so a flush set
  // in that cycle and not in the one before began while the register held it.
  int unsigned ctrl_flush_first = 0;
  int ctrl_leave_cycle[int];
  bit ctrl_leave_killed[int];

  task automatic check_ctrl_flush();
    int key;
    bit killed;
    key = key_of(ctrl_in.meta.slot, ctrl_in.meta.seq);
    killed = (ctrl_in.meta.trap == TRAP_KILLED);
    ctrl_leave_cycle[key] = cycle;
    ctrl_leave_killed[key] = killed;
    check_held_busy("ctrl", ctrl_in.meta);
    if (flush_seen[ctrl_in.meta.part] && !flush_before[ctrl_in.meta.part]) begin
      ctrl_flush_first++;
      if (ctrl_in.meta.trap == TRAP_FAULT && outstanding.exists(key) &&
          outstanding[key].fault_at >= 0) begin
        killed = 1;
      end
      if (!killed || ctrl_in.exec !== '0) begin
        $error(
            "cycle %0d ctrl: slot %0d seq %0d left in the flush's first cycle with trap %0d mask %h",
            cycle, ctrl_in.meta.slot, ctrl_in.meta.seq, ctrl_in.meta.trap, ctrl_in.exec);
        errors++;
      end
    end
  endtask

  // Check the partition of an instruction on its way out is busy
  task automatic check_held_busy(input string route, input meta_t meta);
    if (!part_busy[meta.part]) begin
      $error("cycle %0d %s: slot %0d seq %0d leaves while part_busy_o[%0d] is low", cycle, route,
             meta.slot, meta.seq, meta.part);
      errors++;
    end
  endtask

  // Sample outputs and run the writeback model
  int unsigned region_expect[$];
  int last_mem_cycle = -2;
  int last_mem_part = -1;
  int unsigned mem_sent = 0;
  int unsigned mem_back_to_back = 0;
  int unsigned mem_same_part_back_to_back = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumParts; p++) begin
        if (flush_seen[p]) flush_seen_cycle[p] = cycle;
        if (flush_seen[p] && !flush_before[p]) flush_rise_cycle[p] = cycle;
      end
      for (int p = 0; p < NumParts; p++) begin
        if (flush_seen[p]) begin
          foreach (outstanding[key]) begin
            if (outstanding[key].meta.part == part_t'(p)) outstanding[key].need = '0;
          end
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (rf_rd_req[b].valid) check_read(b, rf_rd_req[b].row, rf_rd_req[b].part);
      end
      track_units();
      collect("int", PIPE_INT, int_req);
      collect("fma", PIPE_FMA, fma_req);
      if (int_drop.valid) take_drop("int drop", PIPE_INT, int_drop, int_req);
      if (fma_drop.valid) take_drop("fma drop", PIPE_FMA, fma_drop, fma_req);
      place_reclaimed();
      if (mem_in.valid) begin
        if (last_mem_cycle == cycle - 1) begin
          mem_back_to_back++;
          if (last_mem_part == int'(mem_in.meta.part)) mem_same_part_back_to_back++;
        end
        last_mem_cycle = cycle;
        last_mem_part  = int'(mem_in.meta.part);
        mem_sent++;
        check_mem_order(mem_in.meta);
        check_held_busy("mem", mem_in.meta);
        check_out("mem", PIPE_MEM, mem_in.meta, mem_in.opcode, mem_in.mask, mem_in.addr,
                  mem_in.data, '0, '0, '0, 1'b0, flush_seen[mem_in.meta.part]);
      end
      if (ctrl_in.valid) begin
        check_ctrl_flush();
        check_out("ctrl", PIPE_CTRL, ctrl_in.meta, ctrl_in.opcode, ctrl_in.exec, '0, '0, '0, '0, '0,
                  1'b0, flush_seen[ctrl_in.meta.part]);
      end
      if (region_fault.valid) begin
        if (region_expect.size() == 0 || region_expect[0] != cycle - 1) begin
          $error("cycle %0d: unexpected region fault", cycle);
          errors++;
        end else begin
          void'(region_expect.pop_front());
        end
      end else if (region_expect.size() != 0 && region_expect[0] < cycle - 1) begin
        $error("cycle %0d: region fault missing", cycle);
        errors++;
        void'(region_expect.pop_front());
      end
    end
  end

  // Apply due writes and return pool credits, each kind on its own bit
  always @(posedge clk) begin
    int_pool_credit <= '0;
    fma_pool_credit <= '0;
    if (rst_n) begin
      for (int i = writes.size() - 1; i >= 0; i--) begin
        if (writes[i].due <= cycle) begin
          for (int l = 0; l < WarpSize; l++) begin
            if (writes[i].mask[l]) begin
              regs[writes[i].bank][writes[i].row][l] <= writes[i].base ^ l;
            end
          end
          pending[writes[i].slot][writes[i].reg_idx] = 1'b0;
          if (writes[i].pipe == int'(PIPE_INT) || writes[i].pipe == int'(PIPE_FMA)) begin
            credits_due[writes[i].pipe][writes[i].reclaimed]++;
          end
          writes.delete(i);
        end
      end
      for (int pipe = 0; pipe < 2; pipe++) begin
        for (int i = drop_due[pipe].size() - 1; i >= 0; i--) begin
          if (drop_due[pipe][i] <= cycle) begin
            credits_due[pipe][KindDrop]++;
            drop_due[pipe].delete(i);
          end
        end
      end
      for (int kind = 0; kind < 3; kind++) begin
        if (credits_due[PIPE_INT][kind] != 0 && !hold_credits && !hold_kind[kind] &&
            $urandom_range(0, 3) != 0) begin
          case (kind)
            KindOrdinary: int_pool_credit.ordinary <= 1'b1;
            KindReclaim: int_pool_credit.reclaim <= 1'b1;
            default: begin
              int_pool_credit.drop <= 1'b1;
              last_drop_pulse[PIPE_INT] = cycle + 1;
            end
          endcase
          credits_due[PIPE_INT][kind]--;
          inflight[PIPE_INT][kind]--;
        end
        if (credits_due[PIPE_FMA][kind] != 0 && !hold_credits && !hold_kind[kind] &&
            $urandom_range(0, 3) != 0) begin
          case (kind)
            KindOrdinary: fma_pool_credit.ordinary <= 1'b1;
            KindReclaim: fma_pool_credit.reclaim <= 1'b1;
            default: begin
              fma_pool_credit.drop <= 1'b1;
              last_drop_pulse[PIPE_FMA] = cycle + 1;
            end
          endcase
          credits_due[PIPE_FMA][kind]--;
          inflight[PIPE_FMA][kind]--;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ------------------------------------------------------------------
  // Issue
  // ------------------------------------------------------------------

  // Build one instruction of the chosen kind for a warp
  typedef enum int {
    K_IADD,
    K_IADDI,
    K_IMAD,
    K_MOVI,
    K_S2R,
    K_SEL,
    K_ISETP,
    K_PSETP,
    K_FFMA,
    K_FADD,
    K_LDG,
    K_STG,
    K_BRA,
    K_ILLEGAL,
    K_NOP
  } kind_e;

  function automatic dec_t make_inst(input kind_e kind, input int unsigned rd,
                                     input int unsigned ra, input int unsigned rb,
                                     input int unsigned rc);
    dec_t d;
    d = '0;
    d.pipe = PIPE_INT;
    d.rd = RegIdxW'(rd);
    d.ra = RegIdxW'(ra);
    d.rb = RegIdxW'(rb);
    d.rc = RegIdxW'(rc);
    d.imm = $urandom();
    d.func = 3'($urandom_range(0, 5));
    d.guard_en = ($urandom_range(0, 3) == 0);
    d.guard_neg = 1'($urandom());
    d.guard_pred = 2'($urandom());
    d.pa = 2'($urandom());
    d.pb = 2'($urandom());
    d.wr_kind = WR_REG;
    d.trap = TRAP_NONE;
    case (kind)
      K_IADD: begin
        d.opcode  = OP_IADD;
        d.reads_a = 1;
        d.reads_b = 1;
      end
      K_IADDI: begin
        d.opcode  = OP_IADD;
        d.reads_a = 1;
        d.b_imm   = 1;
      end
      K_IMAD: begin
        d.opcode  = OP_IMAD;
        d.reads_a = 1;
        d.reads_b = 1;
        d.reads_c = 1;
      end
      K_MOVI: begin
        d.opcode = OP_MOV;
        d.b_imm  = 1;
      end
      K_S2R: d.opcode = OP_S2R;
      K_SEL: begin
        d.opcode = OP_SEL;
        d.reads_a = 1;
        d.reads_b = 1;
        d.reads_pa = 1;
        d.pa = d.func[1:0];
      end
      K_ISETP: begin
        d.opcode  = OP_ISETP;
        d.reads_a = 1;
        d.b_imm   = 1;
        d.wr_kind = WR_PRED;
      end
      K_PSETP: begin
        d.opcode   = OP_PSETP;
        d.reads_pa = 1;
        d.reads_pb = 1;
        d.wr_kind  = WR_PRED;
      end
      K_FFMA: begin
        d.opcode = OP_FFMA;
        d.pipe = PIPE_FMA;
        d.reads_a = 1;
        d.reads_b = 1;
        d.reads_c = 1;
      end
      K_FADD: begin
        d.opcode = OP_FADD;
        d.pipe = PIPE_FMA;
        d.reads_a = 1;
        d.reads_b = 1;
      end
      K_LDG: begin
        d.opcode = OP_LDG;
        d.pipe = PIPE_MEM;
        d.reads_a = 1;
      end
      K_STG: begin
        d.opcode = OP_STG;
        d.pipe = PIPE_MEM;
        d.reads_a = 1;
        d.reads_b = 1;
        d.wr_kind = WR_NONE;
      end
      K_BRA: begin
        d.opcode = OP_BRA;
        d.pipe = PIPE_CTRL;
        d.wr_kind = WR_NONE;
      end
      K_ILLEGAL: begin
        d.opcode = opcode_e'(6'h3F);
        d.pipe = PIPE_CTRL;
        d.wr_kind = WR_NONE;
        d.trap = TRAP_ILLEGAL;
      end
      default: begin
        d.opcode  = OP_NOP;
        d.wr_kind = WR_NONE;
      end
    endcase
    return d;
  endfunction

  // Check the warp's registers that an instruction touches are free
  function automatic bit hazard_free(input int unsigned slot, input dec_t d);
    if (d.reads_a && pending[slot][d.ra]) return 0;
    if (d.reads_b && pending[slot][d.rb]) return 0;
    if (d.reads_c && pending[slot][d.rc]) return 0;
    if (d.wr_kind == WR_REG && pending[slot][d.rd]) return 0;
    return 1;
  endfunction

  // Drive one issue for the next cycle and record what must come out
  task automatic do_issue(input int unsigned slot, input dec_t d, input bit reclaimed,
                          input bit pred_err);
    expect_t item;
    int unsigned part;
    int unsigned reg_of[3];
    bit reads[3];
    mask_t guard;
    logic [DataW-1:0] special;
    part = slot % NumParts;
    d.pc = 32'(slot * 4096 + int'(next_seq[slot]) * 8);
    issue = '0;
    issue.valid = 1'b1;
    issue.slot = slot_t'(slot);
    issue.part = part_t'(part);
    issue.seq = next_seq[slot];
    issue.reclaimed = reclaimed;
    issue.win = win_t'($urandom());
    issue.active = ($urandom_range(0, 2) == 0) ? mask_t'($urandom()) : '1;
    issue.inst = d;
    issue_pred_err = pred_err;

    item.pipe = d.pipe;
    item.opcode = d.opcode;
    item.func = d.func;
    item.imm = d.imm;
    item.meta = '0;
    item.meta.slot = slot_t'(slot);
    item.meta.part = part_t'(part);
    item.meta.seq = next_seq[slot];
    item.meta.pc = d.pc;
    item.meta.reclaimed = reclaimed;
    item.meta.win = issue.win;
    item.meta.wr_kind = d.wr_kind;
    item.meta.rd = d.rd;
    item.meta.dst_bank = bank_of(slot, d.rd);
    item.meta.dst_row = row_of(slot, d.rd);
    guard = d.guard_en ? (preds[slot][d.guard_pred] ^ {WarpSize{d.guard_neg}}) : '1;
    item.exec = issue.active & guard;
    item.active = issue.active;
    item.pa = preds[slot][d.pa];
    item.pb = preds[slot][d.pb];
    item.issued = cycle;
    item.order = issued_count;

    // Work out the operands from the register model
    reg_of = '{d.ra, d.rb, d.rc};
    reads = '{d.reads_a, d.reads_b, d.reads_c};
    item.region_bad = 0;
    item.check = '0;
    for (int k = 0; k < 3; k++) begin
      if (reads[k]) begin
        logic [BankW-1:0] bank;
        logic [ RowW-1:0] row;
        bank = bank_of(slot, reg_of[k]);
        row  = row_of(slot, reg_of[k]);
        if (!in_region(part, row)) item.region_bad = 1;
        if (poison[bank][row]) item.meta.trap = TRAP_FAULT;
        item.check[k] = 1;
        for (int l = 0; l < WarpSize; l++) item.op[k][l] = regs[bank][row][l];
      end
    end
    if (d.wr_kind == WR_REG && !in_region(part, item.meta.dst_row)) item.region_bad = 1;
    item.fault_at = -1;
    item.fault_read = 0;
    if (d.trap == TRAP_NONE && (item.region_bad || pred_err)) begin
      item.meta.trap = TRAP_FAULT;
      item.fault_at = cycle + 2;
    end
    if (d.trap != TRAP_NONE) item.meta.trap = d.trap;
    if (d.trap != TRAP_NONE) item.region_bad = 0;
    if (!d.reads_b && d.pipe == PIPE_INT) begin
      item.check[1] = 1;
      case (d.func)
        3'd1: special = 32'(slot);
        3'd2: special = 32'(slot_info[slot].cta);
        3'd3: special = slot_info[slot].arg;
        3'd4: special = 32'(slot_info[slot].part);
        3'd5: special = 32'(slot_info[slot].launch_id);
        default: special = '0;
      endcase
      for (int l = 0; l < WarpSize; l++) begin
        if (d.opcode == OP_S2R) begin
          item.op[1][l] = (d.func == 3'd0) ? 32'(l) : special;
        end else begin
          item.op[1][l] = d.imm;
        end
      end
    end
    item.need = '0;
    if (item.meta.trap == TRAP_NONE || item.meta.trap == TRAP_FAULT && !item.region_bad) begin
      for (int k = 0; k < 3; k++) begin
        if (reads[k]) begin
          item.need[k] = 1;
          item.need_bank[k] = bank_of(slot, reg_of[k]);
          item.need_row[k] = row_of(slot, reg_of[k]);
        end
      end
    end
    if (flush_seen[part]) item.need = '0;
    if (item.region_bad) region_expect.push_back(cycle);
    note_alloc(key_of(slot_t'(slot), next_seq[slot]), d.pipe, part_t'(part), reclaimed);
    if (d.wr_kind == WR_REG) pending[slot][d.rd] = 1'b1;
    outstanding[key_of(slot_t'(slot), next_seq[slot])] = item;
    next_seq[slot]++;
    issued_count++;
  endtask

  // Issue at the next edge only when a unit of the issue's class is free, as the scheduler does
  task automatic issue_one(input int unsigned slot, input dec_t d, input bit reclaimed,
                           input bit pred_err);
    while (reclaimed ? (cu_reclaim_busy == '1) : (cu_busy == '1)) begin
      @(posedge clk);
      #1;
      issue = '0;
      issue_pred_err = 1'b0;
    end
    do_issue(slot, d, reclaimed, pred_err);
    @(posedge clk);
    #1;
    issue = '0;
    issue_pred_err = 1'b0;
  endtask

  // Count the units a partition holds, as the scheduler's reservation does
  function automatic int unsigned units_held(input int unsigned part);
    int unsigned count;
    count = 0;
    for (int u = 0; u < NumCu; u++) begin
      if (cu_busy[u] && cu_part[u] == part_t'(part)) count++;
    end
    return count;
  endfunction

  // Pick a random instruction for a random warp that is hazard free
  task automatic random_issue();
    int unsigned slot;
    dec_t d;
    kind_e kind;
    int unsigned regs_pick[4];
    int unsigned tries;
    tries = 0;
    do begin
      slot = $urandom_range(0, WarpsPerPart * NumParts - 1);
      kind = kind_e'($urandom_range(0, int'(K_NOP)));
      for (int i = 0; i < 4; i++) begin
        regs_pick[i] = $urandom_range(0, WarpRegs - 1);
        if ($urandom_range(0, 199) == 0) regs_pick[i] = 56 + $urandom_range(0, 7);
      end
      d = make_inst(kind, regs_pick[0], regs_pick[1], regs_pick[2], regs_pick[3]);
      tries++;
    end while ((!hazard_free(
        slot, d
    ) || flushing[slot%NumParts] || units_held(
        slot % NumParts
    ) >= MaxUnitsPerPart) && tries < 50);
    if (tries >= 50) begin
      @(posedge clk);
      #1;
      return;
    end
    issue_one(slot, d, 1'($urandom_range(0, 9) == 0), $urandom_range(0, 199) == 0);
  endtask

  // Wait until every issued instruction has left
  task automatic drain(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while ((outstanding.size() != 0 || writes.size() != 0) && cycle - start < limit) begin
      @(posedge clk);
      #1;
    end
    if (outstanding.size() != 0) begin
      $error("cycle %0d: %0d instructions never left", cycle, outstanding.size());
      foreach (outstanding[k]) $display("  left: slot %0d seq %0d", k / 65536, k % 65536);
      errors++;
      outstanding.delete();
    end
  endtask

  // Randomize the partition rank
  task automatic shuffle_rank();
    int unsigned order[NumParts];
    order = '{0, 1, 2, 3};
    order.shuffle();
    for (int p = 0; p < NumParts; p++) begin
      rank.pos[order[p]] = PartW'(p);
      rank.in_budget[p]  = 1'($urandom_range(0, 3) != 0);
    end
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  // Younger read-less writer of a source register of an older instruction (DR-02)
  task automatic directed_war();
    dec_t older, younger;
    int unsigned slot, release_cycle, mov_key;
    bit seen_mov;
    int unsigned mov_cycle;
    $display("tb_ksc_collector: directed case, read-less younger writer behind a busy bank");
    slot = 1;
    block_percent = 0;
    older = make_inst(K_FFMA, 1, 6, 10, 2);
    older.guard_en = 0;
    younger = make_inst(K_MOVI, 2, 0, 0, 0);
    younger.guard_en = 0;
    block_hold[bank_of(slot, 2)] = 1;
    repeat (2) @(posedge clk);
    #1;
    issue_one(slot, older, 0, 0);
    mov_key = key_of(slot_t'(slot), next_seq[slot]);
    issue_one(slot, younger, 0, 0);
    seen_mov = 0;
    repeat (30) begin
      @(posedge clk);
      #1;
      if (!outstanding.exists(mov_key)) seen_mov = 1;
    end
    if (seen_mov) begin
      $error("DR-02: the younger MOV left while the older FFMA still waited on its bank");
      errors++;
    end
    release_cycle = cycle;
    block_hold[bank_of(slot, 2)] = 0;
    drain(500);
    block_percent = 25;
  endtask

  // Better-ranked staging entry passes a worse-ranked one
  task automatic directed_rank_pass();
    dec_t low, high;
    int unsigned first_part;
    $display("tb_ksc_collector: directed case, ranked dispatch from the staging queue");
    block_percent = 0;
    rank.pos = '{2'd3, 2'd2, 2'd1, 2'd0};
    rank.in_budget = '1;
    // Start with every pool credit back in the collector
    while (pool_open(PIPE_INT)) begin
      @(posedge clk);
      #1;
    end
    hold_credits = 1;
    low = make_inst(K_MOVI, 3, 0, 0, 0);
    high = make_inst(K_MOVI, 4, 0, 0, 0);
    // Use up the pool credits with partition 1 work
    for (int i = 0; i < PoolEntries; i++) begin
      low.rd = RegIdxW'(3 + i);
      issue_one(1 + 4 * (i % 2), low, 0, 0);
    end
    repeat (20) @(posedge clk);
    #1;
    // Queue one more of partition 1, then one of partition 0
    low.rd = 7;
    issue_one(5, low, 0, 0);
    repeat (4) @(posedge clk);
    #1;
    issue_one(0, high, 0, 0);
    repeat (10) @(posedge clk);
    #1;
    first_dispatch_part = -1;
    hold_credits = 0;
    while (first_dispatch_part < 0) begin
      @(posedge clk);
      #1;
    end
    if (first_dispatch_part != 0) begin
      $error("staging: partition %0d dispatched ahead of partition 0", first_dispatch_part);
      errors++;
    end
    drain(500);
    block_percent = 25;
    shuffle_rank();
  endtask

  // Flush a partition that holds staging entries, units and reads in flight
  task automatic directed_flush();
    dec_t d;
    int unsigned slot, killed_before, wait_cycles;
    $display("tb_ksc_collector: directed case, flush with staging entries and reads in flight");
    slot = 2;
    block_percent = 0;
    hold_credits = 1;
    killed_before = killed_count;
    // Fill the INT pool and staging queue, then two units behind them
    for (int i = 0; i < PoolEntries + 4; i++) begin
      d = make_inst(K_MOVI, i, 0, 0, 0);
      issue_one((i % 2) ? slot : slot + 4, d, 0, 0);
    end
    // Leave one FFMA waiting on a held bank and one with its reads just granted
    block_hold[bank_of(slot, 9)] = 1;
    d = make_inst(K_FFMA, 12, 9, 9, 9);
    issue_one(slot, d, 0, 0);
    d = make_inst(K_FADD, 13, 10, 11, 0);
    issue_one(slot + 8, d, 0, 0);
    part_flush[2] = 1'b1;
    flushing[2]   = 1;
    repeat (8) @(posedge clk);
    #1;
    hold_credits = 0;
    block_hold[bank_of(slot, 9)] = 0;
    wait_cycles = 0;
    while (part_busy[2] && wait_cycles < 200) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    if (part_busy[2]) begin
      $error("flush: partition 2 still busy 200 cycles after credits returned");
      errors++;
    end
    part_flush[2] = 1'b0;
    flushing[2]   = 0;
    drain(500);
    if (killed_count - killed_before < 6) begin
      $error("flush: only %0d instructions left killed", killed_count - killed_before);
      errors++;
    end
    block_percent = 25;
  endtask

  // Flush a partition whose faulted instructions wait in the staging queues, behind an older memory
  // unit and behind an older FFMA of their warp. Each leaves with FAULT, and the others of the
  // partition with KILLED.
  task automatic directed_fault_flush();
    typedef struct {
      int          key;
      trap_cause_e want;
      string       label;
    } watch_t;
    watch_t watch[$];
    dec_t d;
    int unsigned part, wait_cycles, flushed_before;
    logic [BankW-1:0] held_bank;
    $display("tb_ksc_collector: directed case, flush of a partition with faulted instructions");
    part = 2;
    block_percent = 0;
    flushed_before = flushed_fault_count;

    // Start with every pool credit back, then fill both pools from partition 1
    while (pool_open(PIPE_INT) || pool_open(PIPE_FMA) || writes.size() != 0) begin
      @(posedge clk);
      #1;
    end
    hold_credits = 1;
    for (int i = 0; i < PoolEntries; i++) begin
      d = make_inst(K_MOVI, 3 + i, 0, 0, 0);
      d.guard_en = 0;
      issue_one(1 + 4 * (i % 2), d, 0, 0);
      d = make_inst(K_FADD, 8 + i, 1, 2, 0);
      d.guard_en = 0;
      issue_one(9 + 4 * (i % 2), d, 0, 0);
    end
    repeat (20) @(posedge clk);
    #1;

    // Hold the bank of registers 0, 4, 8 and 12 of partition 2's warps
    held_bank = bank_of(part, 0);
    block_hold[held_bank] = 1;

    // Staging: IADD over a poisoned register, a plain MOV, FADD over a row outside the region and a
    // plain FADD
    poison[bank_of(part, 5)][row_of(part, 5)] = 1;
    d = make_inst(K_IADD, 7, 5, 5, 0);
    d.guard_en = 0;
    watch.push_back('{key_of(slot_t'(part), next_seq[part]), TRAP_FAULT, "IADD over a double-bit error"});
    issue_one(part, d, 0, 0);
    d = make_inst(K_MOVI, 9, 0, 0, 0);
    watch.push_back('{key_of(slot_t'(part + 4), next_seq[part + 4]), TRAP_KILLED, "plain MOV"});
    issue_one(part + 4, d, 0, 0);
    d = make_inst(K_FADD, 3, 60, 1, 0);
    d.guard_en = 0;
    watch.push_back('{key_of(slot_t'(part + 8), next_seq[part + 8]), TRAP_FAULT, "FADD outside the region"});
    issue_one(part + 8, d, 0, 0);
    d = make_inst(K_FADD, 6, 1, 2, 0);
    d.guard_en = 0;
    watch.push_back('{key_of(slot_t'(part + 12), next_seq[part + 12]), TRAP_KILLED, "plain FADD"});
    issue_one(part + 12, d, 0, 0);

    // Memory: a younger load outside the region waits behind an older load on the held bank
    d = make_inst(K_LDG, 10, 0, 0, 0);
    watch.push_back('{key_of(slot_t'(part + 4), next_seq[part + 4]), TRAP_KILLED, "LDG on the held bank"});
    issue_one(part + 4, d, 0, 0);
    d = make_inst(K_LDG, 11, 61, 0, 0);
    watch.push_back('{key_of(slot_t'(part + 8), next_seq[part + 8]), TRAP_FAULT, "younger LDG outside the region"});
    issue_one(part + 8, d, 0, 0);

    // Control: a BRA with a predicate parity error behind an FFMA of its warp on the held bank
    d = make_inst(K_FFMA, 13, 4, 8, 12);
    d.guard_en = 0;
    watch.push_back('{key_of(slot_t'(part + 12), next_seq[part + 12]), TRAP_KILLED, "FFMA on the held bank"});
    issue_one(part + 12, d, 0, 0);
    d = make_inst(K_BRA, 0, 0, 0, 0);
    watch.push_back('{key_of(slot_t'(part + 12), next_seq[part + 12]), TRAP_FAULT, "BRA with bad predicate parity"});
    issue_one(part + 12, d, 0, 1);

    // Let the faults be met, then flush and release the banks and credits
    repeat (12) @(posedge clk);
    #1;
    part_flush[part] = 1'b1;
    flushing[part]   = 1;
    repeat (8) @(posedge clk);
    #1;
    hold_credits = 0;
    block_hold[held_bank] = 0;
    wait_cycles = 0;
    while (part_busy[part] && wait_cycles < 200) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    if (part_busy[part]) begin
      $error("fault flush: partition %0d still busy 200 cycles after credits returned", part);
      errors++;
    end
    part_flush[part] = 1'b0;
    flushing[part]   = 0;
    drain(500);
    poison[bank_of(part, 5)][row_of(part, 5)] = 0;

    // Check the cause each one left with
    foreach (watch[i]) begin
      if (!leave_trap.exists(watch[i].key)) begin
        $error("fault flush: %s never left", watch[i].label);
        errors++;
      end else begin
        $display("tb_ksc_collector:   %s left with %s", watch[i].label,
                 leave_trap[watch[i].key].name());
        if (leave_trap[watch[i].key] != watch[i].want) begin
          $error("fault flush: %s left with %s, expected %s", watch[i].label,
                 leave_trap[watch[i].key].name(), watch[i].want.name());
          errors++;
        end
      end
    end
    block_percent = 25;
  endtask

  // Start a flush 1 to 8 cycles after a control instruction issues, alone or behind an older FFMA
  // of its warp, and check it leaves killed exactly when the flush is set in the cycle it leaves
  task automatic directed_ctrl_flush();
    dec_t older, ctrl;
    int unsigned part, slot, key, issued, flush_set, first_before, wait_cycles;
    int unsigned hits[2];
    bit expect_killed;
    string label;
    $display("tb_ksc_collector: directed case, flush starting while a control instruction leaves");
    block_percent = 0;
    first_before  = ctrl_flush_first;
    for (int variant = 0; variant < 2; variant++) begin
      hits[variant] = 0;
      label = (variant == 0) ? "alone" : "behind an FFMA";
      for (int delay = 1; delay <= 8; delay++) begin
        part = 1 + variant;
        slot = part + NumParts * (delay % WarpsPerPart);
        ctrl = make_inst((delay % 2) ? K_ILLEGAL : K_BRA, 0, 0, 0, 0);
        ctrl.guard_en = 1'(delay % 3 == 0);

        // Issue the control instruction, after the FFMA in the second variant
        if (variant == 1) begin
          older = make_inst(K_FFMA, 12, 1, 6, 10);
          older.guard_en = 0;
          issue_one(slot, older, 0, 0);
        end
        key = key_of(slot_t'(slot), next_seq[slot]);
        issued = cycle;
        issue_one(slot, ctrl, 0, 0);

        // Raise the flush in cycle issue + delay, so it is set from the cycle after
        while (cycle < issued + delay) begin
          @(posedge clk);
          #1;
        end
        part_flush[part] = 1'b1;
        flushing[part] = 1;
        flush_set = cycle + 1;
        wait_cycles = 0;
        while ((part_busy[part] || wait_cycles < 4) && wait_cycles < 200) begin
          @(posedge clk);
          #1;
          wait_cycles++;
        end
        if (part_busy[part]) begin
          $error("ctrl flush: partition %0d still busy 200 cycles into its flush", part);
          errors++;
        end
        part_flush[part] = 1'b0;
        flushing[part]   = 0;
        drain(200);
        repeat (2) @(posedge clk);
        #1;

        // Judge the outcome against the cycle the flush was set
        if (!ctrl_leave_cycle.exists(key)) begin
          $error("ctrl flush: slot %0d seq %0d never left on ctrl_in_o", slot, key % 65536);
          errors++;
          continue;
        end
        expect_killed = (ctrl_leave_cycle[key] >= flush_set);
        $display("tb_ksc_collector:   %s, flush set at issue + %0d: left at issue + %0d, %s",
                 label, flush_set - issued, ctrl_leave_cycle[key] - issued,
                 ctrl_leave_killed[key] ? "killed" : "not killed");
        if (ctrl_leave_cycle[key] == flush_set) hits[variant]++;
        if (ctrl_leave_killed[key] != expect_killed) begin
          $error("ctrl flush: slot %0d left at issue + %0d with the flush set from issue + %0d, %s",
                 slot, ctrl_leave_cycle[key] - issued, flush_set - issued,
                 expect_killed ? "expected TRAP_KILLED" : "expected no kill");
          errors++;
        end
      end
      if (hits[variant] == 0) begin
        $error("ctrl flush: no flush %s began in the cycle the instruction left", label);
        errors++;
      end
    end
    if (ctrl_flush_first == first_before) begin
      $error("ctrl flush: the monitor saw no flush begin as a control instruction left");
      errors++;
    end
    block_percent = 25;
  endtask

  // An older reclaimed unit inherits the in-budget class of a younger unit of its warp, so it wins
  // a bank read against a worse-ranked in-budget unit of another partition. Without the younger
  // unit the other partition's read goes first.
  bit inherit_armed = 0;
  int inherit_first = -1;

  always @(negedge clk) begin
    if (inherit_armed && rf_rd_req[2].valid) begin
      inherit_first = int'(rf_rd_req[2].part);
      inherit_armed = 0;
    end
  end

  task automatic directed_inherit();
    dec_t older, younger, rival, older_mem, younger_mem;
    $display("tb_ksc_collector: directed case, rank inheritance at a bank read");
    block_percent = 0;
    rank.pos = '{2'd3, 2'd2, 2'd1, 2'd0};
    rank.in_budget = '1;
    older = make_inst(K_IADDI, 4, 2, 0, 0);
    older.guard_en = 0;
    younger = make_inst(K_MOVI, 3, 0, 0, 0);
    younger.guard_en = 0;
    rival = make_inst(K_IADDI, 5, 1, 0, 0);
    rival.guard_en = 0;
    older_mem = make_inst(K_LDG, 6, 2, 0, 0);
    older_mem.guard_en = 0;
    younger_mem = make_inst(K_LDG, 7, 5, 0, 0);
    younger_mem.guard_en = 0;
    for (int variant = 0; variant < 3; variant++) begin
      int wait_cycles;
      int expected;
      string label;
      block_hold[bank_of(0, 2)] = 1;
      repeat (3) @(posedge clk);
      #1;
      if (variant < 2) begin
        issue_one(0, older, 1, 0);
        if (variant == 1) issue_one(0, younger, 0, 0);
      end else begin
        // A younger in-budget load of another warp of the partition, held behind the older load
        issue_one(0, older_mem, 1, 0);
        issue_one(4, younger_mem, 0, 0);
      end
      issue_one(1, rival, 0, 0);
      repeat (4) @(posedge clk);
      #1;
      inherit_first = -1;
      inherit_armed = 1;
      block_hold[bank_of(0, 2)] = 0;
      wait_cycles = 0;
      while (inherit_first < 0 && wait_cycles < 20) begin
        @(posedge clk);
        #1;
        wait_cycles++;
      end
      inherit_armed = 0;
      expected = (variant == 0) ? 1 : 0;
      case (variant)
        0: label = "reclaimed unit alone";
        1: label = "younger in-budget unit of the warp behind";
        default: label = "younger in-budget load of the partition behind";
      endcase
      $display("tb_ksc_collector:   %s: first read of bank %0d by partition %0d", label, bank_of(
               0, 2), inherit_first);
      if (inherit_first != expected) begin
        $error("inheritance: partition %0d read bank %0d first, expected partition %0d",
               inherit_first, bank_of(0, 2), expected);
        errors++;
      end
      drain(500);
    end
    block_percent = 25;
    shuffle_rank();
  endtask

  // Wait until every pool credit of both pipes is back in the collector
  task automatic wait_pools_home();
    while (pool_open(PIPE_INT) || pool_open(PIPE_FMA) || writes.size() != 0) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Flush a partition with a reclaimed entry in each reclaim place and a third in the reclaim unit,
  // all drop credits held back. Each place entry leaves on its drop port in the cycle after the
  // flush is set, the unit's instruction only once the INT drop credit is back.
  task automatic directed_drop();
    dec_t d;
    int unsigned part, flush_set, wait_cycles;
    int unit_key_held;
    int keys[3];
    string labels[3];
    trap_cause_e wants[3];
    $display("tb_ksc_collector: directed case, flush of reclaimed work in both reclaim places and the reclaim unit");
    part = 2;
    block_percent = 0;
    rank.pos = '{2'd3, 2'd2, 2'd1, 2'd0};
    rank.in_budget = '1;
    rank.in_budget[part] = 1'b0;
    wait_pools_home();
    hold_credits = 1;

    // Use up the reclaim credit of both pipes, then fill both reclaim places
    d = make_inst(K_MOVI, 3, 0, 0, 0);
    issue_one(part, d, 1, 0);
    d = make_inst(K_FADD, 4, 1, 2, 0);
    d.guard_en = 0;
    issue_one(part + 4, d, 1, 0);
    d = make_inst(K_MOVI, 5, 0, 0, 0);
    keys[0] = key_of(slot_t'(part + 8), next_seq[part+8]);
    labels[0] = "INT reclaim place";
    wants[0] = TRAP_KILLED;
    issue_one(part + 8, d, 1, 0);
    d = make_inst(K_FADD, 6, 60, 1, 0);
    d.guard_en = 0;
    keys[1] = key_of(slot_t'(part + 12), next_seq[part+12]);
    labels[1] = "FMA reclaim place, region fault";
    wants[1] = TRAP_FAULT;
    issue_one(part + 12, d, 1, 0);
    d = make_inst(K_MOVI, 7, 0, 0, 0);
    keys[2] = key_of(slot_t'(part), next_seq[part]);
    labels[2] = "reclaim unit";
    wants[2] = TRAP_KILLED;
    issue_one(part, d, 1, 0);
    repeat (12) @(posedge clk);
    #1;
    if (reclaim_place_key[PIPE_INT] != keys[0] || reclaim_place_key[PIPE_FMA] != keys[1] ||
        cu_reclaim_busy == '0) begin
      $error("drop: reclaim places hold %0d and %0d, reclaim unit busy %b, expected both places and the unit held",
             reclaim_place_key[PIPE_INT], reclaim_place_key[PIPE_FMA], cu_reclaim_busy);
      errors++;
    end

    // Flush with the drop credits home, then hold the INT drop credit
    hold_credits = 0;
    hold_kind = '{1, 1, 1};
    part_flush[part] = 1'b1;
    flushing[part] = 1;
    flush_set = cycle + 1;
    repeat (3) @(posedge clk);
    #1;
    for (int i = 0; i < 2; i++) begin
      if (!leave_route.exists(keys[i])) begin
        $error("drop: the %s entry had not left two cycles into the flush", labels[i]);
        errors++;
      end
    end
    repeat (20) @(posedge clk);
    #1;
    if (leave_route.exists(keys[2])) begin
      $error("drop: the reclaim unit's instruction left without a drop credit (on %s)",
             leave_route[keys[2]]);
      errors++;
    end else if (cu_reclaim_busy == '0 || !part_busy[part]) begin
      $error("drop: reclaim unit busy %b, part_busy %b while the unit's drop waits", cu_reclaim_busy,
             part_busy);
      errors++;
    end

    // Return the drop credits and let the unit's instruction drop
    hold_kind = '{1, 1, 0};
    wait_cycles = 0;
    while (!leave_route.exists(keys[2]) && wait_cycles < 40) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    hold_kind = '{0, 0, 0};
    if (!leave_route.exists(keys[2])) begin
      $error("drop: the reclaim unit's instruction never left after the drop credit came back");
      errors++;
    end else if (leave_cycle_of[keys[2]] != last_drop_pulse[PIPE_INT] + 2) begin
      $error("drop: the reclaim unit's instruction left in cycle %0d, the INT drop credit pulsed in cycle %0d",
             leave_cycle_of[keys[2]], last_drop_pulse[PIPE_INT]);
      errors++;
    end else if (leave_route[keys[2]] == "int drop") begin
      drop_waits++;
    end
    wait_cycles = 0;
    while (part_busy[part] && wait_cycles < 200) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    if (part_busy[part]) begin
      $error("drop: partition %0d still busy 200 cycles after the credits came back", part);
      errors++;
    end
    part_flush[part] = 1'b0;
    flushing[part] = 0;
    drain(500);
    for (int i = 0; i < 3; i++) begin
      if (!leave_route.exists(keys[i])) begin
        $error("drop: the %s instruction never left", labels[i]);
        errors++;
        continue;
      end
      $display("tb_ksc_collector:   %s left on %s with %s at flush + %0d", labels[i],
               leave_route[keys[i]], leave_trap[keys[i]].name(), leave_cycle_of[keys[i]] - flush_set);
      if (leave_trap[keys[i]] != wants[i] || leave_route[keys[i]] != (i == 1 ? "fma drop" : "int drop")) begin
        $error("drop: the %s instruction left on %s with %s, expected %s on its drop port",
               labels[i], leave_route[keys[i]], leave_trap[keys[i]].name(), wants[i].name());
        errors++;
      end
      if (i < 2 && leave_cycle_of[keys[i]] != flush_set + 1) begin
        $error("drop: the %s entry dropped at flush + %0d, expected the cycle after the first flushed cycle",
               labels[i], leave_cycle_of[keys[i]] - flush_set);
        errors++;
      end
    end
    block_percent = 25;
    shuffle_rank();
  endtask

  // A reclaim place entry of partition 1 waits behind ordinary entries held without pool credit.
  // Once partition 1 is in budget again it passes entries of partition 3, ranked below it, but
  // never those of partition 0 or its own.
  task automatic directed_in_budget_again();
    dec_t d;
    int unsigned raised;
    int reclaim_key;
    int held_keys[2];
    for (int variant = 0; variant < 3; variant++) begin
      int unsigned other;
      other = (variant == 0) ? 3 : (variant == 1) ? 0 : 1;
      $display("tb_ksc_collector: directed case, reclaim place in budget again beside partition %0d entries",
               other);
      block_percent = 0;
      rank.pos = '{2'd3, 2'd2, 2'd1, 2'd0};
      rank.in_budget = '1;
      rank.in_budget[1] = 1'b0;
      wait_pools_home();
      hold_kind = '{1, 0, 0};

      // Use up the ordinary INT credit, then hold both ordinary places
      for (int i = 0; i < PoolEntries; i++) begin
        d = make_inst(K_MOVI, 3 + i, 0, 0, 0);
        issue_one(other + 4 * (i % 2), d, 0, 0);
      end
      repeat (12) @(posedge clk);
      #1;
      for (int i = 0; i < 2; i++) begin
        d = make_inst(K_MOVI, 8 + i, 0, 0, 0);
        held_keys[i] = key_of(slot_t'(other + 8), next_seq[other+8]);
        issue_one(other + 8, d, 0, 0);
      end
      d = make_inst(K_MOVI, 10, 0, 0, 0);
      reclaim_key = key_of(slot_t'(5), next_seq[5]);
      issue_one(5, d, 1, 0);
      repeat (12) @(posedge clk);
      #1;
      if (halves_seen.exists(reclaim_key)) begin
        $error("in budget again: out-of-budget reclaim entry started beside two held ordinary entries");
        errors++;
      end

      // Put partition 1 in budget again
      rank.in_budget[1] = 1'b1;
      raised = cycle;
      repeat (20) @(posedge clk);
      #1;
      if (variant == 0) begin
        if (!halves_seen.exists(reclaim_key) || halves_seen[reclaim_key] > raised + 3) begin
          $error("in budget again: reclaim entry of partition 1 did not pass the entries of partition 3 within 3 cycles");
          errors++;
        end
      end else if (halves_seen.exists(reclaim_key)) begin
        $error("in budget again: reclaim entry of partition 1 started ahead of held entries of partition %0d",
               other);
        errors++;
      end

      // Return the ordinary credits and check the order
      hold_kind = '{0, 0, 0};
      drain(500);
      if (!halves_seen.exists(reclaim_key) || !halves_seen.exists(held_keys[0]) ||
          !halves_seen.exists(held_keys[1])) begin
        $error("in budget again: an entry never sent half 0");
        errors++;
      end else begin
        $display("tb_ksc_collector:   reclaim entry half 0 at raise + %0d, held entries at + %0d and + %0d",
                 int'(halves_seen[reclaim_key]) - int'(raised),
                 int'(halves_seen[held_keys[0]]) - int'(raised),
                 int'(halves_seen[held_keys[1]]) - int'(raised));
        if (variant != 0 && (halves_seen[reclaim_key] < halves_seen[held_keys[0]] ||
                             halves_seen[reclaim_key] < halves_seen[held_keys[1]])) begin
          $error("in budget again: reclaim entry of partition 1 went ahead of partition %0d", other);
          errors++;
        end
      end
    end
    block_percent = 25;
    shuffle_rank();
  endtask

  // Raise a pending random flush in its cycle
  int ctrl_flush_part = -1;
  int unsigned ctrl_flush_due = 0;
  int unsigned ctrl_flush_began[NumParts];
  int unsigned ctrl_flush_count = 0;

  always @(posedge clk) begin
    #1;
    if (ctrl_flush_part >= 0 && cycle >= ctrl_flush_due) begin
      part_flush[ctrl_flush_part] = 1'b1;
      flushing[ctrl_flush_part] = 1;
      ctrl_flush_began[ctrl_flush_part] = cycle;
      ctrl_flush_count++;
      ctrl_flush_part = -1;
    end
  end

  // Issue a random control instruction to a partition and flush it a few cycles later
  task automatic random_ctrl_flush();
    int unsigned part, slot, delay;
    dec_t d;
    part = $urandom_range(0, NumParts - 1);
    if (part == FlushPart || flushing[part] || ctrl_flush_part >= 0) return;
    slot = part + NumParts * $urandom_range(0, WarpsPerPart - 1);
    d = make_inst(($urandom_range(0, 3) == 0) ? K_ILLEGAL : K_BRA, 0, 0, 0, 0);
    issue_one(slot, d, 1'($urandom_range(0, 9) == 0), 1'b0);

    // Aim half the flushes at issue + 3, the earliest cycle a read-less instruction leaves
    delay = ($urandom_range(0, 1) == 0) ? 2 : $urandom_range(1, CtrlFlushDelay);
    ctrl_flush_due = cycle - 1 + delay;
    ctrl_flush_part = part;
  endtask

  // Lift each random flush once its partition is empty
  task automatic lift_ctrl_flushes();
    for (int p = 0; p < NumParts; p++) begin
      if (p == FlushPart || !flushing[p] || cycle < ctrl_flush_began[p] + 4) continue;
      if (!part_busy[p]) begin
        part_flush[p] = 1'b0;
        flushing[p]   = 0;
      end else if (cycle >= ctrl_flush_began[p] + CtrlFlushLimit) begin
        $error("partition %0d still busy %0d cycles after its flush began", p, CtrlFlushLimit);
        errors++;
        part_flush[p] = 1'b0;
        flushing[p]   = 0;
      end
    end
  endtask

  // Note the first dispatch after credits are released
  always @(negedge clk) begin
    if (first_dispatch_part < 0 && int_req.valid && !int_req.half) begin
      first_dispatch_part = int'(int_req.meta.part);
    end
  end

  // ------------------------------------------------------------------
  // Main sequence
  // ------------------------------------------------------------------

  initial begin
    int unsigned ctrl_first_before;
    issue = '0;
    pred_rd_err = 1'b0;
    part_flush = '0;
    rank = '0;
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '0;
      part_cfg[p].state = PART_RUNNING;
      part_cfg[p].reg_base = 7'(16 * p);
      part_cfg[p].reg_limit = 7'(16 * p + 16);
      last_mem_global[p] = 0;
      flush_seen_cycle[p] = 0;
      flush_rise_cycle[p] = 0;
      flushing[p] = 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      int unsigned part;
      part = s % NumParts;
      next_seq[s] = '0;
      slot_info[s] = '{
          part: part_t'(part),
          launch_id: 16'($urandom()),
          cta: 3'($urandom()),
          arg: $urandom(),
          reg_count: 7'(WarpRegs)
      };
      // Two private blocks per warp, the last entry outside the region
      for (int e = 0; e < BlocksPerWarp; e++) begin
        block_table[s][e] = BlockW'(16 * part + 2 * (s / NumParts) + (e % 2));
      end
      block_table[s][BlocksPerWarp-1] = BlockW'((16 * part + 20) % NumBlocks);
      for (int p = 0; p < NumPreds; p++) preds[s][p] = $urandom();
      for (int r = 0; r < MaxRegs; r++) pending[s][r] = 1'b0;
    end
    for (int u = 0; u < NumCu; u++) unit_key[u] = -1;
    for (int b = 0; b < NumBanks; b++) begin
      block_hold[b] = 0;
      for (int r = 0; r < BankRows; r++) begin
        poison[b][r] = ($urandom_range(0, 99) == 0);
        for (int l = 0; l < WarpSize; l++) regs[b][r][l] = $urandom();
      end
    end
    shuffle_rank();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    directed_war();
    directed_rank_pass();
    directed_flush();
    directed_fault_flush();
    directed_ctrl_flush();
    directed_inherit();
    directed_drop();
    directed_in_budget_again();

    $display("tb_ksc_collector: %0d random issues over %0d warps", RandomIssues,
             WarpsPerPart * NumParts);
    ctrl_first_before = ctrl_flush_first;
    for (int i = 0; i < RandomIssues; i++) begin
      if (i % 16 == 0) shuffle_rank();
      if (i % CtrlFlushEvery == CtrlFlushEvery / 2) random_ctrl_flush();
      lift_ctrl_flushes();
      if (i == FlushStart) begin
        $display("tb_ksc_collector: flushing partition %0d", FlushPart);
        part_flush[FlushPart] = 1'b1;
        flushing[FlushPart]   = 1;
        // Issue into the flushed partition in the first cycle of the flush
        issue_one(FlushPart, make_inst(K_NOP, 0, 0, 0, 0), 0, 0);
      end
      // Lift the flush once the partition has emptied, other partitions running on
      if (flushing[FlushPart] && i >= FlushStart + FlushCycles) begin
        if (!part_busy[FlushPart]) begin
          $display("tb_ksc_collector: partition %0d empty %0d issues after its flush began",
                   FlushPart, i - FlushStart);
          part_flush[FlushPart] = 1'b0;
          flushing[FlushPart]   = 0;
        end else if (i == FlushStart + FlushLimit) begin
          $error("partition %0d still busy %0d issues after its flush began", FlushPart,
                 FlushLimit);
          errors++;
        end
      end
      random_issue();
      if (i % 500 == 499) begin
        $display("tb_ksc_collector: %0d issued, %0d left, %0d killed, %0d faulted, %0d errors",
                 issued_count, retired_count, killed_count, fault_count, errors);
      end
    end
    // Let the last random flush run its course
    repeat (CtrlFlushDelay + 1) @(posedge clk);
    #1;
    for (int wait_cycles = 0; wait_cycles <= CtrlFlushLimit; wait_cycles++) begin
      lift_ctrl_flushes();
      if (flushing.or() == 0) break;
      @(posedge clk);
      #1;
    end
    drain(5000);
    repeat (10) @(posedge clk);
    #1;
    $display("tb_ksc_collector: %0d random flushes, %0d begun as a control instruction left",
             ctrl_flush_count, ctrl_flush_first - ctrl_first_before);
    if (ctrl_flush_first == ctrl_first_before) begin
      $error("no random flush began in the cycle a control instruction left");
      errors++;
    end
    if (part_busy != '0 || cu_busy != '0 || cu_reclaim_busy != '0) begin
      $error("busy after drain: part_busy %b cu_busy %b cu_reclaim_busy %b", part_busy, cu_busy,
             cu_reclaim_busy);
      errors++;
    end
    $display(
        "tb_ksc_collector: %0d memory hand-offs, %0d in the cycle after another, %0d of them from one partition",
        mem_sent, mem_back_to_back, mem_same_part_back_to_back);
    if (mem_back_to_back == 0) begin
      $error("no memory hand-off followed another in the next cycle");
      errors++;
    end
    if (issued_count != retired_count) begin
      $error("issued %0d, left %0d", issued_count, retired_count);
      errors++;
    end
    $display("tb_ksc_collector: reclaim place starts: %0d out of budget, %0d in budget again, %0d of them past a lower-ranked ordinary entry",
             starts_out_of_budget, starts_in_budget, starts_past_lower);
    $display("tb_ksc_collector: drops: INT %0d from the place and %0d from the unit, FMA %0d and %0d, %0d faulted, %0d beside a half 0, %0d waits for a drop credit",
             drops_from_place[PIPE_INT], drops_from_unit[PIPE_INT], drops_from_place[PIPE_FMA],
             drops_from_unit[PIPE_FMA], drops_faulted, drops_beside_half0, drop_waits);
    if (starts_out_of_budget == 0 || starts_in_budget == 0 || starts_past_lower == 0 ||
        drops_from_place[PIPE_INT] == 0 || drops_from_place[PIPE_FMA] == 0 ||
        drops_from_unit[PIPE_INT] + drops_from_unit[PIPE_FMA] == 0 || drops_faulted == 0 ||
        drop_waits == 0) begin
      $error("a reclaim place or drop case was never reached");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_ksc_collector: FAIL, %0d errors", errors);
    end
    $display("tb_ksc_collector: PASS, %0d instructions, %0d killed, %0d faulted, %0d of them flushed",
             issued_count, killed_count, fault_count, flushed_fault_count);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(Watchdog * 10);
    $fatal(1, "tb_ksc_collector: watchdog expired at cycle %0d", cycle);
  end

endmodule
