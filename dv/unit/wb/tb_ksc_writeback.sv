// Writeback arbiter unit test

`timescale 1ns / 1ps

module tb_ksc_writeback;
  import ksc_isa_pkg::*;
  import ksc_pkg::*;

  localparam int unsigned NumPools = 2;
  localparam time Period = 2.5ns;

  logic clk;
  logic rst_n;
  pipe_rsp_t [NumPools-1:0] rsp;
  pipe_drop_t [NumPools-1:0] drop;
  pool_credit_t [NumPools-1:0] credit;
  ld_wr_t ld_wr;
  logic [NumBanks-1:0] ld_wr_free;
  logic [NumBanks-1:0] ld_wr_reclaim_free;
  ld_lend_t [NumBanks-1:0] ld_lend;
  clr_req_t [NumBanks-1:0] clr_req;
  logic [NumBanks-1:0] clr_ready;
  logic [NumBanks-1:0] wr_blocked;
  rank_t rank;
  slot_info_t [NumSlots-1:0] slot_info;
  rf_wr_t [NumBanks-1:0] rf_wr;
  pred_wr_t [NumPredWr-1:0] pred_wr;
  sb_clr_t [NumPools-1:0] sb_clr;
  retire_t [NumPools-1:0] retire;
  logic [NumParts-1:0] part_flush;
  logic [NumParts-1:0] part_busy;

  ksc_writeback u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .int_rsp_i        (rsp[0]),
      .fma_rsp_i        (rsp[1]),
      .int_drop_i       (drop[0]),
      .fma_drop_i       (drop[1]),
      .int_pool_credit_o(credit[0]),
      .fma_pool_credit_o(credit[1]),
      .ld_wr_i          (ld_wr),
      .ld_wr_free_o     (ld_wr_free),
      .ld_wr_reclaim_free_o(ld_wr_reclaim_free),
      .ld_lend_i        (ld_lend),
      .clr_req_i        (clr_req),
      .clr_ready_o      (clr_ready),
      .wr_blocked_i     (wr_blocked),
      .rank_i           (rank),
      .slot_info_i      (slot_info),
      .rf_wr_o          (rf_wr),
      .pred_wr_o        (pred_wr),
      .int_sb_clr_o     (sb_clr[0]),
      .fma_sb_clr_o     (sb_clr[1]),
      .int_retire_o     (retire[0]),
      .fma_retire_o     (retire[1]),
      .part_flush_i     (part_flush),
      .part_busy_o      (part_busy)
  );

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  // One instruction result as the testbench expects it
  typedef struct {
    meta_t      meta;
    mask_t      mask;
    warp_data_t data;
    mask_t      pred;
    int         pool;
    int         sent_cycle;
    int         kind;
  } inst_t;

  // Pool entry kinds, as the credit bits name them
  localparam int KindOrdinary = 0;
  localparam int KindReclaim = 1;
  localparam int KindDrop = 2;

  int errors = 0;
  int cycle = 0;
  int retired[NumPools];
  int flushed_faults = 0;
  int flushed_kills = 0;
  int writes_checked = 0;
  int loads_written = 0;
  int clears_written = 0;
  int credits[NumPools];
  int reclaim_credits[NumPools];
  int drop_credits[NumPools];
  int reclaim_retired = 0;
  int drops_retired = 0;
  int drops_faulted = 0;
  int drops_beside_half0 = 0;
  int drops_flushed = 0;
  int drop_kinds_retired[3] = '{0, 0, 0};
  inst_t pending_drop[NumPools][$];
  int reclaim_picks_checked = 0;
  logic [SeqW-1:0] next_seq[NumSlots];
  inst_t expect_q[string];
  inst_t pending[NumPools][$];
  inst_t second_half[NumPools][$];
  int retire_cycle[string];
  int sent_at[string];

  function automatic string key_of(int pool, slot_t slot, logic [SeqW-1:0] seq);
    return $sformatf("%0d/%0d/%0d", pool, slot, seq);
  endfunction

  function automatic logic [DataW-1:0] rotl(logic [DataW-1:0] value, int amount);
    if (amount == 0) return value;
    return (value << amount) | (value >> (DataW - amount));
  endfunction

  // Expected signature of a result, from the retire trace rule
  function automatic logic [DataW-1:0] sig_of(inst_t inst, logic killed);
    logic [DataW-1:0] sig;
    sig = '0;
    if (killed || inst.meta.trap != TRAP_NONE) return '0;
    for (int l = 0; l < WarpSize; l++) begin
      if (inst.mask[l]) begin
        if (inst.meta.wr_kind == WR_REG) sig ^= rotl(inst.data[l], l);
        else if (inst.meta.wr_kind == WR_PRED) sig ^= rotl(32'(inst.pred[l]), l);
      end
    end
    return sig;
  endfunction

  // Cause of a retire: a flush keeps a fault and turns every other result into a kill
  function automatic trap_cause_e flushed_cause(inst_t inst, logic killed);
    if (!killed) return inst.meta.trap;
    return (inst.meta.trap == TRAP_FAULT) ? TRAP_FAULT : TRAP_KILLED;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Build a random instruction result
  function automatic inst_t make_inst(int pool, part_t part, wr_kind_e kind, logic [BankW-1:0] bank,
                                      trap_cause_e trap);
    inst_t inst;
    slot_t slot;
    slot = slot_t'({$urandom_range(0, 7), part});
    inst.meta = '0;
    inst.meta.slot = slot;
    inst.meta.part = part;
    inst.meta.seq = next_seq[slot];
    next_seq[slot]++;
    inst.meta.pc = $urandom() & ~32'h7;
    inst.meta.reclaimed = ($urandom_range(0, 7) == 0);
    inst.meta.win = win_t'($urandom());
    inst.meta.wr_kind = kind;
    inst.meta.rd = 6'($urandom());
    inst.meta.dst_bank = bank;
    inst.meta.dst_row = 7'($urandom());
    inst.meta.trap = trap;
    inst.mask = ($urandom_range(0, 3) == 0) ? '1 : $urandom();
    for (int l = 0; l < WarpSize; l++) begin
      inst.data[l] = inst.mask[l] ? $urandom() : '0;
      inst.pred[l] = inst.mask[l] ? 1'($urandom()) : 1'b0;
    end
    inst.pool = pool;
    inst.kind = inst.meta.reclaimed ? KindReclaim : KindOrdinary;
    return inst;
  endfunction

  // Build a killed reclaimed instruction for a drop port, with an empty mask
  function automatic inst_t make_drop(int pool, part_t part, wr_kind_e kind, trap_cause_e trap);
    inst_t inst;
    inst = make_inst(pool, part, kind, BankW'($urandom()), trap);
    inst.meta.reclaimed = 1'b1;
    inst.mask = '0;
    inst.data = '0;
    inst.pred = '0;
    inst.kind = KindDrop;
    return inst;
  endfunction

  function automatic inst_t random_drop(int pool);
    wr_kind_e kinds[3] = '{WR_REG, WR_PRED, WR_NONE};
    return make_drop(pool, part_t'($urandom()), kinds[$urandom_range(0, 2)],
                     ($urandom_range(0, 3) == 0) ? TRAP_FAULT : TRAP_KILLED);
  endfunction

  task automatic send_drop(inst_t inst);
    pending_drop[inst.pool].push_back(inst);
  endtask

  function automatic inst_t random_inst(int pool, int bank_spread);
    int pick;
    wr_kind_e kind;
    trap_cause_e trap;
    pick = $urandom_range(0, 19);
    kind = (pick < 14) ? WR_REG : (pick < 17) ? WR_PRED : WR_NONE;
    trap = ($urandom_range(0, 24) == 0) ? TRAP_FAULT : TRAP_NONE;
    return make_inst(
        pool, part_t'($urandom()), kind, BankW'($urandom_range(0, bank_spread - 1)), trap
    );
  endfunction

  // Queue an instruction for dispatch into its pool
  task automatic send(inst_t inst);
    inst.kind = inst.meta.reclaimed ? KindReclaim : KindOrdinary;
    pending[inst.pool].push_back(inst);
  endtask

  function automatic logic has_credit(int pool, inst_t inst);
    return inst.meta.reclaimed ? (reclaim_credits[pool] > 0) : (credits[pool] > 0);
  endfunction

  // Drive pipe outputs, half 0 then half 1, only with a credit of the result's kind. An ordinary
  // result never waits for a reclaim credit.
  task automatic drive_pipes();
    for (int k = 0; k < NumPools; k++) begin
      drop[k] = '0;
      if (pending_drop[k].size() != 0 && drop_credits[k] > 0) begin
        inst_t inst;
        inst = pending_drop[k].pop_front();
        inst.sent_cycle = cycle;
        drop_credits[k]--;
        drop[k].valid = 1'b1;
        drop[k].meta = inst.meta;
        expect_q[key_of(k, inst.meta.slot, inst.meta.seq)] = inst;
        sent_at[key_of(k, inst.meta.slot, inst.meta.seq)] = cycle;
      end
    end
    for (int k = 0; k < NumPools; k++) begin
      rsp[k] = '0;
      if (second_half[k].size() != 0) begin
        inst_t inst;
        inst = second_half[k].pop_front();
        rsp[k].valid = 1'b1;
        rsp[k].half = 1'b1;
        rsp[k].meta = inst.meta;
        for (int l = 0; l < HalfLanes; l++) begin
          rsp[k].mask[l]   = inst.mask[l+HalfLanes];
          rsp[k].result[l] = inst.data[l+HalfLanes];
          rsp[k].pred[l]   = inst.pred[l+HalfLanes];
        end
      end else begin
        inst_t inst;
        int    next;
        next = -1;
        foreach (pending[k][i]) begin
          if (has_credit(k, pending[k][i])) begin
            next = i;
            break;
          end
        end
        if (next < 0) continue;
        inst = pending[k][next];
        pending[k].delete(next);
        inst.sent_cycle = cycle;
        if (inst.meta.reclaimed) reclaim_credits[k]--;
        else credits[k]--;
        rsp[k].valid = 1'b1;
        rsp[k].half  = 1'b0;
        rsp[k].meta  = inst.meta;
        for (int l = 0; l < HalfLanes; l++) begin
          rsp[k].mask[l]   = inst.mask[l];
          rsp[k].result[l] = inst.data[l];
          rsp[k].pred[l]   = inst.pred[l];
        end
        expect_q[key_of(k, inst.meta.slot, inst.meta.seq)] = inst;
        sent_at[key_of(k, inst.meta.slot, inst.meta.seq)] = cycle;
        second_half[k].push_back(inst);
      end
      if (drop[k].valid && rsp[k].valid && !rsp[k].half) drops_beside_half0++;
    end
  endtask

  // Load write as the memory pipe sent it
  typedef struct {
    ld_wr_t wr;
    int     id;
    int     sent;
  } sent_t;

  sent_t load_q[$];
  sent_t held[NumBanks][$];
  sent_t held_reclaim[NumBanks][$];
  int bank_credit[NumBanks];
  int reclaim_place[NumBanks];
  int reclaim_loads_written = 0;
  int next_load_id = 0;
  int load_done[int];
  int loads_dropped = 0;
  int reclaim_loads_dropped = 0;
  logic [NumParts-1:0] flush_hist[2];

  // Outputs as they left the last clock edge
  typedef struct packed {
    pool_credit_t [NumPools-1:0] credit;
    logic [NumBanks-1:0]      ld_wr_free;
    logic [NumBanks-1:0]      ld_wr_reclaim_free;
    logic [NumBanks-1:0]      clr_ready;
    rf_wr_t [NumBanks-1:0]    rf_wr;
    pred_wr_t [NumPredWr-1:0] pred_wr;
    sb_clr_t [NumPools-1:0]   sb_clr;
    retire_t [NumPools-1:0]   retire;
    logic [NumParts-1:0]      part_busy;
  } outputs_t;

  outputs_t edge_outputs;
  logic edge_valid = 1'b0;

  function automatic outputs_t sample_outputs();
    outputs_t now;
    now.credit = credit;
    now.ld_wr_free = ld_wr_free;
    now.ld_wr_reclaim_free = ld_wr_reclaim_free;
    now.clr_ready = clr_ready;
    now.rf_wr = rf_wr;
    now.pred_wr = pred_wr;
    now.sb_clr = sb_clr;
    now.retire = retire;
    now.part_busy = part_busy;
    return now;
  endfunction

  // Queue a load write for the memory pipe model, which sends it once its bank has a place. A
  // reclaimed load goes to the reclaim place of its bank at its own class.
  function automatic int queue_load(part_t owner, logic [BankW-1:0] bank, logic reclaimed);
    sent_t load;
    load.wr = '0;
    load.wr.valid = 1'b1;
    load.wr.bank = bank;
    load.wr.row = 7'($urandom());
    load.wr.mask = $urandom();
    for (int l = 0; l < WarpSize; l++) load.wr.data[l] = $urandom();
    load.wr.owner = owner;
    load.wr.part = owner;
    load.wr.reclaimed = reclaimed;
    load.wr.own_reclaimed = reclaimed;
    load.id = next_load_id++;
    load.sent = -1;
    load_q.push_back(load);
    return load.id;
  endfunction

  // Send the oldest queued load write whose bank has a place of its kind
  task automatic drive_load();
    ld_wr = '0;
    foreach (load_q[i]) begin
      if (load_q[i].wr.own_reclaimed ? (reclaim_place[load_q[i].wr.bank] > 0) :
                                       (bank_credit[load_q[i].wr.bank] > 0)) begin
        sent_t load;
        load = load_q[i];
        load_q.delete(i);
        load.sent = cycle;
        ld_wr = load.wr;
        if (load.wr.own_reclaimed) begin
          reclaim_place[load.wr.bank]--;
          held_reclaim[load.wr.bank].push_back(load);
        end else begin
          bank_credit[load.wr.bank]--;
          held[load.wr.bank].push_back(load);
        end
        break;
      end
    end
  endtask

  // Check the outputs of one cycle against the expectations. Writes, releases and retires leave
  // one cycle after their grant. A clear is granted one cycle and acknowledged in the next,
  // together with its write. A held load write pulses its place back in the cycle of its write.
  int phase;
  int clr_phase[NumBanks];
  logic [NumBanks-1:0] clr_waited = '0;
  logic [NumBanks-1:0] clr_due = '0;
  int last_phase = -1;
  pool_credit_t [NumPools-1:0] credit_seen;
  logic [NumBanks-1:0] clr_taken;
  logic [NumBanks-1:0] free_seen;
  logic [NumBanks-1:0] reclaim_free_seen;
  logic [NumBanks-1:0] blocked_granted = '0;
  logic [NumParts-1:0] flush_granted = '0;

  // Keys at the bank ports in the cycle before, -1 where no held load write competed. They are
  // only kept while the rank and the lends have been steady for three cycles.
  int port_load_key[NumBanks];
  int port_pool_key[NumPools];
  rank_t rank_before = '0;
  int steady_since = 0;
  int port_checks = 0;

  // In-budget demand at each bank port in the cycle before: a held load write that competed or a
  // clear not yet granted. A reclaimed write may take the port only without either.
  logic [NumBanks-1:0] port_load_wants = '0;
  logic [NumBanks-1:0] port_clear_live = '0;
  int reclaim_port_checks = 0;

  // Ordinary entries of each pool that could be picked one and two cycles before. A reclaim entry
  // is picked only when every one of them drained in that cycle.
  string eligible_hist[NumPools][2][$];

  function automatic logic inst_eligible(inst_t inst);
    logic needs_bank;
    if (inst.sent_cycle + 2 > cycle) return 1'b0;
    needs_bank = !part_flush[inst.meta.part] && inst.meta.trap == TRAP_NONE &&
                 inst.meta.wr_kind == WR_REG;
    return !(needs_bank && wr_blocked[inst.meta.dst_bank]);
  endfunction

  task automatic check_cycle();
    int pool_writes[NumBanks];
    if (edge_valid && sample_outputs() != edge_outputs) begin
      fail("an output changed after the inputs of the cycle were driven");
    end
    credit_seen = credit;
    clr_taken   = clr_ready;
    free_seen   = ld_wr_free;
    reclaim_free_seen = ld_wr_reclaim_free;
    for (int b = 0; b < NumBanks; b++) begin
      pool_writes[b] = 0;
      if (rf_wr[b].valid && blocked_granted[b]) fail($sformatf("write to blocked bank %0d", b));
      if (clr_due[b] && !clr_ready[b]) begin
        fail($sformatf("clear of bank %0d not served in the reserved cycle", b));
      end
      if (clr_ready[b]) begin
        if (!clr_req[b].valid) fail("clear ready without request");
        if (!(rf_wr[b].valid && rf_wr[b].row == clr_req[b].row && rf_wr[b].mask == '1 &&
              rf_wr[b].data == '0))
          fail($sformatf("clear write wrong on bank %0d", b));
        clr_phase[b] = last_phase;
        clears_written++;
      end
    end
    for (int k = 0; k < NumPools; k++) begin
      if (retire[k].valid) begin
        string key;
        inst_t inst;
        logic  killed;
        key = key_of(k, retire[k].slot, retire[k].seq);
        if (!expect_q.exists(key)) begin
          fail($sformatf("unexpected or repeated retire %s", key));
          continue;
        end
        inst = expect_q[key];
        expect_q.delete(key);
        retire_cycle[key] = cycle;
        retired[k]++;
        killed = flush_granted[inst.meta.part];
        if (retire[k].part != inst.meta.part || retire[k].pc != inst.meta.pc ||
            retire[k].reclaimed != inst.meta.reclaimed ||
            retire[k].launch_id != slot_info[inst.meta.slot].launch_id) begin
          fail($sformatf("retire fields wrong for %s", key));
        end
        if (retire[k].win != inst.meta.win) begin
          fail($sformatf(
               "retire win %0d for %s, dispatched with %0d", retire[k].win, key, inst.meta.win));
        end
        if (retire[k].cause != flushed_cause(inst, killed)) begin
          fail($sformatf("retire cause %s for %s, expected %s", retire[k].cause.name(), key,
                         flushed_cause(inst, killed).name()));
        end
        if (killed && retire[k].cause == TRAP_FAULT) flushed_faults++;
        if (killed && retire[k].cause == TRAP_KILLED) flushed_kills++;
        if (retire[k].sig != sig_of(inst, killed)) begin
          fail($sformatf(
               "signature %h, expected %h for %s", retire[k].sig, sig_of(inst, killed), key));
        end
        if (credit[k].ordinary != (inst.kind == KindOrdinary) ||
            credit[k].reclaim != (inst.kind == KindReclaim) ||
            credit[k].drop != (inst.kind == KindDrop)) begin
          fail($sformatf("credit %b of the wrong kind for %s (kind %0d)", credit[k], key, inst.kind));
        end
        if (inst.kind == KindDrop) begin
          drops_retired++;
          drop_kinds_retired[inst.meta.wr_kind]++;
          if (retire[k].cause == TRAP_FAULT) drops_faulted++;
          if (killed) drops_flushed++;
          if (cycle < inst.sent_cycle + 3) begin
            fail($sformatf("drop %s retired %0d cycles after it arrived", key,
                           cycle - inst.sent_cycle));
          end
        end
        if (inst.meta.reclaimed) begin
          reclaim_retired++;
          foreach (eligible_hist[k][1][i]) begin
            string waiting;
            waiting = eligible_hist[k][1][i];
            if (!(retire_cycle.exists(waiting) && retire_cycle[waiting] == cycle - 1)) begin
              fail($sformatf("reclaimed %s picked over in-budget %s", key, waiting));
            end
          end
          reclaim_picks_checked++;
        end
        if (inst.meta.wr_kind == WR_NONE) begin
          if (sb_clr[k].valid) fail("scoreboard release for WR_NONE");
        end else if (!(sb_clr[k].valid && sb_clr[k].slot == inst.meta.slot &&
                       sb_clr[k].kind == inst.meta.wr_kind && sb_clr[k].idx == inst.meta.rd)) begin
          fail($sformatf("scoreboard release wrong for %s", key));
        end
        if (!killed && inst.meta.trap == TRAP_NONE && inst.meta.wr_kind == WR_REG) begin
          logic [BankW-1:0] b;
          b = inst.meta.dst_bank;
          if (!(rf_wr[b].valid && rf_wr[b].row == inst.meta.dst_row && rf_wr[b].mask == inst.mask &&
                rf_wr[b].data == inst.data) || clr_ready[b]) begin
            fail($sformatf("register write wrong for %s", key));
          end
          if (inst.meta.reclaimed) begin
            reclaim_port_checks++;
            if (port_load_wants[b] || port_clear_live[b]) begin
              fail($sformatf("reclaimed %s took bank %0d from an in-budget load write or a clear",
                             key, b));
            end
          end else if (port_load_key[b] >= 0) begin
            port_checks++;
            if (port_load_key[b] > port_pool_key[k]) begin
              fail($sformatf(
                   "%s won bank %0d at standing %0d over a held load write at %0d",
                   key,
                   b,
                   port_pool_key[k],
                   port_load_key[b]
                   ));
            end
          end
          pool_writes[b]++;
          writes_checked++;
        end
        if (!killed && inst.meta.trap == TRAP_NONE && inst.meta.wr_kind == WR_PRED) begin
          if (!(pred_wr[k].valid && pred_wr[k].slot == inst.meta.slot &&
                pred_wr[k].idx == inst.meta.rd[1:0] && pred_wr[k].mask == inst.mask &&
                pred_wr[k].value == inst.pred)) begin
            fail($sformatf("predicate write wrong for %s", key));
          end
        end else if (pred_wr[k].valid) begin
          fail("unexpected predicate write");
        end
      end else begin
        if (credit[k] != '0) fail("credit without retire");
        if (sb_clr[k].valid || pred_wr[k].valid) fail("release or predicate write without retire");
      end
    end

    // Match each returned place with the oldest write held for its bank, ordinary or reclaim
    for (int b = 0; b < NumBanks; b++) begin
      logic  load_wrote;
      sent_t returned[$];
      int    writer;
      load_wrote = 1'b0;
      writer = -1;
      if (ld_wr_free[b]) begin
        if (held[b].size() == 0) fail($sformatf("place of bank %0d returned with no load write held", b));
        else returned.push_back(held[b].pop_front());
      end
      if (ld_wr_reclaim_free[b]) begin
        if (held_reclaim[b].size() == 0) begin
          fail($sformatf("reclaim place of bank %0d returned with no load write held", b));
        end else begin
          returned.push_back(held_reclaim[b].pop_front());
        end
      end
      if (rf_wr[b].valid && !clr_ready[b] && pool_writes[b] == 0 && returned.size() != 0) begin
        foreach (returned[i]) begin
          if (writer < 0 && rf_wr[b].row == returned[i].wr.row &&
              rf_wr[b].mask == returned[i].wr.mask && rf_wr[b].data == returned[i].wr.data) begin
            writer = i;
          end
        end
        if (writer < 0) fail($sformatf("bank %0d written out of order or wrong by a load", b));
      end
      foreach (returned[i]) begin
        sent_t head;
        head = returned[i];
        if (cycle < head.sent + 2) begin
          fail($sformatf(
               "place of bank %0d returned %0d cycles after its write arrived",
               b,
               cycle - head.sent
               ));
        end
        if (i == writer) begin
          load_wrote = 1'b1;
          if (flush_hist[1][head.wr.owner]) begin
            fail($sformatf(
                 "load %0d of flushed partition %0d written after the first cycle of the flush",
                 head.id,
                 head.wr.owner
                 ));
          end
          if (head.wr.own_reclaimed) begin
            reclaim_loads_written++;
            reclaim_port_checks++;
            if (port_load_wants[b] || port_clear_live[b]) begin
              fail($sformatf("reclaimed load %0d took bank %0d from an in-budget load write or a clear",
                             head.id, b));
            end
          end
          loads_written++;
        end else begin
          if (!(flush_hist[0][head.wr.owner] || flush_hist[1][head.wr.owner])) begin
            fail($sformatf(
                 "load %0d for bank %0d returned its place unwritten without a flush", head.id, b
                 ));
          end
          loads_dropped++;
          if (head.wr.own_reclaimed) reclaim_loads_dropped++;
        end
        load_done[head.id] = cycle;
      end
      if (rf_wr[b].valid && !clr_ready[b] && !load_wrote && pool_writes[b] != 1) begin
        fail($sformatf("bank %0d written by no retiring result or returned place", b));
      end

      // A clear outside the reserved cycle must not take the bank from a held load write
      if (clr_ready[b] && last_phase != 0 && !blocked_granted[b] && held[b].size() != 0 &&
          held[b][0].sent <= cycle - 2 && !flush_hist[1][held[b][0].wr.owner]) begin
        fail($sformatf("clear took a non-reserved cycle of bank %0d from a held load write", b));
      end
    end

    // Keep what this cycle granted for the outputs of the next
    last_phase = phase;
    // A clear that waited since the cycle before must win the reserved cycle
    for (int b = 0; b < NumBanks; b++) begin
      clr_due[b] = phase == 0 && clr_waited[b] && clr_req[b].valid && !clr_ready[b] && !wr_blocked[b];
      clr_waited[b] = clr_req[b].valid && !clr_ready[b];
    end
    // Note the keys of this cycle's arbitration, which takes the rank of the cycle before
    for (int b = 0; b < NumBanks; b++) begin
      port_load_key[b] = -1;
      if (cycle - steady_since >= 3 && held[b].size() != 0 && held[b][0].sent <= cycle - 1 &&
          !flush_hist[0][held[b][0].wr.owner] && !wr_blocked[b]) begin
        port_load_key[b] = standing_in(rank_before, held[b][0].wr.part, held[b][0].wr.reclaimed);
        if (ld_lend[b].valid && standing_in(
                rank_before, ld_lend[b].part, ld_lend[b].reclaimed
            ) > port_load_key[b]) begin
          port_load_key[b] = standing_in(rank_before, ld_lend[b].part, ld_lend[b].reclaimed);
        end
      end
    end
    for (int k = 0; k < NumPools; k++) port_pool_key[k] = lent_standing_in(rank_before, k);
    rank_before = rank;
    for (int b = 0; b < NumBanks; b++) begin
      port_load_wants[b] = held[b].size() != 0 && held[b][0].sent <= cycle - 1 &&
                           !flush_hist[0][held[b][0].wr.owner];
      port_clear_live[b] = clr_req[b].valid && !clr_ready[b];
    end
    for (int k = 0; k < NumPools; k++) begin
      eligible_hist[k][1] = eligible_hist[k][0];
      eligible_hist[k][0].delete();
      foreach (expect_q[key]) begin
        if (expect_q[key].pool == k && !expect_q[key].meta.reclaimed &&
            inst_eligible(expect_q[key])) begin
          eligible_hist[k][0].push_back(key);
        end
      end
    end

    blocked_granted = wr_blocked;
    flush_granted = part_flush;
    flush_hist[1] = flush_hist[0];
    flush_hist[0] = part_flush;
  endtask

  // Run one clock: inputs were set after the last edge, check before the next
  task automatic step();
    drive_pipes();
    drive_load();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #0.05;
    edge_outputs = sample_outputs();
    edge_valid   = 1'b1;
    #0.05;
    cycle++;
    phase = (phase + 1) % ReservedPeriod;
    for (int k = 0; k < NumPools; k++) begin
      if (credit_seen[k].ordinary) credits[k]++;
      if (credit_seen[k].reclaim) reclaim_credits[k]++;
      if (credit_seen[k].drop) drop_credits[k]++;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (free_seen[b]) bank_credit[b]++;
      if (reclaim_free_seen[b]) reclaim_place[b]++;
      if (clr_taken[b]) clr_req[b].valid = 1'b0;
    end
  endtask

  function automatic logic clears_waiting();
    for (int b = 0; b < NumBanks; b++) begin
      if (clr_req[b].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int loads_left();
    int count;
    count = load_q.size();
    for (int b = 0; b < NumBanks; b++) count += held[b].size() + held_reclaim[b].size();
    return count;
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((expect_q.size() != 0 || pending[0].size() != 0 || pending[1].size() != 0 ||
            pending_drop[0].size() != 0 || pending_drop[1].size() != 0 ||
            loads_left() != 0) && cycle - start < limit) begin
      step();
    end
    if (expect_q.size() != 0 || pending[0].size() != 0 || pending[1].size() != 0 ||
        pending_drop[0].size() != 0 || pending_drop[1].size() != 0) begin
      fail($sformatf("%0d results not retired after %0d cycles", expect_q.size(), limit));
    end
    if (loads_left() != 0)
      fail($sformatf("%0d load writes not written after %0d cycles", loads_left(), limit));
  endtask

  // Order requests by the common rule, larger first: in-budget before reclaimed, then rank
  function automatic int standing_in(rank_t order, part_t part, logic reclaimed);
    return (reclaimed ? 0 : NumParts) + NumParts - 1 - int'(order.pos[part]);
  endfunction

  function automatic int standing(part_t part, logic reclaimed);
    return standing_in(rank, part, reclaimed);
  endfunction

  // Lend a pool the best standing of its occupied ordinary entries, or the top one when every
  // ordinary entry is occupied
  function automatic int lent_standing_in(rank_t order, int pool);
    int best;
    int occupied;
    best = -1;
    occupied = 0;
    foreach (expect_q[key]) begin
      if (expect_q[key].pool == pool && !expect_q[key].meta.reclaimed) begin
        occupied++;
        if (standing_in(order, expect_q[key].meta.part, expect_q[key].meta.reclaimed) > best) begin
          best = standing_in(order, expect_q[key].meta.part, expect_q[key].meta.reclaimed);
        end
      end
    end
    return (occupied == PoolEntries) ? 2 * NumParts - 1 : best;
  endfunction

  function automatic int lent_standing(int pool);
    return lent_standing_in(rank, pool);
  endfunction

  // Leave a partition 3 result for bank 0 in the INT pool behind a drained partition 0 result
  task automatic hold_behind_freed_entry(output string low_key);
    inst_t low;
    inst_t high;
    string high_key;
    wr_blocked[0] = 1'b1;
    low = make_inst(0, 2'd3, WR_REG, 2'd0, TRAP_NONE);
    low.meta.reclaimed = 1'b0;
    high = make_inst(0, 2'd0, WR_REG, 2'd1, TRAP_NONE);
    high.meta.reclaimed = 1'b0;
    low_key = key_of(0, low.meta.slot, low.meta.seq);
    high_key = key_of(0, high.meta.slot, high.meta.seq);
    send(low);
    send(high);
    repeat (12) step();
    if (!retire_cycle.exists(high_key))
      fail("partition 0 result did not drain past a blocked bank");
    if (retire_cycle.exists(low_key)) fail("result written to a blocked bank");
  endtask

  task automatic set_rank(part_t first, part_t second, part_t third, part_t fourth);
    rank = '0;
    rank.pos[first] = 2'd0;
    rank.pos[second] = 2'd1;
    rank.pos[third] = 2'd2;
    rank.pos[fourth] = 2'd3;
    rank.in_budget = '1;
    steady_since = cycle;
  endtask

  initial begin
    rsp = '0;
    drop = '0;
    ld_wr = '0;
    ld_lend = '0;
    clr_req = '0;
    wr_blocked = '0;
    part_flush = '0;
    set_rank(0, 1, 2, 3);
    for (int s = 0; s < NumSlots; s++) begin
      slot_info[s] = '0;
      slot_info[s].launch_id = 16'($urandom());
      slot_info[s].part = part_t'(s);
      next_seq[s] = '0;
    end
    for (int k = 0; k < NumPools; k++) begin
      credits[k] = PoolEntries;
      reclaim_credits[k] = ReclaimPoolEntries;
      drop_credits[k] = DropPoolEntries;
      retired[k] = 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      bank_credit[b] = LdWrSlots;
      reclaim_place[b] = 1;
    end
    flush_hist[0] = '0;
    flush_hist[1] = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    phase = 0;

    // Assemble halves and retire a mix of writes, predicates and traps
    $display("[wb] pool assembly and signatures");
    for (int i = 0; i < 200; i++) send(random_inst(i % NumPools, NumBanks));
    drain(2000);
    $display("[wb]   retired INT %0d FMA %0d, register writes checked %0d", retired[0], retired[1],
             writes_checked);

    // Drain out of order past a blocked bank
    $display("[wb] out-of-order drain past a blocked bank");
    begin
      inst_t first;
      inst_t second;
      string first_key;
      string second_key;
      first = make_inst(0, 2'd1, WR_REG, 2'd0, TRAP_NONE);
      second = make_inst(0, 2'd1, WR_REG, 2'd1, TRAP_NONE);
      first_key = key_of(0, first.meta.slot, first.meta.seq);
      second_key = key_of(0, second.meta.slot, second.meta.seq);
      wr_blocked[0] = 1'b1;
      send(first);
      send(second);
      repeat (12) step();
      if (!retire_cycle.exists(second_key)) fail("younger result for a free bank did not drain");
      if (retire_cycle.exists(first_key)) fail("result written to a blocked bank");
      wr_blocked[0] = 1'b0;
      drain(100);
      if (retire_cycle.exists(
              first_key
          ) && retire_cycle.exists(
              second_key
          ) && retire_cycle[second_key] >= retire_cycle[first_key]) begin
        fail("results did not drain out of order");
      end
    end

    // Contend for one bank from both pools, load data, clears and blocked cycles
    $display("[wb] bank conflicts with loads, clears and blocked cycles");
    for (int i = 0; i < 1200; i++) begin
      if (i % 2 == 0) send(random_inst(0, 2));
      if (i % 2 == 1) send(random_inst(1, 2));
      if ($urandom_range(0, 15) == 0) send_drop(random_drop(i % 2));
      if (load_q.size() < 3 && $urandom_range(0, 1) == 0)
        void'(queue_load(part_t'($urandom()), 2'($urandom()), 1'($urandom_range(0, 4) == 0)));
      if (i % 6 == 0) begin
        for (int b = 0; b < NumBanks; b++) begin
          ld_lend[b].valid = 1'($urandom());
          ld_lend[b].part = part_t'($urandom());
          ld_lend[b].reclaimed = 1'b0;
        end
        set_rank(part_t'($urandom()), part_t'($urandom()), part_t'($urandom()),
                 part_t'($urandom()));
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (!clr_req[b].valid && $urandom_range(0, 9) == 0) begin
          clr_req[b].valid = 1'b1;
          clr_req[b].row   = 7'($urandom());
        end
      end
      wr_blocked = ($urandom_range(0, 7) == 0) ? 4'($urandom()) : '0;
      step();
    end
    wr_blocked = '0;
    ld_lend = '0;
    set_rank(0, 1, 2, 3);
    drain(3000);
    for (int i = 0; i < 40 && clears_waiting(); i++) step();
    if (clears_waiting()) fail("clears not served");
    $display(
        "[wb]   loads written %0d in the order sent, clears written %0d, %0d pool wins checked against held loads",
        loads_written, clears_written, port_checks);

    // A clear waits for the reserved cycle while the bank is busy
    $display("[wb] clear in the reserved cycle under full load");
    begin
      int served;
      served = -1;
      for (int i = 0; i < 70 && served < 0; i++) begin
        if (i == 30) begin
          clr_req[3].valid = 1'b1;
          clr_req[3].row   = 7'd5;
        end
        if (load_q.size() < 2) void'(queue_load(2'd0, 2'd3, 1'b0));
        for (int k = 0; k < NumPools; k++) begin
          if (pending[k].size() < 2) send(make_inst(k, 2'd0, WR_REG, 2'd3, TRAP_NONE));
        end
        clr_phase[3] = -1;
        step();
        if (i >= 30 && clr_phase[3] >= 0) served = clr_phase[3];
      end
      if (served != 0) fail($sformatf("clear under load served in phase %0d", served));
      drain(200);
    end

    // Kill a partition with results in both pools
    $display("[wb] flushed partition retires as killed");
    begin
      for (int i = 0; i < NumPools * PoolEntries; i++) begin
        send(make_inst(i % 2, 2'd2, WR_REG, 2'($urandom()), TRAP_NONE));
      end
      for (int i = 0; i < 8; i++) send(make_inst(i % 2, 2'd3, WR_REG, 2'($urandom()), TRAP_NONE));
      wr_blocked = '1;
      for (int b = 0; b < NumBanks; b++) begin
        void'(queue_load(2'd2, 2'(b), 1'b0));
        void'(queue_load((b < 2) ? 2'd2 : 2'd3, 2'(b), 1'b0));
        void'(queue_load(2'd2, 2'(b), 1'b1));
      end
      repeat (12) step();
      if (!part_busy[2] || !part_busy[3]) begin
        fail($sformatf(
             "part_busy %b low with results held, credits %0d %0d pending %0d %0d",
             part_busy,
             credits[0],
             credits[1],
             pending[0].size(),
             pending[1].size()
             ));
      end
      part_flush[2] = 1'b1;
      send_drop(make_drop(0, 2'd2, WR_REG, TRAP_FAULT));
      send_drop(make_drop(1, 2'd2, WR_NONE, TRAP_KILLED));
      repeat (40) step();
      foreach (expect_q[key]) begin
        if (expect_q[key].meta.part == 2'd2) fail($sformatf("flushed result %s not retired", key));
      end
      for (int b = 0; b < NumBanks; b++) begin
        for (int i = 0; i < held[b].size(); i++) begin
          if (held[b][i].wr.owner == 2'd2)
            fail($sformatf("flushed load write held in bank %0d", b));
        end
        if (held_reclaim[b].size() != 0 && held_reclaim[b][0].wr.owner == 2'd2)
          fail($sformatf("flushed load write held in the reclaim place of bank %0d", b));
      end
      if (!part_busy[3]) fail("part_busy low for a partition with load writes held");
      $display("[wb]   %0d flushed load writes dropped, %0d still held for partition 3",
               loads_dropped, loads_left());
      foreach (pending[k, i]) begin
        if (pending[k][i].meta.part == 2'd2) fail("flushed result not dispatched");
      end
      if (part_busy[2]) fail("part_busy high for a flushed partition with nothing left");
      wr_blocked = '0;
      drain(200);
      part_flush[2] = 1'b0;
      repeat (2) step();
      if (part_busy != '0) fail("part_busy high with empty pools");
    end

    // Flush a partition 0 to 5 cycles after a faulted and a plain result of it leave the pipes, so
    // that the flush meets them in the pool
    $display("[wb] flush of a partition with a faulted result in the pool");
    begin
      int faults_before;
      int kills_before;
      faults_before = flushed_faults;
      kills_before = flushed_kills;
      for (int offset = 0; offset < 6; offset++) begin
        send(make_inst(0, 2'd2, WR_REG, 2'($urandom()), TRAP_FAULT));
        send(make_inst(1, 2'd2, WR_PRED, 2'($urandom()), TRAP_FAULT));
        send(make_inst(0, 2'd2, WR_REG, 2'($urandom()), TRAP_NONE));
        send(make_inst(1, 2'd2, WR_NONE, 2'($urandom()), TRAP_NONE));
        while (pending[0].size() != 0 || pending[1].size() != 0) step();
        repeat (offset) step();
        part_flush[2] = 1'b1;
        repeat (8) step();
        part_flush[2] = 1'b0;
        drain(100);
      end
      $display("[wb]   %0d faulted results retired as fault and %0d others as killed under the flush",
               flushed_faults - faults_before, flushed_kills - kills_before);
      if (flushed_faults == faults_before) fail("no faulted result retired under a flush");
      if (flushed_kills == kills_before) fail("no plain result retired killed under a flush");
    end

    // Flush a partition while its load writes and results stream into open banks
    $display("[wb] flush in the middle of load and result traffic");
    for (int round = 0; round < 4; round++) begin
      int dropped_before;
      int start;
      dropped_before = loads_dropped;
      for (int i = 0; i < 40 + 7 * round; i++) begin
        if (load_q.size() < 4)
          void'(queue_load(part_t'(1 + i % 2), 2'($urandom()), 1'($urandom_range(0, 3) == 0)));
        if (pending[i%2].size() < 2) send(random_inst(i % 2, NumBanks));
        step();
      end

      // Stop sending the partition's loads after the first cycle of its flush, as the memory
      // pipe does, and lift the flush once the partition is idle
      part_flush[2] = 1'b1;
      step();
      for (int i = load_q.size() - 1; i >= 0; i--) begin
        if (load_q[i].wr.owner == 2'd2) load_q.delete(i);
      end
      for (int k = 0; k < NumPools; k++) begin
        for (int i = pending[k].size() - 1; i >= 0; i--) begin
          if (pending[k][i].meta.part == 2'd2) pending[k].delete(i);
        end
      end
      start = cycle;
      while (part_busy[2] && cycle - start < 100) begin
        if (load_q.size() < 4) void'(queue_load(2'd1, 2'($urandom()), 1'b0));
        step();
      end
      if (part_busy[2]) fail("partition 2 still busy 100 cycles into its flush");

      // Take the free pulses of the cycle in which the flag fell before looking at the places
      step();
      for (int b = 0; b < NumBanks; b++) begin
        for (int i = 0; i < held[b].size(); i++) begin
          if (held[b][i].wr.owner == 2'd2) fail("partition 2 idle with a load write held");
        end
        if (held_reclaim[b].size() != 0 && held_reclaim[b][0].wr.owner == 2'd2)
          fail("partition 2 idle with a reclaimed load write held");
      end
      part_flush[2] = 1'b0;
      drain(400);
      $display("[wb]   flush %0d: %0d load writes dropped, partition 2 idle after %0d cycles",
               round, loads_dropped - dropped_before, cycle - start);
    end

    // Low-ranked results fill the INT pool while higher ranks hold the bank
    $display("[wb] rank inheritance: partition 0 behind a full pool");
    begin
      inst_t p0;
      string p0_key;
      int queued;
      set_rank(0, 2, 3, 1);
      for (int i = 0; i < PoolEntries; i++) begin
        inst_t low;
        low = make_inst(0, 2'd1, WR_REG, 2'd0, TRAP_NONE);
        low.meta.reclaimed = 1'b0;
        send(low);
      end
      p0 = make_inst(0, 2'd0, WR_REG, 2'd0, TRAP_NONE);
      p0.meta.reclaimed = 1'b0;
      p0_key = key_of(0, p0.meta.slot, p0.meta.seq);
      for (int i = 0; i < 200; i++) begin
        if (pending[1].size() < 2) send(make_inst(1, 2'd2, WR_REG, 2'd0, TRAP_NONE));
        if (load_q.size() < 2) void'(queue_load(2'd3, 2'd0, 1'b0));
        if (i == 0) begin
          send(p0);
          queued = cycle;
        end
        step();
        if (retire_cycle.exists(p0_key)) break;
      end
      if (!retire_cycle.exists(p0_key)) begin
        fail("partition 0 result stuck behind a full pool of low-ranked results");
      end else begin
        $display("[wb]   partition 0 result retired %0d cycles after it was queued",
                 retire_cycle[p0_key] - queued);
        if (retire_cycle[p0_key] - queued > 24) fail("partition 0 result delayed past 24 cycles");
      end
      drain(400);
      set_rank(0, 1, 2, 3);
    end

    // A freed entry keeps the partition of its last result, which the pool must not lend
    $display("[wb] rank lending skips freed entries");
    begin
      string low_key;
      int load_standing;
      int pool_standing;
      int load_write;
      int load_id;

      // Send a partition 1 load for bank 0 as the bank opens, so that it first competes in the
      // cycle of the pool's first offer
      set_rank(0, 1, 2, 3);
      hold_behind_freed_entry(low_key);
      load_standing = standing(2'd1, 1'b0);
      pool_standing = lent_standing(0);
      wr_blocked[0] = 1'b0;
      load_id = queue_load(2'd1, 2'd0, 1'b0);
      for (int i = 0; i < 20 && !(load_done.exists(load_id) && retire_cycle.exists(low_key)); i++)
      step();

      // Check the order of the two writes to bank 0
      load_write = load_done.exists(load_id) ? load_done[load_id] : -1;
      if (load_write < 0 || !retire_cycle.exists(low_key)) begin
        fail("load write or pool result not written to bank 0 within 20 cycles");
      end else if (load_standing > pool_standing) begin
        $display("[wb]   load written in cycle %0d, pool result in cycle %0d", load_write,
                 retire_cycle[low_key]);
        if (retire_cycle[low_key] != load_write + 1) begin
          fail("pool result lent a freed entry's rank and did not follow the load write");
        end
      end else if (load_write != retire_cycle[low_key] + 1) begin
        fail("load write did not follow the pool result");
      end
      drain(100);
    end

    begin
      string low_key;
      string rival_key;
      inst_t rival;
      logic  fma_first;

      // Offer a younger partition 2 result from the FMA pool against the INT pool's partition 3
      hold_behind_freed_entry(low_key);
      rival = make_inst(1, 2'd2, WR_REG, 2'd0, TRAP_NONE);
      rival.meta.reclaimed = 1'b0;
      rival_key = key_of(1, rival.meta.slot, rival.meta.seq);
      send(rival);
      repeat (8) step();
      fma_first = lent_standing(1) > lent_standing(0);
      wr_blocked[0] = 1'b0;
      for (
          int i = 0;
          i < 20 && !(retire_cycle.exists(low_key) && retire_cycle.exists(rival_key));
          i++
      ) begin
        step();
      end

      // Check the order of the two pool writes to bank 0
      if (!retire_cycle.exists(low_key) || !retire_cycle.exists(rival_key)) begin
        fail("pool results not written to bank 0 within 20 cycles");
      end else begin
        $display("[wb]   FMA result written in cycle %0d, INT result in cycle %0d",
                 retire_cycle[rival_key], retire_cycle[low_key]);
        if (fma_first && retire_cycle[low_key] != retire_cycle[rival_key] + 1) begin
          fail("INT pool lent a freed entry's rank and did not follow the FMA result");
        end
        if (!fma_first && retire_cycle[rival_key] != retire_cycle[low_key] + 1) begin
          fail("FMA result did not follow the INT result");
        end
      end
      drain(100);
    end

    // A held partition 3 load write takes the rank lent by the loads waiting behind it
    $display("[wb] lent rank of waiting loads at the bank port");
    for (int variant = 0; variant < 2; variant++) begin
      inst_t rival;
      string rival_key;
      int load_id;
      set_rank(0, 1, 2, 3);
      wr_blocked[0] = 1'b1;
      rival = make_inst(0, 2'd2, WR_REG, 2'd0, TRAP_NONE);
      rival.meta.reclaimed = 1'b0;
      rival_key = key_of(0, rival.meta.slot, rival.meta.seq);
      send(rival);
      ld_lend = '0;
      if (variant == 1) begin
        ld_lend[0].valid = 1'b1;
        ld_lend[0].part = 2'd0;
        ld_lend[0].reclaimed = 1'b0;
      end
      steady_since = cycle;
      repeat (10) step();
      wr_blocked[0] = 1'b0;
      load_id = queue_load(2'd3, 2'd0, 1'b0);
      for (int i = 0; i < 20 && !(load_done.exists(load_id) && retire_cycle.exists(rival_key)); i++)
      step();
      if (!load_done.exists(load_id) || !retire_cycle.exists(rival_key)) begin
        fail("load write or pool result not written to bank 0 within 20 cycles");
      end else begin
        $display("[wb]   %s: load written in cycle %0d, partition 2 result in cycle %0d",
                 variant == 1 ? "partition 0 lent" : "no lend", load_done[load_id],
                 retire_cycle[rival_key]);
        if (variant == 1 && retire_cycle[rival_key] != load_done[load_id] + 1)
          fail("held load write did not take the lent rank of partition 0");
        if (variant == 0 && load_done[load_id] != retire_cycle[rival_key] + 1)
          fail("held load write of partition 3 beat partition 2 without a lend");
      end
      ld_lend = '0;
      drain(100);
    end

    // Reclaimed results take the reclaim entry and its own credit while every ordinary entry is held
    $display("[wb] reclaim entry beside a pool of held ordinary results");
    begin
      inst_t first;
      inst_t second;
      string first_key;
      string second_key;
      int ordinary_before;
      set_rank(0, 1, 2, 3);
      wr_blocked[0] = 1'b1;
      ordinary_before = retired[0];
      for (int i = 0; i < PoolEntries; i++) begin
        inst_t held_inst;
        held_inst = make_inst(0, 2'd1, WR_REG, 2'd0, TRAP_NONE);
        held_inst.meta.reclaimed = 1'b0;
        send(held_inst);
      end
      repeat (4) step();
      first = make_inst(0, 2'd3, WR_REG, 2'd1, TRAP_NONE);
      first.meta.reclaimed = 1'b1;
      second = make_inst(0, 2'd3, WR_PRED, 2'd1, TRAP_NONE);
      second.meta.reclaimed = 1'b1;
      first_key = key_of(0, first.meta.slot, first.meta.seq);
      second_key = key_of(0, second.meta.slot, second.meta.seq);
      send(first);
      send(second);
      repeat (16) step();
      if (credits[0] != 0) fail($sformatf("%0d ordinary INT credits left beside five held results",
                                          credits[0]));
      if (retired[0] != ordinary_before + 2) fail("ordinary results drained past a blocked bank");
      if (!retire_cycle.exists(first_key) || !retire_cycle.exists(second_key)) begin
        fail("reclaimed results did not drain beside a full set of ordinary entries");
      end else begin
        $display("[wb]   reclaimed results retired in cycles %0d and %0d, the second sent in %0d",
                 retire_cycle[first_key], retire_cycle[second_key], sent_at[second_key]);
        if (sent_at[second_key] <= retire_cycle[first_key]) begin
          fail("second reclaimed result sent before the reclaim credit came back");
        end
      end
      wr_blocked[0] = 1'b0;
      drain(100);
    end

    // Keep bank 0 busy with in-budget results and loads while reclaimed work waits for it
    $display("[wb] reclaimed writes beside an in-budget stream to one bank");
    begin
      inst_t reclaimed;
      string reclaimed_key;
      int reclaim_load;
      int written_before;
      int beside_reclaim;
      set_rank(0, 1, 2, 3);
      written_before = loads_written;
      beside_reclaim = 0;
      reclaimed = make_inst(0, 2'd3, WR_REG, 2'd0, TRAP_NONE);
      reclaimed.meta.reclaimed = 1'b1;
      reclaimed_key = key_of(0, reclaimed.meta.slot, reclaimed.meta.seq);
      reclaim_load = -1;
      for (int i = 0; i < 300; i++) begin
        if (i < 150) begin
          for (int k = 0; k < NumPools; k++) begin
            if (pending[k].size() < 2) begin
              inst_t busy;
              busy = make_inst(k, 2'd0, WR_REG, 2'd0, TRAP_NONE);
              busy.meta.reclaimed = 1'b0;
              send(busy);
            end
          end
          if (load_q.size() < 2) void'(queue_load(2'd0, 2'd0, 1'b0));
        end
        if (i == 10) begin
          send(reclaimed);
          reclaim_load = queue_load(2'd3, 2'd0, 1'b1);
        end
        step();
        if (reclaim_load >= 0 && held_reclaim[0].size() != 0 && ld_wr_free[0] &&
            !ld_wr_reclaim_free[0] &&
            !load_done.exists(reclaim_load)) begin
          beside_reclaim++;
        end
      end
      drain(200);
      if (!retire_cycle.exists(reclaimed_key) || !load_done.exists(reclaim_load)) begin
        fail("reclaimed result or load not written once the bank fell idle");
      end else begin
        $display(
            "[wb]   %0d in-budget loads written, %0d of them beside the held reclaim place, reclaimed result in cycle %0d and load in cycle %0d",
            loads_written - written_before, beside_reclaim, retire_cycle[reclaimed_key],
            load_done[reclaim_load]);
      end
      if (beside_reclaim == 0) fail("in-budget loads waited for the reclaim place");
    end

    // Drops of every kind into idle pools, alone and beside a half 0 of either kind
    $display("[wb] drops of killed reclaimed instructions");
    begin
      wr_kind_e kinds[3] = '{WR_REG, WR_PRED, WR_NONE};
      trap_cause_e traps[2] = '{TRAP_KILLED, TRAP_FAULT};
      int checked;
      checked = 0;
      set_rank(0, 1, 2, 3);
      for (int beside = 0; beside < 3; beside++) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int t = 0; t < 2; t++) begin
            for (int k = 0; k < NumPools; k++) begin
              inst_t dropped;
              inst_t other;
              string key;
              string other_key;
              part_t part;
              part = part_t'($urandom());
              dropped = make_drop(k, part, kinds[kind], traps[t]);
              key = key_of(k, dropped.meta.slot, dropped.meta.seq);
              other_key = "";
              if (beside != 0) begin
                other = make_inst(k, part + 2'd1, WR_REG, 2'($urandom()), TRAP_NONE);
                other.meta.reclaimed = (beside == 2);
                other_key = key_of(k, other.meta.slot, other.meta.seq);
                send(other);
              end
              send_drop(dropped);

              // Follow the drop entry: busy from the next cycle, drained two cycles later
              step();
              if (beside != 0 && sent_at[other_key] != sent_at[key]) begin
                fail("drop and half 0 did not arrive in the same cycle");
              end
              if (!part_busy[part]) fail($sformatf("part_busy_o[%0d] low in the cycle after drop %s", part, key));
              step();
              if (!part_busy[part]) fail($sformatf("part_busy_o[%0d] low two cycles after drop %s", part, key));
              step();
              if (part_busy[part]) fail($sformatf("part_busy_o[%0d] high after drop %s drained", part, key));
              drain(40);
              if (!retire_cycle.exists(key)) begin
                fail($sformatf("drop %s never retired", key));
              end else if (retire_cycle[key] != sent_at[key] + 3) begin
                fail($sformatf("drop %s into an idle pool retired %0d cycles after it arrived, expected 3",
                               key, retire_cycle[key] - sent_at[key]));
              end else begin
                checked++;
              end
              if (other_key != "" && (!retire_cycle.exists(other_key) ||
                                      retire_cycle[other_key] != sent_at[other_key] + 4)) begin
                fail($sformatf("%s beside drop %s did not retire 4 cycles after its half 0", other_key, key));
              end
            end
          end
        end
      end
      $display("[wb]   %0d drops retired 3 cycles after they arrived, %0d of them beside a half 0", checked,
               drops_beside_half0);
    end

    // A drop drains while every ordinary entry of its pool waits for a blocked bank
    $display("[wb] drop beside a pool of held ordinary results");
    begin
      inst_t dropped;
      string key;
      int ordinary_before;
      set_rank(0, 1, 2, 3);
      wr_blocked[1] = 1'b1;
      ordinary_before = retired[1];
      for (int i = 0; i < PoolEntries; i++) begin
        inst_t held_inst;
        held_inst = make_inst(1, 2'd0, WR_REG, 2'd1, TRAP_NONE);
        held_inst.meta.reclaimed = 1'b0;
        send(held_inst);
      end
      repeat (14) step();
      dropped = make_drop(1, 2'd3, WR_PRED, TRAP_KILLED);
      key = key_of(1, dropped.meta.slot, dropped.meta.seq);
      send_drop(dropped);
      repeat (8) step();
      if (retired[1] != ordinary_before + 1) fail("ordinary results drained past a blocked bank");
      if (!retire_cycle.exists(key)) fail("drop did not drain beside a full set of held ordinary entries");
      wr_blocked[1] = 1'b0;
      drain(100);
    end

    repeat (4) step();
    $display("[wb]   %0d drops retired, %0d faulted, %0d under a flush, %0d beside a half 0, %0d, %0d and %0d of kinds none, register and predicate",
             drops_retired, drops_faulted, drops_flushed, drops_beside_half0,
             drop_kinds_retired[WR_NONE], drop_kinds_retired[WR_REG], drop_kinds_retired[WR_PRED]);
    if (drops_faulted == 0 || drops_flushed == 0 || drops_beside_half0 == 0 ||
        drop_kinds_retired[WR_NONE] == 0 || drop_kinds_retired[WR_REG] == 0 ||
        drop_kinds_retired[WR_PRED] == 0) begin
      fail("a drop case was never reached");
    end
    $display("[wb]   %0d reclaimed results retired, %0d reclaim picks checked against in-budget entries",
             reclaim_retired, reclaim_picks_checked);
    $display("[wb]   %0d reclaimed load writes written and %0d dropped, %0d reclaimed writes checked at the bank port",
             reclaim_loads_written, reclaim_loads_dropped, reclaim_port_checks);
    if (reclaim_loads_dropped == 0) fail("no reclaimed load write was dropped by a flush");
    if (errors == 0)
      $display(
          "[wb] PASS: %0d INT and %0d FMA results retired, %0d load writes written and %0d dropped, %0d pool wins checked against held loads",
          retired[0],
          retired[1],
          loads_written,
          loads_dropped,
          port_checks
      );
    else $fatal(1, "[wb] FAIL: %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(200000 * Period);
    $fatal(1, "[wb] watchdog: test did not finish");
  end

endmodule
