// Collector reclaim isolation testbench

`timescale 1ns / 1ps

module tb_ksc_cu_reclaim;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned Sides = 2;
  localparam int unsigned SideA = 0;
  localparam int unsigned SideB = 1;
  localparam int unsigned Issues = 2500;
  localparam int unsigned WarpsPerPart = 4;
  localparam int unsigned WarpRegs = 16;
  localparam int unsigned MaxUnitsPerPart = 3;
  localparam int unsigned CtrlResolve = 4;
  localparam int unsigned BudgetRounds = 8;
  localparam int unsigned DensePercent = 95;
  localparam int unsigned WarmCycles = 40;
  localparam int unsigned HoldCycles = 800;
  localparam int unsigned SettleCycles = 60;
  localparam int unsigned MaxDrawnDelay = 16;
  localparam int unsigned WatchdogCycles = 90000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned ReportLimit = 12;

  logic clk, rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  // Run settings
  int unsigned reclaim_part = 3;
  int unsigned fixed_delay = 0;
  int unsigned issue_percent = 70;
  int unsigned block_percent = 20;
  int unsigned flush_rounds = 12;

  // Inputs both collectors share
  block_table_t [NumSlots-1:0] block_table;
  slot_info_t [NumSlots-1:0] slot_info;
  part_cfg_t [NumParts-1:0] part_cfg;
  rank_t rank;
  logic [NumBanks-1:0] rf_rd_blocked;
  logic [NumParts-1:0] part_flush;
  logic pred_rd_err;

  // Side A sees the in-budget stream alone, side B the same stream and the reclaimed issues
  issue_t issue[Sides];
  mask_t [NumPreds-1:0] pred_rd_data[Sides];
  rf_rd_req_t [NumBanks-1:0] rf_rd_req[Sides];
  rf_rd_rsp_t [NumBanks-1:0] rf_rd_rsp[Sides];
  logic [NumCu-1:0] cu_busy[Sides];
  part_t [NumCu-1:0] cu_part[Sides];
  logic cu_reclaim_busy[Sides];
  pipe_req_t int_req[Sides];
  pipe_req_t fma_req[Sides];
  pipe_drop_t int_drop[Sides];
  pipe_drop_t fma_drop[Sides];
  pool_credit_t int_credit[Sides];
  pool_credit_t fma_credit[Sides];
  mem_in_t mem_in[Sides];
  ctrl_in_t ctrl_in[Sides];
  logic [NumParts-1:0] part_busy[Sides];
  fault_evt_t region_fault[Sides];

  for (genvar side = 0; side < Sides; side++) begin : g_side
    ksc_collector u_dut (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .issue_i          (issue[side]),
        .block_table_i    (block_table),
        .slot_info_i      (slot_info),
        .part_cfg_i       (part_cfg),
        .rank_i           (rank),
        .pred_rd_data_i   (pred_rd_data[side]),
        .pred_rd_err_i    (pred_rd_err),
        .rf_rd_req_o      (rf_rd_req[side]),
        .rf_rd_rsp_i      (rf_rd_rsp[side]),
        .rf_rd_blocked_i  (rf_rd_blocked),
        .cu_busy_o        (cu_busy[side]),
        .cu_part_o        (cu_part[side]),
        .cu_reclaim_busy_o(cu_reclaim_busy[side]),
        .int_req_o        (int_req[side]),
        .fma_req_o        (fma_req[side]),
        .int_drop_o       (int_drop[side]),
        .fma_drop_o       (fma_drop[side]),
        .int_pool_credit_i(int_credit[side]),
        .fma_pool_credit_i(fma_credit[side]),
        .mem_in_o         (mem_in[side]),
        .ctrl_in_o        (ctrl_in[side]),
        .part_flush_i     (part_flush),
        .part_busy_o      (part_busy[side]),
        .region_fault_o   (region_fault[side])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ------------------------------------------------------------------
  // Register file models, one copy per side
  // ------------------------------------------------------------------

  logic [DataW-1:0] regs[Sides][NumBanks][BankRows][WarpSize];
  mask_t preds[NumSlots][NumPreds];
  bit rd1_valid[Sides][NumBanks];
  bit rd2_valid[Sides][NumBanks];
  logic [RowW-1:0] rd1_row[Sides][NumBanks];
  warp_data_t rd2_data[Sides][NumBanks];
  logic [NumBanks-1:0] blocked_now = '1;
  slot_t pred_slot_q[Sides];

  // Answer reads two cycles after the request. A write in the same cycle is seen by the next read.
  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (rst_n && rf_rd_req[s][b].valid && blocked_now[b]) begin
          $error("cycle %0d: side %0d read bank %0d while it was blocked", cycle, s, b);
          errors++;
        end
        rd2_valid[s][b] <= rd1_valid[s][b];
        if (rd1_valid[s][b]) begin
          for (int l = 0; l < WarpSize; l++) rd2_data[s][b][l] <= regs[s][b][rd1_row[s][b]][l];
        end
        rd1_valid[s][b] <= rst_n && rf_rd_req[s][b].valid;
        rd1_row[s][b] <= rf_rd_req[s][b].row;
      end
      pred_slot_q[s] <= issue[s].slot;
    end
  end

  always_comb begin
    for (int s = 0; s < Sides; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        rf_rd_rsp[s][b] = '0;
        rf_rd_rsp[s][b].valid = rd2_valid[s][b];
        rf_rd_rsp[s][b].data = rd2_data[s][b];
      end
      for (int p = 0; p < NumPreds; p++) pred_rd_data[s][p] = preds[pred_slot_q[s]][p];
    end
  end

  // Draw the blocked cycles once for both sides, a cycle ahead of the cycle they cover
  always @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_rd_blocked[b] <= ($urandom_range(0, 99) < block_percent);
    end
    blocked_now <= rf_rd_blocked;
  end

  // ------------------------------------------------------------------
  // Instructions and their expected hand-off
  // ------------------------------------------------------------------

  typedef struct {
    pipe_e       pipe;
    meta_t       meta;
    opcode_e     opcode;
    mask_t       exec;
    mask_t       pa;
    mask_t       pb;
    bit [2:0]    check;
    warp_data_t  op[3];
    int unsigned delay;
    logic [DataW-1:0] base;
    int unsigned flush_mark;
  } expect_t;

  expect_t outstanding[longint];
  logic [SeqW-1:0] next_seq[NumSlots];
  bit pending[NumSlots][MaxRegs];
  int unsigned ctrl_block[NumSlots];
  int unsigned last_dst[NumSlots];

  int unsigned issued_in_budget = 0;
  int unsigned issued_reclaimed = 0;
  int unsigned left_count[Sides];
  int unsigned reclaimed_left[4];
  int unsigned region_expected[Sides];
  int unsigned region_seen[Sides];

  // Phases of the run. Only the lockstep phase judges every in-budget output cycle for cycle.
  typedef enum int {
    PhaseLockstep,
    PhaseFlush,
    PhaseBudget
  } phase_e;

  phase_e phase = PhaseLockstep;

  // Flushes of the reclaiming partition, raised on both sides
  bit flushing = 0;
  int unsigned flush_raised = 0;
  int unsigned flush_began = 0;
  int unsigned reclaimed_killed = 0;
  int unsigned longest_flush = 0;
  bit reclaim_in_budget = 0;

  // The flush and budget rounds keep one writeback delay for a whole round. A delay drawn per
  // instruction would return the pool credits of two halves that side B sent in another order at
  // other times, and the pipes' turns of the two sides could no longer be compared.
  int unsigned round_delay = MaxDrawnDelay;

  // Scoreboard releases still due, one per side that runs the instruction
  int unsigned write_wait[NumSlots][MaxRegs];

  // Reclaimed instruction in the reclaim unit and in each reclaim place of side B
  bit unit_valid = 0;
  longint unit_key;
  pipe_e unit_pipe;
  int unsigned unit_since;
  bit place_valid[2];
  longint place_key[2];
  int unsigned place_since[2];
  int unsigned started_at[longint];
  int unsigned dropped_at[longint];
  trap_cause_e left_trap[longint];
  string left_route[longint];
  int unsigned drops_seen[2] = '{0, 0};

  // The collector's registered flush of the reclaiming partition in this cycle and the one before
  bit flush_seen = 0;
  bit flush_at_dispatch = 0;

  always @(posedge clk) begin
    flush_seen <= part_flush[reclaim_part];
    flush_at_dispatch <= flush_seen;
  end

  function automatic longint key_of(input int unsigned side, input slot_t slot,
                                    input logic [SeqW-1:0] seq);
    return longint'(side) * 64'h1_0000_0000 + longint'(slot) * 65536 + longint'(seq);
  endfunction

  function automatic bit reclaim_slot(input int unsigned slot);
    return (slot % NumParts) == reclaim_part;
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

  // Report a failure, in full only for the first few
  task automatic fail(input string msg);
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cycle, msg);
  endtask

  // ------------------------------------------------------------------
  // Writeback models, one per side
  // ------------------------------------------------------------------

  typedef struct {
    int unsigned      due;
    int unsigned      slot;
    int unsigned      reg_idx;
    bit               has_data;
    logic [BankW-1:0] bank;
    logic [RowW-1:0]  row;
    mask_t            mask;
    logic [DataW-1:0] base;
  } write_t;

  write_t writes[Sides][$];
  int unsigned credit_due[Sides][2][3][$];
  int unsigned in_pool[Sides][2][3];
  int unsigned ctrl_due[Sides][$];
  int unsigned ctrl_due_slot[Sides][$];

  // Return the earliest due credit of one kind, at most one a cycle
  function automatic logic take_credit(input int unsigned side, input int unsigned pipe,
                                       input int unsigned kind);
    int found;
    found = -1;
    for (int i = 0; i < credit_due[side][pipe][kind].size(); i++) begin
      if (credit_due[side][pipe][kind][i] <= cycle &&
          (found < 0 || credit_due[side][pipe][kind][i] < credit_due[side][pipe][kind][found])) begin
        found = i;
      end
    end
    if (found < 0) return 1'b0;
    credit_due[side][pipe][kind].delete(found);
    in_pool[side][pipe][kind]--;
    return 1'b1;
  endfunction

  // Apply due writes, release the scoreboard of the side that owns the warp, return credits
  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      int_credit[s] <= '0;
      fma_credit[s] <= '0;
    end
    if (rst_n) begin
      for (int s = 0; s < Sides; s++) begin
        for (int i = writes[s].size() - 1; i >= 0; i--) begin
          if (writes[s][i].due <= cycle) begin
            if (writes[s][i].has_data) begin
              for (int l = 0; l < WarpSize; l++) begin
                if (writes[s][i].mask[l]) begin
                  regs[s][writes[s][i].bank][writes[s][i].row][l] <= writes[s][i].base ^ l;
                end
              end
            end
            if (write_wait[writes[s][i].slot][writes[s][i].reg_idx] != 0) begin
              write_wait[writes[s][i].slot][writes[s][i].reg_idx]--;
              if (write_wait[writes[s][i].slot][writes[s][i].reg_idx] == 0) begin
                pending[writes[s][i].slot][writes[s][i].reg_idx] = 1'b0;
              end
            end
            writes[s].delete(i);
          end
        end
        for (int i = ctrl_due[s].size() - 1; i >= 0; i--) begin
          if (ctrl_due[s][i] <= cycle) begin
            if (ctrl_block[ctrl_due_slot[s][i]] != 0) ctrl_block[ctrl_due_slot[s][i]]--;
            ctrl_due[s].delete(i);
            ctrl_due_slot[s].delete(i);
          end
        end
        int_credit[s] <= '{
            ordinary: take_credit(s, 0, 0),
            reclaim: take_credit(s, 0, 1),
            drop: take_credit(s, 0, 2)
        };
        fma_credit[s] <= '{
            ordinary: take_credit(s, 1, 0),
            reclaim: take_credit(s, 1, 1),
            drop: take_credit(s, 1, 2)
        };
      end
    end
  end

  // ------------------------------------------------------------------
  // Hand-off checks of each side
  // ------------------------------------------------------------------

  // Compare one handed-off instruction with its expectation and schedule its write
  task automatic check_out(input int unsigned side, input string route, input pipe_e pipe,
                           input meta_t meta, input opcode_e opcode, input mask_t mask,
                           input warp_data_t a, input warp_data_t b, input warp_data_t c,
                           input mask_t pa, input mask_t pb, input bit has_preds,
                           input int unsigned write_due);
    longint key;
    expect_t item;
    string who;
    bit killed;
    key = key_of(side, meta.slot, meta.seq);
    who = $sformatf("side %s %s slot %0d seq %0d", side == SideA ? "A" : "B", route, meta.slot,
                    meta.seq);
    if (!outstanding.exists(key)) begin
      fail($sformatf("%s left but is not outstanding", who));
      return;
    end
    item = outstanding[key];
    outstanding.delete(key);
    left_count[side]++;
    left_trap[key] = meta.trap;
    left_route[key] = route;
    if (meta.reclaimed) reclaimed_left[pipe]++;

    // A reclaimed instruction in the collector during a flush of its partition leaves killed
    killed = 0;
    if (meta.trap == TRAP_KILLED && item.meta.trap == TRAP_NONE && item.meta.reclaimed) begin
      if (!flushing && item.flush_mark == flush_raised) begin
        fail($sformatf("%s left killed without a flush", who));
      end
      killed = 1;
      reclaimed_killed++;
      item.meta.trap = TRAP_KILLED;
    end
    if (item.pipe != pipe || meta !== item.meta || opcode !== item.opcode) begin
      fail($sformatf("%s meta %p opcode %0d, expected %p opcode %0d", who, meta, opcode,
                     item.meta, item.opcode));
    end else if (item.meta.trap != TRAP_NONE) begin
      if (mask !== '0) fail($sformatf("%s trapped with mask %h", who, mask));
    end else begin
      if (mask !== item.exec) fail($sformatf("%s mask %h, expected %h", who, mask, item.exec));
      for (int l = 0; l < WarpSize; l++) begin
        if ((item.check[0] && a[l] !== item.op[0][l]) || (item.check[1] && b[l] !== item.op[1][l]) ||
            (item.check[2] && c[l] !== item.op[2][l])) begin
          fail($sformatf("%s lane %0d operands %h %h %h, expected %h %h %h", who, l, a[l], b[l],
                         c[l], item.op[0][l], item.op[1][l], item.op[2][l]));
          break;
        end
      end
      if (has_preds && (pa !== item.pa || pb !== item.pb)) fail($sformatf("%s predicates", who));
    end

    // Write the destination a fixed time later, or release it then
    if (item.meta.wr_kind == WR_REG && opcode != OP_STG) begin
      write_t w;
      w.due = write_due;
      w.slot = meta.slot;
      w.reg_idx = meta.rd;
      w.has_data = (item.meta.trap == TRAP_NONE) && !killed;
      w.bank = item.meta.dst_bank;
      w.row = item.meta.dst_row;
      w.mask = mask;
      w.base = item.base;
      writes[side].push_back(w);
    end
  endtask

  // Assemble the halves of one pipe on one side and take a pool credit at half 0
  typedef struct {
    bit          open;
    pipe_req_t   first;
    int unsigned cycle0;
    int unsigned delay;
  } half_state_t;

  half_state_t halves[Sides][2];

  task automatic collect(input int unsigned side, input string route, input pipe_e pipe,
                         input pipe_req_t req);
    int unsigned kind;
    longint key;
    if (!req.valid) begin
      if (halves[side][pipe].open) begin
        fail($sformatf("side %0d %s: half 1 missing", side, route));
        halves[side][pipe].open = 0;
      end
      return;
    end
    if (!halves[side][pipe].open) begin
      if (req.half != 1'b0) begin
        fail($sformatf("side %0d %s: half 1 without half 0", side, route));
        return;
      end
      kind = req.meta.reclaimed;
      if (side == SideB && kind) begin
        started_at[key_of(side, req.meta.slot, req.meta.seq)] = cycle;

        // A reclaim entry of a flushed partition leaves by its drop port, never down the pipe
        if (flush_at_dispatch) begin
          fail($sformatf("side B %s: reclaimed slot %0d seq %0d sent down the pipe %0d cycles into the flush",
                         route, req.meta.slot, req.meta.seq, cycle - flush_began));
        end
      end
      in_pool[side][pipe][kind]++;
      if (in_pool[side][pipe][kind] > (kind ? ReclaimPoolEntries : PoolEntries)) begin
        fail($sformatf("side %0d %s: half 0 of slot %0d seq %0d sent without a %s pool credit",
                       side, route, req.meta.slot, req.meta.seq, kind ? "reclaim" : "ordinary"));
      end
      key = key_of(side, req.meta.slot, req.meta.seq);
      halves[side][pipe].delay = outstanding.exists(key) ? outstanding[key].delay : 8;
      credit_due[side][pipe][kind].push_back(cycle + halves[side][pipe].delay);
      halves[side][pipe].first = req;
      halves[side][pipe].cycle0 = cycle;
      halves[side][pipe].open = 1;
    end else begin
      warp_data_t a, b, c;
      mask_t mask, pa, pb;
      halves[side][pipe].open = 0;
      if (req.half != 1'b1 || req.meta !== halves[side][pipe].first.meta) begin
        fail($sformatf("side %0d %s: halves of slot %0d seq %0d differ", side, route,
                       req.meta.slot, req.meta.seq));
      end
      for (int l = 0; l < HalfLanes; l++) begin
        a[l] = halves[side][pipe].first.a[l];
        a[l+HalfLanes] = req.a[l];
        b[l] = halves[side][pipe].first.b[l];
        b[l+HalfLanes] = req.b[l];
        c[l] = halves[side][pipe].first.c[l];
        c[l+HalfLanes] = req.c[l];
        mask[l] = halves[side][pipe].first.mask[l];
        mask[l+HalfLanes] = req.mask[l];
        pa[l] = halves[side][pipe].first.pa[l];
        pa[l+HalfLanes] = req.pa[l];
        pb[l] = halves[side][pipe].first.pb[l];
        pb[l+HalfLanes] = req.pb[l];
      end
      check_out(side, route, pipe, req.meta, req.opcode, mask, a, b, c, pa, pb, 1'b1,
                halves[side][pipe].cycle0 + halves[side][pipe].delay);
    end
  endtask

  // Take a killed reclaimed instruction from a drop port into the drop entry of the pool
  task automatic take_drop(input int unsigned side, input string route, input pipe_e pipe,
                           input pipe_drop_t drop);
    longint key;
    int unsigned delay;
    if (!drop.valid) return;
    key = key_of(side, drop.meta.slot, drop.meta.seq);
    if (side == SideA) begin
      fail($sformatf("side A %s: slot %0d seq %0d dropped", route, drop.meta.slot, drop.meta.seq));
      return;
    end
    if (!drop.meta.reclaimed || (drop.meta.trap != TRAP_KILLED && drop.meta.trap != TRAP_FAULT)) begin
      fail($sformatf("side B %s: slot %0d seq %0d dropped with reclaimed %0b trap %s", route,
                     drop.meta.slot, drop.meta.seq, drop.meta.reclaimed, drop.meta.trap.name()));
    end
    if (!flush_at_dispatch) begin
      fail($sformatf("side B %s: slot %0d seq %0d dropped without a flush in the cycle before",
                     route, drop.meta.slot, drop.meta.seq));
    end
    if (!part_busy[side][drop.meta.part]) begin
      fail($sformatf("side B %s: slot %0d seq %0d dropped while part_busy_o[%0d] is low", route,
                     drop.meta.slot, drop.meta.seq, drop.meta.part));
    end
    in_pool[side][pipe][2]++;
    if (in_pool[side][pipe][2] > DropPoolEntries) begin
      fail($sformatf("side B %s: slot %0d seq %0d dropped without a drop credit", route,
                     drop.meta.slot, drop.meta.seq));
    end
    delay = outstanding.exists(key) ? outstanding[key].delay : round_delay;
    credit_due[side][pipe][2].push_back(cycle + delay);
    dropped_at[key] = cycle;
    drops_seen[pipe]++;
    check_out(side, route, pipe, drop.meta, outstanding.exists(key) ? outstanding[key].opcode : OP_NOP,
              '0, '0, '0, '0, '0, '0, 1'b0, cycle + delay);
  endtask

  // Take the memory and control hand-offs of one side
  task automatic take_mem_ctrl(input int unsigned side);
    longint key;
    if (mem_in[side].valid) begin
      key = key_of(side, mem_in[side].meta.slot, mem_in[side].meta.seq);
      check_out(side, "mem", PIPE_MEM, mem_in[side].meta, mem_in[side].opcode, mem_in[side].mask,
                mem_in[side].addr, mem_in[side].data, '0, '0, '0, 1'b0,
                cycle + (outstanding.exists(key) ? outstanding[key].delay : 8));
    end
    if (ctrl_in[side].valid) begin
      check_out(side, "ctrl", PIPE_CTRL, ctrl_in[side].meta, ctrl_in[side].opcode,
                ctrl_in[side].exec, '0, '0, '0, '0, '0, 1'b0, cycle);
      ctrl_due[side].push_back(cycle + CtrlResolve);
      ctrl_due_slot[side].push_back(ctrl_in[side].meta.slot);
    end
  endtask

  // ------------------------------------------------------------------
  // Lockstep comparison of every in-budget output
  // ------------------------------------------------------------------

  int unsigned mismatches[string];
  int unsigned first_mismatch = 0;
  int unsigned reclaimed_halves = 0;
  int unsigned reclaimed_reads = 0;
  int unsigned reclaimed_near_in_budget = 0;
  int unsigned compared_events = 0;
  bit int_b_prev = 0;
  bit fma_b_prev = 0;

  task automatic mismatch(input string what, input string msg);
    if (!mismatches.exists(what)) mismatches[what] = 0;
    mismatches[what]++;
    if (first_mismatch == 0) first_mismatch = cycle;
    fail(msg);
  endtask

  task automatic compare_pipe(input string route, input pipe_req_t a, input pipe_req_t b);
    bit b_in;
    b_in = b.valid && !b.meta.reclaimed;
    if (a.valid && a.meta.reclaimed) mismatch(route, $sformatf("%s: side A sent a reclaimed half", route));
    if (b.valid && b.meta.reclaimed) begin
      reclaimed_halves++;
      if (a.valid) begin
        mismatch({route, " slot"}, $sformatf(
                 "%s: reclaimed half %0d of slot %0d seq %0d sent where side A sent half %0d of slot %0d seq %0d",
                 route, b.half, b.meta.slot, b.meta.seq, a.half, a.meta.slot, a.meta.seq));
      end
    end else if (a.valid || b_in) begin
      compared_events++;
      if (a !== b) begin
        mismatch(route, $sformatf(
                 "%s: side A half %0d of slot %0d seq %0d (valid %0b), side B half %0d of slot %0d seq %0d (valid %0b)",
                 route, a.half, a.meta.slot, a.meta.seq, a.valid, b.half, b.meta.slot, b.meta.seq,
                 b.valid));
      end
    end
  endtask

  task automatic compare_outputs();
    bit int_b_now, fma_b_now;
    compare_pipe("int_req_o", int_req[SideA], int_req[SideB]);
    compare_pipe("fma_req_o", fma_req[SideA], fma_req[SideB]);

    // Note reclaimed halves sent next to an in-budget half, where a conflict could arise
    int_b_now = int_req[SideB].valid && int_req[SideB].meta.reclaimed;
    fma_b_now = fma_req[SideB].valid && fma_req[SideB].meta.reclaimed;
    if ((int_b_prev && int_req[SideA].valid) || (fma_b_prev && fma_req[SideA].valid)) begin
      reclaimed_near_in_budget++;
    end
    int_b_prev = int_b_now;
    fma_b_prev = fma_b_now;

    // Bank reads of partition reclaim_part are side B's reclaimed reads
    for (int b = 0; b < NumBanks; b++) begin
      bit b_reclaimed;
      b_reclaimed = rf_rd_req[SideB][b].valid && rf_rd_req[SideB][b].part == part_t'(reclaim_part);
      if (b_reclaimed) reclaimed_reads++;
      if (rf_rd_req[SideA][b].valid || (rf_rd_req[SideB][b].valid && !b_reclaimed)) begin
        compared_events++;
        if (rf_rd_req[SideA][b] !== rf_rd_req[SideB][b]) begin
          mismatch("rf_rd_req_o", $sformatf(
                   "rf_rd_req_o[%0d]: side A valid %0b row %0d part %0d, side B valid %0b row %0d part %0d",
                   b, rf_rd_req[SideA][b].valid, rf_rd_req[SideA][b].row,
                   rf_rd_req[SideA][b].part, rf_rd_req[SideB][b].valid, rf_rd_req[SideB][b].row,
                   rf_rd_req[SideB][b].part));
        end
      end
    end

    if (mem_in[SideA].valid || (mem_in[SideB].valid && !mem_in[SideB].meta.reclaimed)) begin
      compared_events++;
      if (mem_in[SideA] !== mem_in[SideB]) begin
        mismatch("mem_in_o", $sformatf(
                 "mem_in_o: side A slot %0d seq %0d (valid %0b), side B slot %0d seq %0d (valid %0b)",
                 mem_in[SideA].meta.slot, mem_in[SideA].meta.seq, mem_in[SideA].valid,
                 mem_in[SideB].meta.slot, mem_in[SideB].meta.seq, mem_in[SideB].valid));
      end
    end
    if (ctrl_in[SideA].valid || (ctrl_in[SideB].valid && !ctrl_in[SideB].meta.reclaimed)) begin
      compared_events++;
      if (ctrl_in[SideA] !== ctrl_in[SideB]) begin
        mismatch("ctrl_in_o", $sformatf(
                 "ctrl_in_o: side A slot %0d seq %0d (valid %0b), side B slot %0d seq %0d (valid %0b)",
                 ctrl_in[SideA].meta.slot, ctrl_in[SideA].meta.seq, ctrl_in[SideA].valid,
                 ctrl_in[SideB].meta.slot, ctrl_in[SideB].meta.seq, ctrl_in[SideB].valid));
      end
    end

    // Ordinary units, with the partition of busy units only
    if (cu_busy[SideA] !== cu_busy[SideB]) begin
      mismatch("cu_busy_o", $sformatf("cu_busy_o: side A %b, side B %b", cu_busy[SideA],
                                      cu_busy[SideB]));
    end else begin
      for (int u = 0; u < NumCu; u++) begin
        if (cu_busy[SideA][u] && cu_part[SideA][u] !== cu_part[SideB][u]) begin
          mismatch("cu_part_o", $sformatf("cu_part_o[%0d]: side A %0d, side B %0d", u,
                                          cu_part[SideA][u], cu_part[SideB][u]));
        end
      end
    end
    if (cu_reclaim_busy[SideA] !== 1'b0) begin
      mismatch("cu_reclaim_busy_o", "cu_reclaim_busy_o set on side A, which has no reclaimed issue");
    end

    for (int p = 0; p < NumParts; p++) begin
      if (p != reclaim_part && part_busy[SideA][p] !== part_busy[SideB][p]) begin
        mismatch("part_busy_o", $sformatf("part_busy_o[%0d]: side A %0b, side B %0b", p,
                                          part_busy[SideA][p], part_busy[SideB][p]));
      end
    end

    if (region_fault[SideA].valid ||
        (region_fault[SideB].valid && region_fault[SideB].part != part_t'(reclaim_part))) begin
      compared_events++;
      if (region_fault[SideA] !== region_fault[SideB]) begin
        mismatch("region_fault_o", $sformatf("region_fault_o: side A %p, side B %p",
                                             region_fault[SideA], region_fault[SideB]));
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Ordered comparison of in-budget halves in the flush and budget phases
  // ------------------------------------------------------------------

  typedef struct {
    int unsigned at;
    pipe_req_t   req;
  } sent_t;

  sent_t sent_a[2][$];
  sent_t sent_b[2][$];
  int unsigned turns_a[2][$];
  int unsigned round_lag[2];
  int unsigned worst_lag[2];
  int unsigned round_busy[2];
  int unsigned compared_halves = 0;

  // Halves that side B sends out of side A's order or later than the turn bound allows. The
  // ordinary places choose by rank, so a half that side B sends late can be passed by better-ranked
  // halves that side A sent after it. These are counted and reported without failing the run.
  int unsigned order_late = 0;
  int unsigned order_swapped = 0;
  int unsigned worst_half_lag = 0;
  string first_order_case = "";

  function automatic bit same_half(input pipe_req_t x, input pipe_req_t y);
    return x.meta.slot == y.meta.slot && x.meta.seq == y.meta.seq && x.half == y.half;
  endfunction

  // Find a half in the other side's unmatched list, compare it and note its lag
  task automatic match_half(input string route, input int unsigned pipe, input bit from_b,
                            input pipe_req_t req);
    sent_t other;
    int found;
    int lag;
    found = -1;
    if (from_b) begin
      foreach (sent_a[pipe][i]) if (found < 0 && same_half(sent_a[pipe][i].req, req)) found = i;
    end else begin
      foreach (sent_b[pipe][i]) if (found < 0 && same_half(sent_b[pipe][i].req, req)) found = i;
    end
    if (found < 0) begin
      if (from_b) sent_b[pipe].push_back('{at: cycle, req: req});
      else sent_a[pipe].push_back('{at: cycle, req: req});
      return;
    end
    if (from_b) begin
      other = sent_a[pipe][found];
      sent_a[pipe].delete(found);
      lag = int'(cycle) - int'(other.at);
    end else begin
      other = sent_b[pipe][found];
      sent_b[pipe].delete(found);
      lag = int'(other.at) - int'(cycle);
    end
    compared_halves++;
    if (other.req !== req) begin
      fail($sformatf("%s: half %0d of slot %0d seq %0d differs between side A and side B", route,
                     req.half, req.meta.slot, req.meta.seq));
    end
    if (lag > int'(worst_half_lag)) worst_half_lag = lag;
    if (found != 0 || lag != 0) begin
      if (found != 0) order_swapped++;
      else order_late++;
      if (first_order_case == "") begin
        first_order_case = $sformatf("%s half %0d of slot %0d seq %0d at cycle %0d, %0d cycles after side A, %0d halves of side A still unmatched ahead of it",
                                     route, req.half, req.meta.slot, req.meta.seq, cycle, lag, found);
      end
    end
  endtask

  // Judge the pipe's turns in order, and each in-budget half against side A
  task automatic follow_pipe(input string route, input int unsigned pipe, input pipe_req_t a,
                             input pipe_req_t b);
    int unsigned lag;
    if (a.valid) begin
      round_busy[pipe]++;
      if (a.meta.reclaimed) begin
        fail($sformatf("%s: side A sent a reclaimed half", route));
      end else begin
        turns_a[pipe].push_back(cycle);
        match_half(route, pipe, 0, a);
      end
    end
    if (!b.valid || b.meta.reclaimed) return;

    // Note how late the n-th in-budget half of side B goes out after side A's n-th
    if (turns_a[pipe].size() != 0) begin
      lag = cycle - turns_a[pipe].pop_front();
      if (lag > round_lag[pipe]) round_lag[pipe] = lag;
      if (lag > worst_lag[pipe]) worst_lag[pipe] = lag;
    end
    match_half(route, pipe, 1, b);
  endtask

  // Hand-off cycles of side A, from the lowest free unit that each issue takes and the fall of
  // its busy bit in the cycle after the hand-off
  longint unit_a_key[NumCu];
  int unsigned handoff_a[longint];
  logic [NumCu-1:0] busy_a_before = '0;

  always @(posedge clk) begin
    #0.5;
    for (int u = 0; u < NumCu; u++) begin
      if (busy_a_before[u] && !cu_busy[SideA][u] && unit_a_key[u] >= 0) begin
        handoff_a[unit_a_key[u]] = cycle - 1;
        unit_a_key[u] = -1;
      end
    end
    busy_a_before = cu_busy[SideA];
  end

  // In a budget round, decide whether the in-budget outputs stay comparable cycle for cycle. Once
  // the reclaiming partition is in budget again its place entry may start in a cycle k in which
  // every valid ordinary entry ranks below it, and an entry pushed in k is not yet valid. An
  // entry of any partition pushed in k can therefore lose a turn to it. In a round whose in-budget
  // traffic ranks above the reclaiming partition this is the only allowed difference, and it shows
  // as side A's half 0 of such an entry beside side B's reclaimed half. In a mixed round the start
  // may also pass lower-ranked entries, so exact comparison ends at the first reclaimed half 0.
  bit exact = 1;
  bit budget_raised = 0;
  bit mixed_round = 0;
  int unsigned rounds_cut_push = 0;
  int unsigned rounds_cut_mixed = 0;
  string first_cut = "";

  task automatic end_exact(input string why);
    exact = 0;
    if (first_cut == "") first_cut = why;
    for (int p = 0; p < 2; p++) begin
      sent_a[p].delete();
      sent_b[p].delete();
      turns_a[p].delete();
    end
  endtask

  task automatic check_budget_cut();
    pipe_req_t a, b;
    int unsigned chosen;
    longint key;
    if (!budget_raised) return;
    for (int p = 0; p < 2; p++) begin
      a = (p == PIPE_INT) ? int_req[SideA] : fma_req[SideA];
      b = (p == PIPE_INT) ? int_req[SideB] : fma_req[SideB];
      if (!(b.valid && b.meta.reclaimed)) continue;
      if (mixed_round) begin
        if (!b.half) begin
          rounds_cut_mixed++;
          end_exact($sformatf("mixed round: reclaim entry of pipe %0d started in cycle %0d", p,
                              cycle - 1));
          return;
        end
        continue;
      end
      if (!a.valid || a.half) continue;
      chosen = b.half ? cycle - 2 : cycle - 1;
      key = key_of(SideA, a.meta.slot, a.meta.seq);
      if (handoff_a.exists(key) && handoff_a[key] == chosen) begin
        rounds_cut_push++;
        end_exact($sformatf("slot %0d seq %0d of partition %0d pushed into staging queue %0d in cycle %0d, in which the reclaim entry started",
                            a.meta.slot, a.meta.seq, a.meta.part, p, chosen));
        return;
      end
    end
  endtask

  // Follow the reclaimed instruction from the reclaim unit into a reclaim place of side B
  task automatic track_reclaim();
    if (unit_valid && (started_at.exists(unit_key) || dropped_at.exists(unit_key))) begin
      unit_valid = 0;
    end else if (unit_valid && cycle >= unit_since + 2 && !cu_reclaim_busy[SideB]) begin
      unit_valid = 0;
      if (unit_pipe == PIPE_INT || unit_pipe == PIPE_FMA) begin
        place_valid[unit_pipe] = 1;
        place_key[unit_pipe] = unit_key;
        place_since[unit_pipe] = cycle;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (place_valid[p] && (started_at.exists(place_key[p]) || dropped_at.exists(place_key[p]))) begin
        place_valid[p] = 0;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < Sides; s++) region_seen[s] += region_fault[s].valid;
      if (phase == PhaseBudget && exact) check_budget_cut();
      if (phase != PhaseBudget || exact) begin
        compare_outputs();
      end else begin
        follow_pipe("int_req_o", PIPE_INT, int_req[SideA], int_req[SideB]);
        follow_pipe("fma_req_o", PIPE_FMA, fma_req[SideA], fma_req[SideB]);
        if (cu_reclaim_busy[SideA] !== 1'b0) fail("cu_reclaim_busy_o set on side A");
      end
      for (int s = 0; s < Sides; s++) begin
        collect(s, "int", PIPE_INT, int_req[s]);
        collect(s, "fma", PIPE_FMA, fma_req[s]);
        take_drop(s, "int drop", PIPE_INT, int_drop[s]);
        take_drop(s, "fma drop", PIPE_FMA, fma_drop[s]);
        take_mem_ctrl(s);
      end
      track_reclaim();
    end
  end

  // ------------------------------------------------------------------
  // Issue
  // ------------------------------------------------------------------

  typedef enum int {
    K_IADD,
    K_IADDI,
    K_IMAD,
    K_MOVI,
    K_S2R,
    K_SEL,
    K_ISETP,
    K_FFMA,
    K_FADD,
    K_LDG,
    K_STG,
    K_BRA,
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
      default: begin
        d.opcode  = OP_NOP;
        d.wr_kind = WR_NONE;
      end
    endcase
    return d;
  endfunction

  typedef enum int {
    AnyKind,
    IntKind,
    FmaKind,
    IntFmaKind
  } kinds_e;

  kinds_e in_budget_kinds = AnyKind;
  kinds_e reclaim_kinds = AnyKind;

  function automatic bit kind_fits(input kind_e kind, input kinds_e kinds);
    bit fma;
    fma = (kind == K_FFMA || kind == K_FADD);
    case (kinds)
      IntKind: return kind <= K_ISETP;
      FmaKind: return fma;
      IntFmaKind: return kind <= K_ISETP || fma;
      default: return 1;
    endcase
  endfunction

  // Draw a kind: mostly INT and FMA, then memory and control
  function automatic kind_e draw_kind(input kinds_e kinds);
    kind_e kind;
    do kind = draw_one_kind(); while (!kind_fits(kind, kinds));
    return kind;
  endfunction

  function automatic kind_e draw_one_kind();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 12) return K_IADD;
    if (pick < 20) return K_IADDI;
    if (pick < 28) return K_IMAD;
    if (pick < 33) return K_MOVI;
    if (pick < 36) return K_S2R;
    if (pick < 40) return K_SEL;
    if (pick < 44) return K_ISETP;
    if (pick < 62) return K_FFMA;
    if (pick < 76) return K_FADD;
    if (pick < 85) return K_LDG;
    if (pick < 91) return K_STG;
    if (pick < 96) return K_BRA;
    return K_NOP;
  endfunction

  function automatic bit hazard_free(input int unsigned slot, input dec_t d);
    if (d.reads_a && pending[slot][d.ra]) return 0;
    if (d.reads_b && pending[slot][d.rb]) return 0;
    if (d.reads_c && pending[slot][d.rc]) return 0;
    if (d.wr_kind == WR_REG && pending[slot][d.rd]) return 0;
    return 1;
  endfunction

  function automatic int unsigned units_held(input int unsigned side, input int unsigned part);
    int unsigned count;
    count = 0;
    for (int u = 0; u < NumCu; u++) begin
      if (cu_busy[side][u] && cu_part[side][u] == part_t'(part)) count++;
    end
    return count;
  endfunction

  // Work out what one side must hand off for an issue, from that side's register model
  function automatic expect_t build_expect(input int unsigned side, input issue_t iss,
                                           input int unsigned delay, input logic [DataW-1:0] base);
    expect_t item;
    int unsigned slot, part;
    int unsigned reg_of[3];
    bit reads[3];
    bit region_bad;
    mask_t guard;
    logic [DataW-1:0] special;
    dec_t d;
    d = iss.inst;
    slot = iss.slot;
    part = iss.part;
    item.pipe = d.pipe;
    item.opcode = d.opcode;
    item.delay = delay;
    item.base = base;
    item.flush_mark = flush_raised;
    item.meta = '0;
    item.meta.slot = iss.slot;
    item.meta.part = iss.part;
    item.meta.seq = iss.seq;
    item.meta.pc = d.pc;
    item.meta.reclaimed = iss.reclaimed;
    item.meta.win = iss.win;
    item.meta.wr_kind = d.wr_kind;
    item.meta.rd = d.rd;
    item.meta.dst_bank = bank_of(slot, d.rd);
    item.meta.dst_row = row_of(slot, d.rd);
    item.meta.trap = TRAP_NONE;
    guard = d.guard_en ? (preds[slot][d.guard_pred] ^ {WarpSize{d.guard_neg}}) : '1;
    item.exec = iss.active & guard;
    item.pa = preds[slot][d.pa];
    item.pb = preds[slot][d.pb];
    reg_of = '{d.ra, d.rb, d.rc};
    reads = '{d.reads_a, d.reads_b, d.reads_c};
    region_bad = 0;
    item.check = '0;
    for (int k = 0; k < 3; k++) begin
      if (reads[k]) begin
        if (!in_region(part, row_of(slot, reg_of[k]))) region_bad = 1;
        item.check[k] = 1;
        for (int l = 0; l < WarpSize; l++) begin
          item.op[k][l] = regs[side][bank_of(slot, reg_of[k])][row_of(slot, reg_of[k])][l];
        end
      end
    end
    if (d.wr_kind == WR_REG && !in_region(part, item.meta.dst_row)) region_bad = 1;
    if (region_bad) item.meta.trap = TRAP_FAULT;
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
        item.op[1][l] = (d.opcode == OP_S2R) ? ((d.func == 3'd0) ? 32'(l) : special) : d.imm;
      end
    end
    return item;
  endfunction

  // Drive one issue into side A and B, or a reclaimed one into side B alone
  task automatic do_issue(input int unsigned slot, input dec_t d, input bit reclaimed);
    issue_t iss;
    int unsigned delay;
    logic [DataW-1:0] base;
    d.pc = 32'(slot * 4096 + int'(next_seq[slot]) * 8);
    iss = '0;
    iss.valid = 1'b1;
    iss.slot = slot_t'(slot);
    iss.part = part_t'(slot % NumParts);
    iss.seq = next_seq[slot];
    iss.reclaimed = reclaimed;
    iss.win = win_t'($urandom());
    iss.active = ($urandom_range(0, 2) == 0) ? mask_t'($urandom()) : '1;
    iss.inst = d;
    delay = (fixed_delay != 0) ? fixed_delay : (phase == PhaseLockstep) ? $urandom_range(8, MaxDrawnDelay) : round_delay;
    base = $urandom();
    if (!reclaimed) begin
      for (int u = 0; u < NumCu; u++) begin
        if (!cu_busy[SideA][u]) begin
          unit_a_key[u] = key_of(SideA, iss.slot, iss.seq);
          break;
        end
      end
    end
    for (int s = 0; s < Sides; s++) begin
      if (!reclaimed || s == SideB) begin
        expect_t item;
        item = build_expect(s, iss, delay, base);
        if (item.meta.trap == TRAP_FAULT) region_expected[s]++;
        outstanding[key_of(s, iss.slot, iss.seq)] = item;
        issue[s] = iss;
      end
    end
    if (d.wr_kind == WR_REG && d.opcode != OP_STG) begin
      pending[slot][d.rd] = 1'b1;
      write_wait[slot][d.rd] = reclaimed ? 1 : Sides;
    end
    if (d.pipe == PIPE_CTRL) ctrl_block[slot] = reclaimed ? 1 : Sides;
    if (reclaimed) begin
      unit_valid = 1;
      unit_key = key_of(SideB, slot, iss.seq);
      unit_pipe = d.pipe;
      unit_since = cycle;
    end
    last_dst[slot] = d.rd;
    next_seq[slot]++;
    if (reclaimed) issued_reclaimed++;
    else issued_in_budget++;
  endtask

  // Pick a hazard-free instruction for a warp of the given class. Sources lean on the warp's last
  // destination, so most warps run dependent chains that any delay would stretch.
  function automatic bit pick(input bit reclaimed, input kinds_e kinds, output int unsigned slot,
                              output dec_t d);
    int unsigned regs_pick[4];
    int unsigned part;
    for (int tries = 0; tries < 8; tries++) begin
      do begin
        part = $urandom_range(0, NumParts - 1);
      end while ((part == reclaim_part) != reclaimed);
      slot = part + NumParts * $urandom_range(0, WarpsPerPart - 1);
      if (ctrl_block[slot] != 0) continue;
      if (!reclaimed && !part_allowed[part]) continue;
      if (!reclaimed && (cu_busy[SideA] == '1 || cu_busy[SideB] == '1 ||
                         units_held(SideA, part) >= MaxUnitsPerPart ||
                         units_held(SideB, part) >= MaxUnitsPerPart)) begin
        continue;
      end
      for (int i = 0; i < 4; i++) regs_pick[i] = $urandom_range(0, WarpRegs - 1);
      if ($urandom_range(0, 9) < 6) regs_pick[1] = last_dst[slot];
      if ($urandom_range(0, 9) < 3) regs_pick[2] = last_dst[slot];
      if ($urandom_range(0, 299) == 0) regs_pick[1] = 56 + $urandom_range(0, 7);
      d = make_inst(draw_kind(kinds), regs_pick[0], regs_pick[1], regs_pick[2], regs_pick[3]);
      if (hazard_free(slot, d)) return 1;
    end
    return 0;
  endfunction

  bit stream_on = 0;
  bit reclaim_on = 0;
  bit part_allowed[NumParts] = '{1, 1, 1, 1};
  int unsigned phase_percent = 0;
  int unsigned idle_cycles = 0;
  int unsigned reclaim_refused_busy = 0;

  // Decide the issue of each cycle: in-budget first, a reclaimed one only in a cycle without it
  // and only while the reclaim unit is free. In the lockstep phase the in-budget rate changes every
  // 128 cycles between the run's rate, a third of it and 95%, so that both dense and sparse
  // stretches occur. The later phases keep the INT and FMA pipes busy.
  always @(posedge clk) begin
    int unsigned slot;
    int unsigned percent;
    dec_t d;
    bit issued;
    #1;
    issue[SideA] = '0;
    issue[SideB] = '0;
    issued = 0;
    if (rst_n && cycle % 128 == 0) begin
      case ($urandom_range(0, 2))
        0: phase_percent = issue_percent;
        1: phase_percent = issue_percent / 3;
        default: phase_percent = 95;
      endcase
    end
    percent = (phase == PhaseLockstep) ? phase_percent : DensePercent;
    if (rst_n && stream_on && $urandom_range(0, 99) < percent) begin
      if (pick(0, in_budget_kinds, slot, d)) begin
        do_issue(slot, d, 0);
        issued = 1;
      end
    end
    if (rst_n && !issued) begin
      idle_cycles++;
      if (reclaim_on && cu_reclaim_busy[SideB]) reclaim_refused_busy++;
      if (reclaim_on && !flushing && !cu_reclaim_busy[SideB] && pick(1, reclaim_kinds, slot, d)) begin
        do_issue(slot, d, 1);
      end
    end
  end

  // Change the rank now and then, the reclaiming partition out of budget unless a budget round
  // turns it on. The later phases change it only between rounds, because a half that side B sends
  // late would otherwise be ranked against its neighbour under another order.
  bit rank_frozen = 0;

  always @(posedge clk) begin
    if (rst_n && !rank_frozen && cycle % 64 == 0) begin
      int unsigned order[NumParts];
      order = '{0, 1, 2, 3};
      order.shuffle();
      for (int p = 0; p < NumParts; p++) begin
        rank.pos[order[p]] <= PartW'(p);
        rank.in_budget[p] <= (p != reclaim_part) || reclaim_in_budget;
      end
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "tb_ksc_cu_reclaim: watchdog expired at cycle %0d, %0d issued, %0d outstanding",
             cycle, issued_in_budget + issued_reclaimed, outstanding.size());
    end
  end

  // ------------------------------------------------------------------
  // Flush and budget rounds
  // ------------------------------------------------------------------

  // Flush bounds, counted from the cycle f in which part_flush_i rises. The collector's flush is set
  // from f + 1. A place entry whose half 0 was chosen in f sends half 1 in f + 2, which part_busy_o
  // covers for the FMA pipe's stages, so the bit falls by f + 3 + FmaStages. Every other place
  // entry is chosen for its drop port in f + 1 and leaves its drop register in f + 2.
  // An instruction in the reclaim unit then waits for the drop credit of its pipe: the writeback
  // model pulses it in f + 3 + delay, the collector can use it a cycle later, in-budget pushes can
  // take the route for up to three cycles running, and the drop leaves its register in the cycle
  // after the hand-off.
  localparam int unsigned FlushBound = 3 + FmaStages;
  localparam int unsigned UnitBound = 3 + 1 + 3 + 1 + 1;
  localparam int unsigned BudgetStreamCycles = 120;
  localparam int unsigned BudgetWaitCycles = 400;
  localparam int unsigned MixedRounds = 2;

  int unsigned rounds_held = 0;
  int unsigned rounds_with_unit = 0;
  int unsigned budget_starts = 0;
  int unsigned places_dropped = 0;
  int unsigned places_started_early = 0;
  int unsigned units_dropped = 0;

  function automatic int unsigned outstanding_of(input int unsigned side);
    int unsigned count;
    count = 0;
    foreach (outstanding[key]) begin
      if (key / 64'h1_0000_0000 == side) count++;
    end
    return count;
  endfunction

  // Let both sides run dry and check that everything left
  task automatic drain(input string what);
    int unsigned start;
    start = cycle;
    while ((outstanding.size() != 0 || writes[SideA].size() != 0 || writes[SideB].size() != 0 ||
            part_busy[SideA] != '0 || part_busy[SideB] != '0) && cycle - start < DrainCycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    #3;
    if (outstanding.size() != 0) begin
      fail($sformatf("%s: %0d instructions of side A and %0d of side B never left", what,
                     outstanding_of(SideA), outstanding_of(SideB)));
      foreach (outstanding[key]) begin
        if (outstanding[key].meta.reclaimed) begin
          $display("  reclaimed slot %0d seq %0d never left", outstanding[key].meta.slot,
                   outstanding[key].meta.seq);
        end
      end
    end
    if (cu_busy[SideA] != '0 || cu_busy[SideB] != '0 || cu_reclaim_busy[SideB] != 1'b0) begin
      fail($sformatf("%s: busy after drain, side A %b, side B %b, reclaim unit %b", what,
                     cu_busy[SideA], cu_busy[SideB], cu_reclaim_busy[SideB]));
    end
    for (int p = 0; p < 2; p++) begin
      if (sent_a[p].size() != 0 || sent_b[p].size() != 0 || turns_a[p].size() != 0) begin
        fail($sformatf("%s: on %s side B never sent %0d in-budget halves of side A and sent %0d that side A did not",
                       what, p == PIPE_INT ? "int_req_o" : "fma_req_o", sent_a[p].size(),
                       sent_b[p].size()));
        sent_a[p].delete();
        sent_b[p].delete();
        turns_a[p].delete();
      end
    end
  endtask

  // Fill both reclaim places of side B behind the in-budget stream, and the reclaim unit too when
  // asked, until the reclaim credits of both pipes have been home for two cycles
  task automatic hold_places(input bit with_unit, output bit ready);
    int unsigned credit_home;
    int unsigned stream_since;
    ready = 0;
    credit_home = 0;
    stream_since = cycle;
    for (int unsigned waited = 0; waited < HoldCycles; waited++) begin
      @(posedge clk);
      #3;
      reclaim_on = 0;
      if (in_pool[SideB][PIPE_INT][1] == 0 && in_pool[SideB][PIPE_FMA][1] == 0 &&
          in_pool[SideB][PIPE_INT][2] == 0 && in_pool[SideB][PIPE_FMA][2] == 0) begin
        credit_home++;
      end else begin
        credit_home = 0;
      end
      if (stream_on && cycle >= stream_since + WarmCycles / 2 && place_valid[PIPE_INT] &&
          place_valid[PIPE_FMA] && credit_home >= 2 &&
          (!with_unit || (unit_valid && cycle > unit_since + 1 && cu_reclaim_busy[SideB]))) begin
        ready = 1;
        return;
      end

      // Pause the stream while the reclaim unit waits behind a held place and the other place is
      // empty, because neither can move while the pipes stay busy
      if (stream_on && unit_valid && cycle > unit_since + WarmCycles &&
          !(place_valid[PIPE_INT] && place_valid[PIPE_FMA])) begin
        stream_on = 0;
      end else if (!stream_on && !unit_valid) begin
        stream_on = 1;
        stream_since = cycle;
      end

      // Ask for the instruction that is still missing
      if (!unit_valid && !cu_reclaim_busy[SideB]) begin
        if (!place_valid[PIPE_INT]) begin
          reclaim_kinds = IntKind;
          reclaim_on = 1;
        end else if (!place_valid[PIPE_FMA]) begin
          reclaim_kinds = FmaKind;
          reclaim_on = 1;
        end else if (with_unit) begin
          reclaim_kinds = IntFmaKind;
          reclaim_on = 1;
        end
      end
    end
  endtask

  // Flush the reclaiming partition with both places held and judge how soon the flush finishes
  task automatic flush_round(input int unsigned round, input bit with_unit);
    int unsigned raised, bound, finish;
    int unsigned held[2];
    longint keys[2];
    longint held_unit_key;
    string leave_at[2];
    for (int p = 0; p < 2; p++) begin
      keys[p] = place_key[p];
      held[p] = cycle - place_since[p];
    end
    held_unit_key = with_unit ? unit_key : -1;
    bound = with_unit ? UnitBound + round_delay : FlushBound;

    // Raise the flush
    raised = cycle;
    flushing = 1;
    flush_raised++;
    flush_began = raised;
    part_flush[reclaim_part] = 1'b1;

    // Wait for part_busy_o to fall, at most the bound
    finish = 0;
    while (finish == 0) begin
      @(posedge clk);
      #3;
      if (!part_busy[SideB][reclaim_part]) begin
        finish = cycle;
      end else if (cycle >= raised + bound) begin
        fail($sformatf("flush round %0d: part_busy_o[%0d] of side B still set %0d cycles after the flush",
                       round, reclaim_part, cycle - raised));
        $fatal(1, "tb_ksc_cu_reclaim: FAIL, the flush of partition %0d did not finish within %0d cycles",
               reclaim_part, bound);
      end
    end
    if (finish - raised > longest_flush) longest_flush = finish - raised;

    // Each place entry either started before the collector saw the flush or dropped at once
    for (int p = 0; p < 2; p++) begin
      if (started_at.exists(keys[p]) && started_at[keys[p]] <= raised + 1) begin
        leave_at[p] = $sformatf("sent down the pipe at flush + %0d", started_at[keys[p]] - raised);
        places_started_early++;
      end else if (dropped_at.exists(keys[p])) begin
        leave_at[p] = $sformatf("dropped at flush + %0d", dropped_at[keys[p]] - raised);
        if (dropped_at[keys[p]] != raised + 2) begin
          fail($sformatf("flush round %0d: the reclaim place of pipe %0d dropped at flush + %0d, expected flush + 2",
                         round, p, dropped_at[keys[p]] - raised));
        end
        places_dropped++;
      end else begin
        leave_at[p] = "still held";
        fail($sformatf("flush round %0d: the reclaim place of pipe %0d neither sent nor dropped its entry",
                       round, p));
      end
      if (left_trap.exists(keys[p]) && dropped_at.exists(keys[p]) &&
          left_trap[keys[p]] != TRAP_KILLED && left_trap[keys[p]] != TRAP_FAULT) begin
        fail($sformatf("flush round %0d: the reclaim place entry of pipe %0d left with %s", round, p,
                       left_trap[keys[p]].name()));
      end
    end

    // The reclaim unit's instruction goes straight to its drop port, killed
    if (held_unit_key >= 0) begin
      if (!left_route.exists(held_unit_key)) begin
        fail($sformatf("flush round %0d: the reclaim unit's instruction never left", round));
      end else if ((left_route[held_unit_key] != "int drop" && left_route[held_unit_key] != "fma drop") ||
                   (left_trap[held_unit_key] != TRAP_KILLED && left_trap[held_unit_key] != TRAP_FAULT)) begin
        fail($sformatf("flush round %0d: the reclaim unit's instruction left on %s with %s", round,
                       left_route[held_unit_key], left_trap[held_unit_key].name()));
      end else begin
        units_dropped++;
      end
    end

    // Lift the flush
    while (cycle < raised + 4) begin
      @(posedge clk);
      #3;
    end
    flushing = 0;
    part_flush[reclaim_part] = 1'b0;
    $display("tb_ksc_cu_reclaim: flush round %0d%s, writeback delay %0d: places held %0d and %0d cycles, %s and %s, done after %0d cycles (bound %0d)",
             round, with_unit ? " with the reclaim unit busy" : "", round_delay, held[0], held[1],
             leave_at[0], leave_at[1], finish - raised, bound);
  endtask

  // Put the reclaiming partition in budget with both places held, keep the stream running for a
  // while and then let it run dry, and check that both place entries start
  task automatic budget_round(input int unsigned round);
    int unsigned raised;
    longint keys[2];
    for (int p = 0; p < 2; p++) keys[p] = place_key[p];

    // Turn the budget bit on
    raised = cycle;
    reclaim_in_budget = 1;
    rank.in_budget[reclaim_part] = 1'b1;
    budget_raised = 1;
    while (!(started_at.exists(keys[0]) && started_at.exists(keys[1])) &&
           cycle <= raised + BudgetWaitCycles) begin
      @(posedge clk);
      #3;
      if (cycle == raised + BudgetStreamCycles) stream_on = 0;
    end
    for (int p = 0; p < 2; p++) begin
      if (!started_at.exists(keys[p])) begin
        fail($sformatf("budget round %0d: the reclaim place of pipe %0d had not started %0d cycles after its partition came in budget",
                       round, p, BudgetWaitCycles));
      end else begin
        budget_starts++;
      end
    end

    // Turn it off again once both halves 1 are out
    repeat (2) @(posedge clk);
    #3;
    reclaim_in_budget = 0;
    rank.in_budget[reclaim_part] = 1'b0;
    $display("tb_ksc_cu_reclaim: budget round %0d%s, partition %0d at position %0d: started after %0d and %0d cycles, %s",
             round, mixed_round ? " with traffic ranked below it" : "", reclaim_part,
             rank.pos[reclaim_part],
             started_at.exists(keys[0]) ? started_at[keys[0]] - raised : 0,
             started_at.exists(keys[1]) ? started_at[keys[1]] - raised : 0,
             exact ? "compared cycle for cycle throughout" : {"compared cycle for cycle until ", first_cut});
  endtask

  // Fix the rank for a budget round with the reclaiming partition at the given position, and let
  // only partitions ranked above it issue unless the round is mixed
  task automatic set_budget_rank(input int unsigned position, input bit mixed);
    int unsigned order[NumParts];
    int unsigned next;
    order = '{0, 1, 2, 3};
    order.shuffle();
    next = 0;
    for (int p = 0; p < NumParts; p++) begin
      if (order[p] == reclaim_part) continue;
      if (next == position) next++;
      rank.pos[order[p]] = PartW'(next);
      next++;
    end
    rank.pos[reclaim_part] = PartW'(position);
    for (int p = 0; p < NumParts; p++) begin
      rank.in_budget[p] = (p != reclaim_part);
      part_allowed[p] = mixed || (rank.pos[p] < position);
    end
  endtask

  // One round: dense in-budget INT and FMA traffic, both places held, the event, then a drain
  task automatic run_round(input int unsigned round, input bit with_unit, input int position,
                           input bit mixed);
    bit ready;
    in_budget_kinds = IntFmaKind;
    round_delay = (fixed_delay != 0) ? fixed_delay : $urandom_range(8, MaxDrawnDelay);
    for (int p = 0; p < 2; p++) begin
      round_lag[p] = 0;
      round_busy[p] = 0;
    end
    rank_frozen = 1;
    @(posedge clk);
    #3;
    if (position >= 0) set_budget_rank(position, mixed);
    exact = 1;
    mixed_round = mixed;
    budget_raised = 0;
    first_cut = "";
    stream_on = 1;
    repeat (WarmCycles) @(posedge clk);
    hold_places(with_unit, ready);
    reclaim_on = 0;
    if (!ready) begin
      $display("tb_ksc_cu_reclaim: %s round %0d: both reclaim places not held within %0d cycles (places %0d %0d, reclaim unit %0d)",
               phase == PhaseFlush ? "flush" : "budget", round, HoldCycles, place_valid[PIPE_INT],
               place_valid[PIPE_FMA], cu_reclaim_busy[SideB]);
    end else begin
      rounds_held++;
      if (phase == PhaseFlush) begin
        if (with_unit) rounds_with_unit++;
        flush_round(round, with_unit);
      end else begin
        budget_round(round);
      end
    end
    repeat (SettleCycles) @(posedge clk);
    stream_on = 0;
    drain($sformatf("round %0d", round));
    if (!exact) begin
      $display("tb_ksc_cu_reclaim:   after that, side B's in-budget halves matched side A's in payload, late by at most %0d cycles on int_req_o and %0d on fma_req_o",
               round_lag[PIPE_INT], round_lag[PIPE_FMA]);
    end
    exact = 1;
    budget_raised = 0;
    mixed_round = 0;
    for (int p = 0; p < NumParts; p++) part_allowed[p] = 1;
    rank_frozen = 0;
    repeat (64) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Main sequence
  // ------------------------------------------------------------------

  initial begin
    int unsigned next_report;
    int unsigned lockstep_cycles;
    void'($value$plusargs("reclaim_part=%d", reclaim_part));
    void'($value$plusargs("fixed_delay=%d", fixed_delay));
    void'($value$plusargs("issue_percent=%d", issue_percent));
    void'($value$plusargs("block_percent=%d", block_percent));
    void'($value$plusargs("flush_rounds=%d", flush_rounds));
    $display("tb_ksc_cu_reclaim: partition %0d reclaims, writeback delay %s, %0d%% issue in some stretches, %0d%% blocked reads",
             reclaim_part, fixed_delay != 0 ? $sformatf("%0d", fixed_delay) : "8 to 16",
             issue_percent, block_percent);

    issue[SideA] = '0;
    issue[SideB] = '0;
    pred_rd_err = 1'b0;
    part_flush = '0;
    rank = '0;
    for (int p = 0; p < NumParts; p++) begin
      rank.pos[p] = PartW'(p);
      rank.in_budget[p] = (p != reclaim_part);
      part_cfg[p] = '0;
      part_cfg[p].state = PART_RUNNING;
      part_cfg[p].slack_en = (p == reclaim_part);
      part_cfg[p].reg_base = 7'(16 * p);
      part_cfg[p].reg_limit = 7'(16 * p + 16);
    end
    for (int s = 0; s < NumSlots; s++) begin
      int unsigned part;
      part = s % NumParts;
      next_seq[s] = '0;
      ctrl_block[s] = 0;
      last_dst[s] = 0;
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
      for (int r = 0; r < MaxRegs; r++) begin
        pending[s][r] = 1'b0;
        write_wait[s][r] = 0;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BankRows; r++) begin
        for (int l = 0; l < WarpSize; l++) begin
          regs[SideA][b][r][l] = $urandom();
          regs[SideB][b][r][l] = regs[SideA][b][r][l];
        end
      end
    end
    for (int s = 0; s < Sides; s++) begin
      left_count[s] = 0;
      region_expected[s] = 0;
      region_seen[s] = 0;
      for (int k = 0; k < 2; k++) begin
        halves[s][k].open = 0;
        in_pool[s][k][0] = 0;
        in_pool[s][k][1] = 0;
        in_pool[s][k][2] = 0;
      end
    end
    for (int k = 0; k < 4; k++) reclaimed_left[k] = 0;
    for (int p = 0; p < 2; p++) begin
      place_valid[p] = 0;
      worst_lag[p] = 0;
    end
    for (int u = 0; u < NumCu; u++) unit_a_key[u] = -1;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Run the in-budget stream with reclaimed issues beside it on side B, no flush
    $display("tb_ksc_cu_reclaim: lockstep phase, %0d in-budget issues over partitions other than %0d",
             Issues, reclaim_part);
    stream_on  = 1;
    reclaim_on = 1;
    next_report = 500;
    while (issued_in_budget < Issues) begin
      @(posedge clk);
      if (issued_in_budget >= next_report) begin
        $display("tb_ksc_cu_reclaim: cycle %0d, %0d in-budget and %0d reclaimed issued, %0d errors",
                 cycle, issued_in_budget, issued_reclaimed, errors);
        next_report += 500;
      end
    end
    stream_on  = 0;
    reclaim_on = 0;
    drain("lockstep phase");
    lockstep_cycles = cycle;

    if (issued_reclaimed == 0 || reclaimed_halves == 0) begin
      fail("side B moved no reclaimed instruction through a pipe");
    end
    $display("tb_ksc_cu_reclaim: lockstep phase took %0d cycles, %0d in-budget events compared",
             lockstep_cycles, compared_events);
    $display("tb_ksc_cu_reclaim: side B moved %0d reclaimed instructions: %0d INT, %0d FMA, %0d memory, %0d control",
             reclaimed_left[PIPE_INT] + reclaimed_left[PIPE_FMA] + reclaimed_left[PIPE_MEM] +
             reclaimed_left[PIPE_CTRL], reclaimed_left[PIPE_INT], reclaimed_left[PIPE_FMA],
             reclaimed_left[PIPE_MEM], reclaimed_left[PIPE_CTRL]);
    $display("tb_ksc_cu_reclaim: %0d reclaimed halves, %0d of them followed by an in-budget half of the pipe, %0d reclaimed bank reads",
             reclaimed_halves, reclaimed_near_in_budget, reclaimed_reads);
    $display("tb_ksc_cu_reclaim: %0d idle issue cycles, %0d of them with the reclaim unit busy",
             idle_cycles, reclaim_refused_busy);
    if (mismatches.size() != 0) begin
      $display("tb_ksc_cu_reclaim: first mismatch at cycle %0d", first_mismatch);
      foreach (mismatches[what]) begin
        $display("tb_ksc_cu_reclaim:   %s differs in %0d cycles", what, mismatches[what]);
      end
    end

    // Flush the reclaiming partition behind busy pipes, every other round with the reclaim unit busy
    $display("tb_ksc_cu_reclaim: flush phase, %0d rounds", flush_rounds);
    phase = PhaseFlush;
    for (int r = 0; r < flush_rounds; r++) run_round(r, r % 2 == 1, -1, 0);
    if (rounds_held != flush_rounds) begin
      fail($sformatf("the flush phase held both reclaim places in %0d of %0d rounds", rounds_held,
                     flush_rounds));
    end

    // Put the reclaiming partition in budget behind busy pipes
    $display("tb_ksc_cu_reclaim: budget phase, %0d rounds", BudgetRounds);
    phase = PhaseBudget;
    for (int r = 0; r < BudgetRounds; r++) run_round(r, 0, (r % 2 == 0) ? 3 : 2, 0);
    for (int r = 0; r < MixedRounds; r++) run_round(BudgetRounds + r, 0, r, 1);
    if (budget_starts != 2 * (BudgetRounds + MixedRounds)) begin
      fail($sformatf("%0d of %0d reclaim places started when their partition came in budget",
                     budget_starts, 2 * (BudgetRounds + MixedRounds)));
    end

    // Check the whole run
    if (left_count[SideA] != issued_in_budget ||
        left_count[SideB] != issued_in_budget + issued_reclaimed) begin
      fail($sformatf("side A left %0d of %0d, side B left %0d of %0d", left_count[SideA],
                     issued_in_budget, left_count[SideB], issued_in_budget + issued_reclaimed));
    end
    if (region_seen[SideA] != region_expected[SideA] || region_seen[SideB] != region_expected[SideB]) begin
      fail($sformatf("region faults: side A %0d of %0d, side B %0d of %0d", region_seen[SideA],
                     region_expected[SideA], region_seen[SideB], region_expected[SideB]));
    end
    if (rounds_with_unit == 0) fail("no flush found the reclaim unit busy");
    if (places_dropped == 0 || units_dropped == 0) fail("no place entry or no reclaim unit instruction was dropped");

    $display("tb_ksc_cu_reclaim: %0d cycles, %0d in-budget and %0d reclaimed issues, %0d in-budget halves compared in order",
             cycle, issued_in_budget, issued_reclaimed, compared_halves);
    $display("tb_ksc_cu_reclaim: %0d flushes of partition %0d, %0d reclaimed instructions left killed, longest flush %0d cycles",
             flush_raised, reclaim_part, reclaimed_killed, longest_flush);
    $display("tb_ksc_cu_reclaim: flush rounds: %0d place entries dropped, %0d sent before the collector saw the flush, %0d reclaim unit instructions dropped, %0d INT and %0d FMA drops in all",
             places_dropped, places_started_early, units_dropped, drops_seen[PIPE_INT],
             drops_seen[PIPE_FMA]);
    $display("tb_ksc_cu_reclaim: budget rounds: %0d ranked-above rounds ended exact comparison at an entry pushed in the start cycle, %0d mixed rounds at the start",
             rounds_cut_push, rounds_cut_mixed);
    if (order_swapped + order_late != 0) begin
      $display("tb_ksc_cu_reclaim: reported, not judged, after exact comparison ended: %0d in-budget halves of side B left out of side A's order and %0d in order but late, worst %0d cycles",
               order_swapped, order_late, worst_half_lag);
      $display("tb_ksc_cu_reclaim:   first %s", first_order_case);
    end
    $display("tb_ksc_cu_reclaim: %0d region faults on side A, %0d on side B", region_seen[SideA],
             region_seen[SideB]);
    if (errors != 0) $fatal(1, "tb_ksc_cu_reclaim: FAIL, %0d errors", errors);
    $display("tb_ksc_cu_reclaim: PASS");
    $finish;
  end

endmodule
