// Writeback reclaim isolation testbench

`timescale 1ns / 1ps

module tb_ksc_wb_reclaim;
  import ksc_isa_pkg::*;
  import ksc_pkg::*;

  localparam int unsigned Sides = 2;
  localparam int unsigned SideA = 0;
  localparam int unsigned SideB = 1;
  localparam int unsigned NumPools = 2;
  localparam int unsigned Cycles = 6000;
  localparam int unsigned DrainCycles = 2000;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned ReportLimit = 12;
  localparam int unsigned FlushEvery = 1000;
  localparam time Period = 2.5ns;

  logic clk;
  logic rst_n;

  // Run settings
  int unsigned reclaim_part = 3;
  int unsigned send_percent = 70;
  int unsigned blocked_percent = 12;
  int unsigned clear_percent = 3;

  // Inputs both sides share
  ld_lend_t [NumBanks-1:0] ld_lend;
  logic [NumBanks-1:0] wr_blocked;
  rank_t rank;
  slot_info_t [NumSlots-1:0] slot_info;
  logic [NumParts-1:0] part_flush;

  // Side A sees the in-budget traffic alone, side B the same traffic and the reclaimed traffic
  pipe_rsp_t [NumPools-1:0] rsp[Sides];
  pipe_drop_t [NumPools-1:0] drop[Sides];
  pool_credit_t [NumPools-1:0] credit[Sides];
  ld_wr_t ld_wr[Sides];
  logic [NumBanks-1:0] ld_wr_free[Sides];
  logic [NumBanks-1:0] ld_wr_reclaim_free[Sides];
  clr_req_t [NumBanks-1:0] clr_req[Sides];
  logic [NumBanks-1:0] clr_ready[Sides];
  rf_wr_t [NumBanks-1:0] rf_wr[Sides];
  pred_wr_t [NumPredWr-1:0] pred_wr[Sides];
  sb_clr_t [NumPools-1:0] sb_clr[Sides];
  retire_t [NumPools-1:0] retire[Sides];
  logic [NumParts-1:0] part_busy[Sides];

  for (genvar side = 0; side < Sides; side++) begin : g_side
    ksc_writeback u_dut (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .int_rsp_i           (rsp[side][0]),
        .fma_rsp_i           (rsp[side][1]),
        .int_drop_i          (drop[side][0]),
        .fma_drop_i          (drop[side][1]),
        .int_pool_credit_o   (credit[side][0]),
        .fma_pool_credit_o   (credit[side][1]),
        .ld_wr_i             (ld_wr[side]),
        .ld_wr_free_o        (ld_wr_free[side]),
        .ld_wr_reclaim_free_o(ld_wr_reclaim_free[side]),
        .ld_lend_i           (ld_lend),
        .clr_req_i           (clr_req[side]),
        .clr_ready_o         (clr_ready[side]),
        .wr_blocked_i        (wr_blocked),
        .rank_i              (rank),
        .slot_info_i         (slot_info),
        .rf_wr_o             (rf_wr[side]),
        .pred_wr_o           (pred_wr[side]),
        .int_sb_clr_o        (sb_clr[side][0]),
        .fma_sb_clr_o        (sb_clr[side][1]),
        .int_retire_o        (retire[side][0]),
        .fma_retire_o        (retire[side][1]),
        .part_flush_i        (part_flush),
        .part_busy_o         (part_busy[side])
    );
  end

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cycle, msg);
  endtask

  // ------------------------------------------------------------------
  // Results and load writes
  // ------------------------------------------------------------------

  typedef struct {
    meta_t      meta;
    mask_t      mask;
    warp_data_t data;
    mask_t      pred;
    int         pool;
    bit         dropped;
  } inst_t;

  typedef struct {
    ld_wr_t wr;
    int     id;
  } load_t;

  logic [SeqW-1:0] next_seq[NumSlots];
  inst_t expect_q[string];
  inst_t queued[NumPools][2][$];
  inst_t half1[NumPools][2][$];
  inst_t planned[NumPools][$];
  inst_t drop_q[NumPools][$];
  load_t load_q[2][$];
  load_t held[Sides][NumBanks][2][$];
  int next_load_id = 0;

  // Credits as the collector and the memory pipe count them: ordinary from side A, reclaim from B
  int ordinary_credit[NumPools];
  int reclaim_credit[NumPools];
  int drop_credit[NumPools];
  int ordinary_place[NumBanks];
  int reclaim_place[NumBanks];

  int unsigned retired[Sides][2];
  int unsigned loads_written[Sides][2];
  int unsigned reclaimed_halves = 0;
  int unsigned compared_events = 0;
  int unsigned drops_sent = 0;
  int unsigned drops_retired = 0;
  int unsigned drops_beside_half0 = 0;

  function automatic string key_of(int side, int pool, slot_t slot, logic [SeqW-1:0] seq);
    return $sformatf("%0d/%0d/%0d/%0d", side, pool, slot, seq);
  endfunction

  function automatic logic [DataW-1:0] rotl(logic [DataW-1:0] value, int amount);
    if (amount == 0) return value;
    return (value << amount) | (value >> (DataW - amount));
  endfunction

  function automatic logic [DataW-1:0] sig_of(inst_t inst);
    logic [DataW-1:0] sig;
    sig = '0;
    if (inst.meta.trap != TRAP_NONE) return '0;
    for (int l = 0; l < WarpSize; l++) begin
      if (inst.mask[l]) begin
        if (inst.meta.wr_kind == WR_REG) sig ^= rotl(inst.data[l], l);
        else if (inst.meta.wr_kind == WR_PRED) sig ^= rotl(32'(inst.pred[l]), l);
      end
    end
    return sig;
  endfunction

  // Build a result of an in-budget partition, or of the reclaiming one
  function automatic inst_t make_inst(int pool, bit reclaimed, int bank_spread);
    inst_t inst;
    part_t part;
    slot_t slot;
    int pick;
    do begin
      part = part_t'($urandom());
    end while ((part == part_t'(reclaim_part)) != reclaimed);
    slot = slot_t'({$urandom_range(0, 7), part});
    pick = $urandom_range(0, 19);
    inst.meta = '0;
    inst.meta.slot = slot;
    inst.meta.part = part;
    inst.meta.seq = next_seq[slot];
    next_seq[slot]++;
    inst.meta.pc = $urandom() & ~32'h7;
    inst.meta.reclaimed = reclaimed;
    inst.meta.win = win_t'($urandom());
    inst.meta.wr_kind = (pick < 14) ? WR_REG : (pick < 17) ? WR_PRED : WR_NONE;
    inst.meta.rd = 6'($urandom());
    inst.meta.dst_bank = BankW'($urandom_range(0, bank_spread - 1));
    inst.meta.dst_row = 7'($urandom());
    inst.meta.trap = ($urandom_range(0, 24) == 0) ? TRAP_FAULT : TRAP_NONE;
    inst.mask = ($urandom_range(0, 3) == 0) ? '1 : $urandom();
    for (int l = 0; l < WarpSize; l++) begin
      inst.data[l] = inst.mask[l] ? $urandom() : '0;
      inst.pred[l] = inst.mask[l] ? 1'($urandom()) : 1'b0;
    end
    inst.pool = pool;
    inst.dropped = 0;
    return inst;
  endfunction

  // Build a killed reclaimed instruction of the reclaiming partition for a drop port
  function automatic inst_t make_drop(int pool);
    inst_t inst;
    inst = make_inst(pool, 1, NumBanks);
    inst.meta.trap = ($urandom_range(0, 3) == 0) ? TRAP_FAULT : TRAP_KILLED;
    inst.mask = '0;
    inst.data = '0;
    inst.pred = '0;
    inst.dropped = 1;
    return inst;
  endfunction

  function automatic load_t make_load(bit reclaimed, int bank_spread);
    load_t load;
    part_t owner;
    do begin
      owner = part_t'($urandom());
    end while ((owner == part_t'(reclaim_part)) != reclaimed);
    load.wr = '0;
    load.wr.valid = 1'b1;
    load.wr.bank = BankW'($urandom_range(0, bank_spread - 1));
    load.wr.row = 7'($urandom());
    load.wr.mask = $urandom();
    for (int l = 0; l < WarpSize; l++) load.wr.data[l] = $urandom();
    load.wr.owner = owner;
    load.wr.part = owner;
    load.wr.reclaimed = reclaimed;
    load.wr.own_reclaimed = reclaimed;
    load.id = next_load_id++;
    return load;
  endfunction

  // ------------------------------------------------------------------
  // Drive one cycle
  // ------------------------------------------------------------------

  function automatic pipe_rsp_t half_of(inst_t inst, bit half);
    pipe_rsp_t rsp_half;
    rsp_half = '0;
    rsp_half.valid = 1'b1;
    rsp_half.half = half;
    rsp_half.meta = inst.meta;
    for (int l = 0; l < HalfLanes; l++) begin
      rsp_half.mask[l] = inst.mask[l+half*HalfLanes];
      rsp_half.result[l] = inst.data[l+half*HalfLanes];
      rsp_half.pred[l] = inst.pred[l+half*HalfLanes];
    end
    return rsp_half;
  endfunction

  task automatic expect_on(int side, inst_t inst);
    expect_q[key_of(side, inst.pool, inst.meta.slot, inst.meta.seq)] = inst;
  endtask

  // An in-budget half 0 is planned a cycle ahead, so that a reclaimed half 0 starts only in a cycle
  // whose next cycle no in-budget half needs, as the collector's reclaim place does
  task automatic drive_pipes();
    for (int k = 0; k < NumPools; k++) begin
      bit in_budget_busy;
      bit sent_half0;
      rsp[SideA][k] = '0;
      rsp[SideB][k] = '0;
      in_budget_busy = 0;
      sent_half0 = 0;

      // Drive the in-budget half of this cycle on both sides
      if (half1[k][0].size() != 0) begin
        inst_t inst;
        inst = half1[k][0].pop_front();
        rsp[SideA][k] = half_of(inst, 1'b1);
        rsp[SideB][k] = half_of(inst, 1'b1);
        in_budget_busy = 1;
      end else if (planned[k].size() != 0) begin
        inst_t inst;
        inst = planned[k].pop_front();
        rsp[SideA][k] = half_of(inst, 1'b0);
        rsp[SideB][k] = half_of(inst, 1'b0);
        expect_on(SideA, inst);
        expect_on(SideB, inst);
        half1[k][0].push_back(inst);
        in_budget_busy = 1;
        sent_half0 = 1;
      end

      // Plan the next cycle's half 0 against an ordinary credit
      if (!sent_half0 && queued[k][0].size() != 0 && ordinary_credit[k] > 0 &&
          $urandom_range(0, 99) < send_percent) begin
        planned[k].push_back(queued[k][0].pop_front());
        ordinary_credit[k]--;
      end

      // Send a drop to side B in any cycle its drop credit allows
      drop[SideA][k] = '0;
      drop[SideB][k] = '0;
      if (drop_q[k].size() != 0 && drop_credit[k] > 0 && $urandom_range(0, 3) == 0) begin
        inst_t inst;
        inst = drop_q[k].pop_front();
        drop[SideB][k].valid = 1'b1;
        drop[SideB][k].meta = inst.meta;
        expect_on(SideB, inst);
        drop_credit[k]--;
        drops_sent++;
        if (sent_half0) drops_beside_half0++;
      end

      // Fit a reclaimed result into side B around them
      if (half1[k][1].size() != 0) begin
        inst_t inst;
        inst = half1[k][1].pop_front();
        if (in_budget_busy) fail("testbench: reclaimed half 1 collides with an in-budget half");
        rsp[SideB][k] = half_of(inst, 1'b1);
      end else if (!in_budget_busy && planned[k].size() == 0 && queued[k][1].size() != 0 &&
                   reclaim_credit[k] > 0) begin
        inst_t inst;
        inst = queued[k][1].pop_front();
        rsp[SideB][k] = half_of(inst, 1'b0);
        expect_on(SideB, inst);
        half1[k][1].push_back(inst);
        reclaim_credit[k]--;
        reclaimed_halves++;
      end
    end
  endtask

  // Send an in-budget load write to both sides, or else a reclaimed one to side B
  task automatic drive_load();
    ld_wr[SideA] = '0;
    ld_wr[SideB] = '0;
    if ($urandom_range(0, 99) < send_percent) begin
      for (int i = 0; i < load_q[0].size(); i++) begin
        if (ordinary_place[load_q[0][i].wr.bank] > 0) begin
          load_t load;
          load = load_q[0][i];
          load_q[0].delete(i);
          ordinary_place[load.wr.bank]--;
          ld_wr[SideA] = load.wr;
          ld_wr[SideB] = load.wr;
          held[SideA][load.wr.bank][0].push_back(load);
          held[SideB][load.wr.bank][0].push_back(load);
          return;
        end
      end
    end
    if (flushing && cycle > flush_began) return;
    for (int i = 0; i < load_q[1].size(); i++) begin
      if (reclaim_place[load_q[1][i].wr.bank] > 0) begin
        load_t load;
        load = load_q[1][i];
        load_q[1].delete(i);
        reclaim_place[load.wr.bank]--;
        ld_wr[SideB] = load.wr;
        held[SideB][load.wr.bank][1].push_back(load);
        return;
      end
    end
  endtask

  // Raise the same clear on both sides, each held until its own ready
  task automatic drive_clears();
    for (int b = 0; b < NumBanks; b++) begin
      if (!clr_req[SideA][b].valid && !clr_req[SideB][b].valid &&
          $urandom_range(0, 99) < clear_percent) begin
        clr_req[SideA][b].valid = 1'b1;
        clr_req[SideA][b].row = 7'($urandom());
        clr_req[SideB][b] = clr_req[SideA][b];
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Checks of each side against the results it was sent
  // ------------------------------------------------------------------

  int unsigned reclaimed_results_done = 0;
  int unsigned reclaimed_loads_done = 0;
  int unsigned reclaimed_killed = 0;
  int unsigned reclaimed_dropped = 0;

  // Flushes of the reclaiming partition, with the flush of the last two cycles
  bit flushing = 0;
  bit flush_armed = 0;
  int unsigned flush_raised = 0;
  int unsigned flush_began = 0;
  int unsigned longest_flush = 0;
  logic [NumParts-1:0] flush_hist[2] = '{'0, '0};

  task automatic check_side(int side);
    bit bank_used[NumBanks];
    string who;
    who = (side == SideA) ? "side A" : "side B";
    for (int b = 0; b < NumBanks; b++) bank_used[b] = 0;

    // Retire records, with their release, write and credit in the same cycle
    for (int k = 0; k < NumPools; k++) begin
      if (retire[side][k].valid) begin
        string key;
        inst_t inst;
        bit killed;
        key = key_of(side, k, retire[side][k].slot, retire[side][k].seq);
        if (!expect_q.exists(key)) begin
          fail($sformatf("%s: unexpected or repeated retire %s", who, key));
          continue;
        end
        inst = expect_q[key];
        expect_q.delete(key);
        retired[side][inst.meta.reclaimed]++;
        if (inst.meta.reclaimed) reclaimed_results_done++;
        if (inst.dropped) drops_retired++;

        // A result of a partition flushed in the cycle of its pick retires killed, a fault kept
        killed = flush_hist[0][inst.meta.part];
        if (killed) begin
          reclaimed_killed++;
          if (inst.meta.trap != TRAP_FAULT) inst.meta.trap = TRAP_KILLED;
        end
        if (retire[side][k].part != inst.meta.part || retire[side][k].pc != inst.meta.pc ||
            retire[side][k].reclaimed != inst.meta.reclaimed ||
            retire[side][k].win != inst.meta.win ||
            retire[side][k].launch_id != slot_info[inst.meta.slot].launch_id ||
            retire[side][k].cause != inst.meta.trap || retire[side][k].sig != sig_of(inst)) begin
          fail($sformatf("%s: retire record of %s wrong, cause %s, expected %s", who, key,
                         retire[side][k].cause.name(), inst.meta.trap.name()));
        end
        if (credit[side][k].ordinary !== (!inst.meta.reclaimed) ||
            credit[side][k].reclaim !== (inst.meta.reclaimed && !inst.dropped) ||
            credit[side][k].drop !== inst.dropped) begin
          fail($sformatf("%s: retire of %s with credit %b, expected the %s bit", who, key,
                         credit[side][k], inst.dropped ? "drop" : inst.meta.reclaimed ? "reclaim" : "ordinary"));
        end
        if (inst.meta.wr_kind == WR_NONE) begin
          if (sb_clr[side][k].valid) fail($sformatf("%s: release for WR_NONE %s", who, key));
        end else if (!(sb_clr[side][k].valid && sb_clr[side][k].slot == inst.meta.slot &&
                       sb_clr[side][k].kind == inst.meta.wr_kind &&
                       sb_clr[side][k].idx == inst.meta.rd)) begin
          fail($sformatf("%s: scoreboard release of %s wrong", who, key));
        end
        if (inst.meta.trap == TRAP_NONE && inst.meta.wr_kind == WR_REG) begin
          logic [BankW-1:0] b;
          b = inst.meta.dst_bank;
          bank_used[b] = 1;
          if (!(rf_wr[side][b].valid && rf_wr[side][b].row == inst.meta.dst_row &&
                rf_wr[side][b].mask == inst.mask && rf_wr[side][b].data == inst.data)) begin
            fail($sformatf("%s: bank write of %s wrong", who, key));
          end
        end
        if (inst.meta.trap == TRAP_NONE && inst.meta.wr_kind == WR_PRED) begin
          if (!(pred_wr[side][k].valid && pred_wr[side][k].slot == inst.meta.slot &&
                pred_wr[side][k].idx == inst.meta.rd[1:0] && pred_wr[side][k].mask == inst.mask &&
                pred_wr[side][k].value == inst.pred)) begin
            fail($sformatf("%s: predicate write of %s wrong", who, key));
          end
        end else if (pred_wr[side][k].valid) begin
          fail($sformatf("%s: predicate write without a predicate retire", who));
        end
      end else begin
        if (credit[side][k] != '0) fail($sformatf("%s: pool %0d credit without a retire", who, k));
        if (sb_clr[side][k].valid || pred_wr[side][k].valid) begin
          fail($sformatf("%s: pool %0d release or predicate write without a retire", who, k));
        end
      end
    end

    // Places returned: each write of a held load is the head of its place queue
    for (int b = 0; b < NumBanks; b++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic pulse;
        pulse = kind ? ld_wr_reclaim_free[side][b] : ld_wr_free[side][b];
        if (!pulse) continue;
        if (held[side][b][kind].size() == 0) begin
          fail($sformatf("%s: %s place of bank %0d returned with none held", who,
                         kind ? "reclaim" : "ordinary", b));
          continue;
        end
        begin
          load_t head;
          head = held[side][b][kind].pop_front();
          if (!(rf_wr[side][b].valid && rf_wr[side][b].row == head.wr.row &&
                rf_wr[side][b].mask == head.wr.mask && rf_wr[side][b].data == head.wr.data) &&
              (flush_hist[0][head.wr.owner] || flush_hist[1][head.wr.owner])) begin
            reclaimed_dropped++;
            continue;
          end
          loads_written[side][kind]++;
          if (kind) reclaimed_loads_done++;
          if (bank_used[b]) begin
            fail($sformatf("%s: load %0d and a pool result both written to bank %0d", who, head.id,
                           b));
          end
          bank_used[b] = 1;
          if (!(rf_wr[side][b].valid && rf_wr[side][b].row == head.wr.row &&
                rf_wr[side][b].mask == head.wr.mask && rf_wr[side][b].data == head.wr.data)) begin
            fail($sformatf("%s: bank %0d write of load %0d wrong", who, b, head.id));
          end
        end
      end
      if (clr_ready[side][b]) begin
        if (bank_used[b]) fail($sformatf("%s: clear and another write on bank %0d", who, b));
        bank_used[b] = 1;
        if (!(rf_wr[side][b].valid && rf_wr[side][b].row == clr_req[side][b].row &&
              rf_wr[side][b].mask == '1 && rf_wr[side][b].data == '0)) begin
          fail($sformatf("%s: clear write of bank %0d wrong", who, b));
        end
      end
      if (rf_wr[side][b].valid && !bank_used[b]) begin
        fail($sformatf("%s: bank %0d written by no retire, load or clear", who, b));
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Lockstep comparison of every in-budget output
  // ------------------------------------------------------------------

  int unsigned mismatches[string];
  int unsigned first_mismatch = 0;

  task automatic mismatch(string what, string msg);
    if (!mismatches.exists(what)) mismatches[what] = 0;
    mismatches[what]++;
    if (first_mismatch == 0) first_mismatch = cycle;
    fail(msg);
  endtask

  task automatic compare_outputs();
    for (int k = 0; k < NumPools; k++) begin
      retire_t a, b;
      a = retire[SideA][k];
      b = retire[SideB][k];
      if (a.valid && a.reclaimed) mismatch("retire", "side A retired a reclaimed result");
      if (a.valid || (b.valid && !b.reclaimed)) begin
        compared_events++;
        if (a !== b) begin
          mismatch($sformatf("retire lane %0d", k), $sformatf(
                   "retire lane %0d: side A slot %0d seq %0d (valid %0b), side B slot %0d seq %0d (valid %0b, reclaimed %0b)",
                   k, a.slot, a.seq, a.valid, b.slot, b.seq, b.valid, b.reclaimed));
        end
        if (sb_clr[SideA][k] !== sb_clr[SideB][k]) begin
          mismatch($sformatf("scoreboard release %0d", k), $sformatf(
                   "scoreboard release %0d: side A %p, side B %p", k, sb_clr[SideA][k],
                   sb_clr[SideB][k]));
        end
        if (pred_wr[SideA][k] !== pred_wr[SideB][k]) begin
          mismatch($sformatf("predicate write %0d", k), $sformatf(
                   "predicate write %0d differs", k));
        end
      end
      if (credit[SideA][k].ordinary !== credit[SideB][k].ordinary) begin
        mismatch($sformatf("pool %0d ordinary credit", k), $sformatf(
                 "pool %0d ordinary credit: side A %0b, side B %0b", k,
                 credit[SideA][k].ordinary, credit[SideB][k].ordinary));
      end
      if (credit[SideA][k].reclaim !== 1'b0 || credit[SideA][k].drop !== 1'b0) begin
        mismatch("side A reclaim credit", $sformatf("pool %0d reclaim or drop credit on side A", k));
      end
    end

    // A bank write of side A must be side B's too. A write of side B alone must be reclaimed work,
    // which check_side has matched to a reclaimed retire or place.
    for (int b = 0; b < NumBanks; b++) begin
      bit b_reclaimed;
      b_reclaimed = ld_wr_reclaim_free[SideB][b];
      for (int k = 0; k < NumPools; k++) begin
        string key;
        key = key_of(SideB, k, retire[SideB][k].slot, retire[SideB][k].seq);
        if (retire[SideB][k].valid && retire[SideB][k].reclaimed && expect_q.exists(key) &&
            expect_q[key].meta.wr_kind == WR_REG && expect_q[key].meta.dst_bank == BankW'(b)) begin
          b_reclaimed = 1;
        end
      end
      if (rf_wr[SideA][b].valid || (rf_wr[SideB][b].valid && !b_reclaimed)) begin
        compared_events++;
        if (rf_wr[SideA][b] !== rf_wr[SideB][b]) begin
          mismatch($sformatf("bank %0d write", b), $sformatf(
                   "bank %0d write: side A valid %0b row %0d, side B valid %0b row %0d", b,
                   rf_wr[SideA][b].valid, rf_wr[SideA][b].row, rf_wr[SideB][b].valid,
                   rf_wr[SideB][b].row));
        end
      end
    end
    if (ld_wr_free[SideA] !== ld_wr_free[SideB]) begin
      mismatch("ld_wr_free_o", $sformatf("ld_wr_free_o: side A %b, side B %b", ld_wr_free[SideA],
                                         ld_wr_free[SideB]));
    end
    if (ld_wr_reclaim_free[SideA] !== '0) begin
      mismatch("side A ld_wr_reclaim_free_o", "ld_wr_reclaim_free_o pulsed on side A");
    end
    if (clr_ready[SideA] !== clr_ready[SideB]) begin
      mismatch("clr_ready_o", $sformatf("clr_ready_o: side A %b, side B %b", clr_ready[SideA],
                                        clr_ready[SideB]));
    end
    for (int p = 0; p < NumParts; p++) begin
      if (p != reclaim_part && part_busy[SideA][p] !== part_busy[SideB][p]) begin
        mismatch("part_busy_o", $sformatf("part_busy_o[%0d]: side A %0b, side B %0b", p,
                                          part_busy[SideA][p], part_busy[SideB][p]));
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Clock steps
  // ------------------------------------------------------------------

  bit traffic_on = 0;
  int bank_spread = NumBanks;

  function automatic bit holds_reclaimed_result();
    foreach (expect_q[key]) begin
      if (key.substr(0, 0) == "1" && expect_q[key].meta.reclaimed) return 1;
    end
    return 0;
  endfunction

  task automatic step();
    logic [NumPools-1:0] ordinary_back, reclaim_back, drop_back;
    logic [NumBanks-1:0] place_back, reclaim_place_back, clear_done[Sides];
    drive_pipes();
    drive_load();
    if (traffic_on) drive_clears();
    @(negedge clk);
    compare_outputs();
    check_side(SideA);
    check_side(SideB);
    for (int k = 0; k < NumPools; k++) begin
      ordinary_back[k] = credit[SideA][k].ordinary;
      reclaim_back[k] = credit[SideB][k].reclaim;
      drop_back[k] = credit[SideB][k].drop;
    end
    place_back = ld_wr_free[SideA];
    reclaim_place_back = ld_wr_reclaim_free[SideB];
    clear_done[SideA] = clr_ready[SideA];
    clear_done[SideB] = clr_ready[SideB];
    flush_hist[1] = flush_hist[0];
    flush_hist[0] = part_flush;
    @(posedge clk);
    #0.1;
    cycle++;

    // Flush the reclaiming partition now and then while side B's pools hold a result of it, and lift
    // the flush once side B holds nothing of it
    if (traffic_on && cycle % FlushEvery == FlushEvery / 2) flush_armed = 1;
    if (flush_armed && !flushing && holds_reclaimed_result()) begin
      flush_armed = 0;
      flushing = 1;
      flush_raised++;
      flush_began = cycle;
      part_flush[reclaim_part] = 1'b1;
    end else if (flushing && cycle >= flush_began + 4 && !part_busy[SideB][reclaim_part]) begin
      flushing = 0;
      part_flush[reclaim_part] = 1'b0;
      if (cycle - flush_began > longest_flush) longest_flush = cycle - flush_began;
    end
    if (cycle >= WatchdogCycles) $fatal(1, "tb_ksc_wb_reclaim: watchdog expired at cycle %0d", cycle);
    for (int k = 0; k < NumPools; k++) begin
      ordinary_credit[k] += ordinary_back[k];
      reclaim_credit[k] += reclaim_back[k];
      drop_credit[k] += drop_back[k];
    end
    for (int b = 0; b < NumBanks; b++) begin
      ordinary_place[b] += place_back[b];
      reclaim_place[b] += reclaim_place_back[b];
      for (int s = 0; s < Sides; s++) begin
        if (clear_done[s][b]) clr_req[s][b].valid = 1'b0;
      end
    end

    // Vary the shared conditions
    if (traffic_on) begin
      wr_blocked = ($urandom_range(0, 99) < blocked_percent) ? 4'($urandom()) : '0;
      if (cycle % 6 == 0) begin
        for (int b = 0; b < NumBanks; b++) begin
          ld_lend[b].valid = 1'($urandom());
          do begin
            ld_lend[b].part = part_t'($urandom());
          end while (ld_lend[b].part == part_t'(reclaim_part));
          ld_lend[b].reclaimed = 1'b0;
        end
      end
      if (cycle % 50 == 0) begin
        int unsigned order[NumParts];
        order = '{0, 1, 2, 3};
        order.shuffle();
        for (int p = 0; p < NumParts; p++) begin
          rank.pos[order[p]] = PartW'(p);
          rank.in_budget[p]  = (p != reclaim_part);
        end
      end
      if (cycle % 400 == 0) bank_spread = ($urandom_range(0, 1) == 0) ? 2 : NumBanks;
    end else begin
      wr_blocked = '0;
      ld_lend = '0;
    end
  endtask

  function automatic int unsigned left_of(int side);
    int unsigned count;
    count = 0;
    foreach (expect_q[key]) begin
      if (key.substr(0, 0) == ((side == SideA) ? "0" : "1")) count++;
    end
    for (int b = 0; b < NumBanks; b++) count += held[side][b][0].size() + held[side][b][1].size();
    return count;
  endfunction

  function automatic int unsigned unsent();
    int unsigned count;
    count = load_q[0].size() + load_q[1].size();
    for (int k = 0; k < NumPools; k++) begin
      count += queued[k][0].size() + queued[k][1].size() + planned[k].size() + drop_q[k].size() +
          half1[k][0].size() + half1[k][1].size();
    end
    return count;
  endfunction

  // ------------------------------------------------------------------
  // Main sequence
  // ------------------------------------------------------------------

  initial begin
    int unsigned reclaimed_sent;
    int unsigned reclaimed_loads_sent;
    int start;
    void'($value$plusargs("reclaim_part=%d", reclaim_part));
    void'($value$plusargs("send_percent=%d", send_percent));
    void'($value$plusargs("blocked_percent=%d", blocked_percent));
    void'($value$plusargs("clear_percent=%d", clear_percent));
    $display("tb_ksc_wb_reclaim: partition %0d reclaims, %0d%% send rate, %0d%% blocked cycles, %0d%% clear rate",
             reclaim_part, send_percent, blocked_percent, clear_percent);

    for (int s = 0; s < Sides; s++) begin
      rsp[s] = '0;
      drop[s] = '0;
      ld_wr[s] = '0;
      clr_req[s] = '0;
      retired[s] = '{0, 0};
      loads_written[s] = '{0, 0};
    end
    ld_lend = '0;
    wr_blocked = '0;
    part_flush = '0;
    rank = '0;
    for (int p = 0; p < NumParts; p++) begin
      rank.pos[p] = PartW'(p);
      rank.in_budget[p] = (p != reclaim_part);
    end
    for (int s = 0; s < NumSlots; s++) begin
      slot_info[s] = '0;
      slot_info[s].launch_id = 16'($urandom());
      slot_info[s].part = part_t'(s);
      next_seq[s] = '0;
    end
    for (int k = 0; k < NumPools; k++) begin
      ordinary_credit[k] = PoolEntries;
      reclaim_credit[k] = ReclaimPoolEntries;
      drop_credit[k] = DropPoolEntries;
    end
    for (int b = 0; b < NumBanks; b++) begin
      ordinary_place[b] = LdWrSlots;
      reclaim_place[b] = 1;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    // Keep both queues of every kind topped up while the traffic runs
    $display("tb_ksc_wb_reclaim: %0d cycles of in-budget traffic, reclaimed traffic on side B",
             Cycles);
    traffic_on = 1;
    reclaimed_sent = 0;
    reclaimed_loads_sent = 0;
    for (int i = 0; i < Cycles; i++) begin
      for (int k = 0; k < NumPools; k++) begin
        if (queued[k][0].size() < 3) queued[k][0].push_back(make_inst(k, 0, bank_spread));
        if (queued[k][1].size() < 2) begin
          queued[k][1].push_back(make_inst(k, 1, bank_spread));
          reclaimed_sent++;
        end
        if (drop_q[k].size() < 1) drop_q[k].push_back(make_drop(k));
      end
      if (load_q[0].size() < 3 && $urandom_range(0, 2) == 0) load_q[0].push_back(make_load(0, bank_spread));
      if (load_q[1].size() < 2) begin
        load_q[1].push_back(make_load(1, bank_spread));
        reclaimed_loads_sent++;
      end
      step();
      if (i % 1500 == 1499) begin
        $display("tb_ksc_wb_reclaim: cycle %0d, side A retired %0d, side B %0d in-budget and %0d reclaimed, %0d errors",
                 cycle, retired[SideA][0], retired[SideB][0], retired[SideB][1], errors);
      end
    end

    // Drain both sides
    traffic_on = 0;
    start = cycle;
    while ((unsent() != 0 || left_of(SideA) != 0 || left_of(SideB) != 0) &&
           cycle - start < DrainCycles) begin
      step();
    end
    for (int i = 0; i < 40; i++) step();
    if (unsent() != 0) fail($sformatf("%0d results or loads never sent", unsent()));
    if (left_of(SideA) != 0 || left_of(SideB) != 0) begin
      fail($sformatf("side A left %0d and side B %0d results or loads unwritten", left_of(SideA),
                     left_of(SideB)));
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (clr_req[SideA][b].valid || clr_req[SideB][b].valid) fail($sformatf("clear of bank %0d not served", b));
    end
    if (retired[SideB][1] == 0 || loads_written[SideB][1] == 0) begin
      fail("side B wrote no reclaimed result or no reclaimed load");
    end
    if (retired[SideA][0] != retired[SideB][0] || loads_written[SideA][0] != loads_written[SideB][0]) begin
      fail("sides A and B retired or wrote different numbers of in-budget results");
    end

    if (flush_raised == 0 || reclaimed_killed == 0) fail("no reclaimed result retired under a flush");
    if (drops_retired == 0 || drops_retired != drops_sent || drops_beside_half0 == 0) begin
      fail($sformatf("%0d drops sent, %0d retired, %0d beside an in-budget half 0", drops_sent,
                     drops_retired, drops_beside_half0));
    end
    $display("tb_ksc_wb_reclaim: %0d drops sent to side B, %0d beside an in-budget half 0, %0d retired",
             drops_sent, drops_beside_half0, drops_retired);
    $display("tb_ksc_wb_reclaim: %0d cycles, %0d in-budget events compared", cycle, compared_events);
    $display("tb_ksc_wb_reclaim: %0d flushes of partition %0d, %0d reclaimed results retired killed or faulted under them, %0d reclaimed loads dropped, longest flush %0d cycles",
             flush_raised, reclaim_part, reclaimed_killed, reclaimed_dropped, longest_flush);
    $display("tb_ksc_wb_reclaim: side A retired %0d results and wrote %0d loads, side B the same and %0d reclaimed results and %0d reclaimed loads",
             retired[SideA][0], loads_written[SideA][0], retired[SideB][1], loads_written[SideB][1]);
    if (mismatches.size() != 0) begin
      $display("tb_ksc_wb_reclaim: first mismatch at cycle %0d", first_mismatch);
      foreach (mismatches[what]) begin
        $display("tb_ksc_wb_reclaim:   %s differs in %0d cycles", what, mismatches[what]);
      end
    end
    if (errors != 0) $fatal(1, "tb_ksc_wb_reclaim: FAIL, %0d errors", errors);
    $display("tb_ksc_wb_reclaim: PASS");
    $finish;
  end

endmodule
