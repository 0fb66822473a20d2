// Register file testbench

module tb_ksc_regfile;

  import ksc_pkg::*;

  localparam int unsigned RandomCycles = 3000;
  localparam int unsigned InjectReportMax = 8;
  localparam int unsigned RsvPeriod = 16;
  localparam int unsigned InjectApbLimit = 13;

  typedef struct {
    logic       valid;
    warp_data_t data;
    logic       single;
    logic       double;
  } expect_t;

  logic clk;
  logic rst_n;

  rf_rd_req_t [NumBanks-1:0] rd_req;
  rf_rd_rsp_t [NumBanks-1:0] rd_rsp;
  rf_wr_t [NumBanks-1:0] wr;
  // The read port's flag covers the next cycle, so the testbench keeps the one of this cycle
  logic [NumBanks-1:0] rd_blocked_ahead;
  logic [NumBanks-1:0] rd_blocked = '1;
  logic [NumBanks-1:0] wr_blocked;
  logic [NumBanks-1:0] wr_blocked_prev;
  logic [NumBanks-1:0] scrub_wb_now;
  logic [NumBanks-1:0] scrub_wb_last;
  slot_t pred_rd_slot;
  logic pred_rd_valid;
  mask_t [NumPreds-1:0] pred_rd_data;
  logic pred_rd_err;
  pred_wr_t [NumPredWr-1:0] pred_wr;
  warp_init_t warp_init;
  part_cfg_t [NumParts-1:0] part_cfg;
  core_cfg_t core_cfg;
  rf_inject_t inject;
  logic inject_busy;
  logic init_done;
  fault_evt_t rd_fault;
  fault_evt_t scrub_fault;
  fault_evt_t verify_fault;
  fault_evt_t pred_fault;
  logic [NumParts-1:0] ecc_corrected;

  ksc_regfile dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rd_req_i       (rd_req),
    .rd_rsp_o       (rd_rsp),
    .wr_i           (wr),
    .rd_blocked_o   (rd_blocked_ahead),
    .wr_blocked_o   (wr_blocked),
    .pred_rd_valid_i(pred_rd_valid),
    .pred_rd_slot_i (pred_rd_slot),
    .pred_rd_data_o (pred_rd_data),
    .pred_rd_err_o  (pred_rd_err),
    .pred_wr_i      (pred_wr),
    .warp_init_i    (warp_init),
    .part_cfg_i     (part_cfg),
    .core_cfg_i     (core_cfg),
    .inject_i       (inject),
    .inject_busy_o  (inject_busy),
    .init_done_o    (init_done),
    .rd_fault_o     (rd_fault),
    .scrub_fault_o  (scrub_fault),
    .verify_fault_o (verify_fault),
    .pred_fault_o   (pred_fault),
    .ecc_corrected_o(ecc_corrected)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference code, written from the code's definition
  // ------------------------------------------------------------------

  function automatic logic [EccCheckW-1:0] column(input int j);
    int found;
    found = 0;
    for (int v = 0; v < 128; v++) begin
      if ($countones(v) == 3) begin
        if (found == j) return EccCheckW'(v);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic logic [EccW-1:0] encode(input logic [DataW-1:0] data);
    logic [EccCheckW-1:0] check;
    check = '0;
    for (int j = 0; j < DataW; j++) begin
      if (data[j]) check ^= column(j);
    end
    return {check, data};
  endfunction

  // Decode: a data column or a single check bit is corrected, any other syndrome is double
  function automatic void decode(input logic [EccW-1:0] code, output logic [DataW-1:0] data,
                                 output logic single, output logic double);
    logic [EccCheckW-1:0] syndrome;
    syndrome = encode(code[DataW-1:0]) >> DataW;
    syndrome ^= code[EccW-1:DataW];
    data   = code[DataW-1:0];
    single = 1'b0;
    double = 1'b0;
    if (syndrome != '0) begin
      if ($countones(syndrome) == 1) single = 1'b1;
      for (int j = 0; j < DataW; j++) begin
        if (syndrome == column(j)) begin
          data[j] = ~data[j];
          single  = 1'b1;
        end
      end
      double = !single;
    end
  endfunction

  // ------------------------------------------------------------------
  // Reference state
  // ------------------------------------------------------------------

  logic [EccW-1:0] model[NumBanks][BankRows][WarpSize];
  mask_t pred_model[NumSlots][NumPreds];
  expect_t expect_q[NumBanks][4];
  int cyc;
  int errors;
  int corr_seen[NumParts];
  int rd_fault_seen[NumParts];
  int scrub_fault_seen;
  fault_evt_t last_scrub_fault;
  int last_scrub_fault_cyc;
  int scrub_fault_cycs[$];
  logic scrub_fault_unowned[$];
  int verify_fault_seen;
  int last_rd_fault_cyc[NumParts];
  int rd_blocked_cycles[NumBanks];
  int wr_blocked_cycles[NumBanks];
  int scrub_phase[NumBanks];
  int scrub_reads[NumBanks];
  int hold_bank[$];
  int hold_from[$];
  int hold_until[$];
  int inj_engine_free;
  rf_inject_t flip_pending[$];
  int flip_at[$];
  int reset_cyc;
  logic check_phase;

  // The predicate file has no reset, so a slot is known once a warp init has cleared it, and only
  // known slots are read, as the collector reads only the slots of launched warps
  bit pred_known[NumSlots];

  assign pred_rd_valid = pred_known[pred_rd_slot];

  function automatic expect_t read_model(input int b, input int row);
    expect_t e;
    e.valid  = 1'b1;
    e.single = 1'b0;
    e.double = 1'b0;
    for (int l = 0; l < WarpSize; l++) begin
      logic [DataW-1:0] d;
      logic s, dd;
      decode(model[b][row][l], d, s, dd);
      e.data[l] = d;
      e.single |= s;
      e.double |= dd;
    end
    return e;
  endfunction

  function automatic int owner_of(input int row, output logic owned);
    owned = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      if ((row >= 2 * part_cfg[p].reg_base) && (row < 2 * part_cfg[p].reg_limit)) begin
        owned = 1'b1;
        return p;
      end
    end
    return 0;
  endfunction

  // ------------------------------------------------------------------
  // Cycle stepping: inputs set during a cycle are committed to the model, then outputs
  // of the next cycle are checked at its falling edge
  // ------------------------------------------------------------------

  task automatic clear_inputs();
    rd_req = '0;
    wr = '0;
    pred_wr = '0;
    warp_init = '0;
    inject = '0;
  endtask

  task automatic commit();
    // Flip the code word in the cycle of the injection's write-back, which reads after it see
    for (int i = flip_at.size() - 1; i >= 0; i--) begin
      if (flip_at[i] == cyc) begin
        rf_inject_t f = flip_pending[i];
        model[f.bank][f.row][f.word][f.bit0] ^= 1'b1;
        if (f.two_bits) model[f.bank][f.row][f.word][f.bit1] ^= 1'b1;
        flip_pending.delete(i);
        flip_at.delete(i);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      expect_q[b][(cyc+2)%4].valid = 1'b0;
      if (rd_req[b].valid) begin
        if (rd_blocked[b]) begin
          $error("cycle %0d: testbench read bank %0d while blocked", cyc, b);
          errors++;
        end
        expect_q[b][(cyc+2)%4] = read_model(b, rd_req[b].row);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (wr[b].valid) begin
        for (int l = 0; l < WarpSize; l++) begin
          if (wr[b].mask[l]) model[b][wr[b].row][l] = encode(wr[b].data[l]);
        end
      end
    end
    for (int p = 0; p < NumPredWr; p++) begin
      if (pred_wr[p].valid) begin
        pred_model[pred_wr[p].slot][pred_wr[p].idx] =
            (pred_model[pred_wr[p].slot][pred_wr[p].idx] & ~pred_wr[p].mask) |
            (pred_wr[p].value & pred_wr[p].mask);
      end
    end
    if (warp_init.valid) begin
      for (int i = 0; i < NumPreds; i++) pred_model[warp_init.slot][i] = '0;
      pred_known[warp_init.slot] = 1'b1;
    end
    if (inject.valid) begin
      begin
        int start;
        // Every injection passes the queue, so it starts a cycle after its pulse at the earliest, and
        // the next one leaves the queue in the last held cycle of the one before
        start = (cyc + 1 > inj_engine_free) ? cyc + 1 : inj_engine_free;
        hold_bank.push_back(inject.bank);
        hold_from.push_back(start + 1);
        hold_until.push_back(start + (inject.verify ? 4 : 3));
        inj_engine_free = start + (inject.verify ? 4 : 3);
        flip_pending.push_back(inject);
        flip_at.push_back(start + 3);
      end
    end
  endtask

  // Injections start in order, each when the engine is idle, and hold the bank meanwhile
  function automatic logic inject_holds(input int b, input int c);
    foreach (hold_bank[i]) begin
      if (hold_bank[i] == b && c >= hold_from[i] && c <= hold_until[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_outputs();
    for (int b = 0; b < NumBanks; b++) begin
      expect_t e;
      e = expect_q[b][cyc%4];
      if (rd_rsp[b].valid !== e.valid) begin
        $error("cycle %0d bank %0d: response valid %b, expected %b", cyc, b, rd_rsp[b].valid,
               e.valid);
        errors++;
      end else if (e.valid) begin
        if ((rd_rsp[b].err_single !== e.single) || (rd_rsp[b].err_double !== e.double) ||
            (!e.double && (rd_rsp[b].data !== e.data))) begin
          $error("cycle %0d bank %0d: response single %b double %b, expected %b %b%s", cyc, b,
                 rd_rsp[b].err_single, rd_rsp[b].err_double, e.single, e.double,
                 (rd_rsp[b].data !== e.data) ? ", data differs" : "");
          errors++;
        end
      end
    end

    // Track port use by maintenance
    for (int b = 0; b < NumBanks; b++) begin
      if (init_done) begin
        // The write port's blocked flag covers the next cycle
        if (inject_holds(b, cyc + 1) && !wr_blocked[b]) begin
          $error("cycle %0d bank %0d: write port not held ahead of injection", cyc, b);
          errors++;
        end
        // Count each run of blocked cycles outside an injection as one scrub write-back, which
        // may wait a cycle behind a write or an injection
        scrub_wb_now[b] = wr_blocked[b] && !inject_holds(b, cyc) && !inject_holds(b, cyc + 1);
        if (!inject_holds(b, cyc) && !inject_holds(b, cyc + 1)) begin
          wr_blocked_cycles[b] += scrub_wb_now[b] && !scrub_wb_last[b];
          // A scrub write-back rewrites the corrected words of the last row scrubbed
          if (wr_blocked[b]) begin
            int row;
            row = (scrub_reads[b] + BankRows - 1) % BankRows;
            for (int l = 0; l < WarpSize; l++) begin
              logic [DataW-1:0] d;
              logic s, dd;
              decode(model[b][row][l], d, s, dd);
              if (s) model[b][row][l] = encode(d);
            end
          end
        end
        if (inject_holds(b, cyc)) begin
          if (!rd_blocked[b]) begin
            $error("cycle %0d bank %0d: not held during injection", cyc, b);
            errors++;
          end
        end else begin
          rd_blocked_cycles[b] += rd_blocked[b];
          if (rd_blocked[b]) begin
            scrub_reads[b]++;
            if (scrub_phase[b] < 0) scrub_phase[b] = cyc % RsvPeriod;
            else if (scrub_phase[b] != cyc % RsvPeriod) begin
              $error("cycle %0d bank %0d: scrub read outside its reserved slot", cyc, b);
              errors++;
            end
          end
        end
      end
    end

    scrub_wb_last = scrub_wb_now;

    // Count reported events
    for (int p = 0; p < NumParts; p++) begin
      corr_seen[p] += ecc_corrected[p];
    end
    if (rd_fault.valid) begin
      if (rd_fault.fault != FAULT_ECC_DOUBLE || rd_fault.unowned) begin
        $error("cycle %0d: read fault event malformed", cyc);
        errors++;
      end
      rd_fault_seen[rd_fault.part]++;
      last_rd_fault_cyc[rd_fault.part] = cyc;
    end
    // Count scrub and verify reports together, and the verify ones on their own
    if (scrub_fault.valid && verify_fault.valid) begin
      $error("cycle %0d: scrub and verify reports in one cycle", cyc);
      errors++;
    end
    if (scrub_fault.valid || verify_fault.valid) begin
      scrub_fault_seen++;
      last_scrub_fault = scrub_fault.valid ? scrub_fault : verify_fault;
      last_scrub_fault_cyc = cyc;
      scrub_fault_cycs.push_back(cyc);
      scrub_fault_unowned.push_back(scrub_fault.valid ? scrub_fault.unowned : verify_fault.unowned);
    end
    verify_fault_seen += verify_fault.valid;

    // Check the read port's flag against the bank's own blocking in this cycle
    if (rst_n && (rd_blocked !== dut.u_ctrl.rd_blocked)) begin
      $error("cycle %0d: read blocked flags %b given ahead, %b in the cycle", cyc, rd_blocked,
             dut.u_ctrl.rd_blocked);
      errors++;
    end

    // Check the predicate read port
    if (rst_n && check_phase && pred_known[pred_rd_slot]) begin
      for (int i = 0; i < NumPreds; i++) begin
        if (pred_rd_data[i] !== pred_model[pred_rd_slot][i]) begin
          $error("cycle %0d: predicate %0d of slot %0d is %h, expected %h", cyc, i, pred_rd_slot,
                 pred_rd_data[i], pred_model[pred_rd_slot][i]);
          errors++;
        end
      end
      if (pred_rd_err) begin
        $error("cycle %0d: unexpected predicate parity error on slot %0d", cyc, pred_rd_slot);
        errors++;
      end
    end
  endtask

  task automatic cycle();
    commit();
    wr_blocked_prev = wr_blocked;
    rd_blocked = rd_blocked_ahead;
    @(negedge clk);
    cyc++;
    clear_inputs();
    check_outputs();
  endtask

  task automatic idle(input int n);
    repeat (n) cycle();
  endtask

  task automatic reset_counters();
    for (int p = 0; p < NumParts; p++) begin
      corr_seen[p] = 0;
      rd_fault_seen[p] = 0;
    end
    scrub_fault_seen = 0;
    scrub_fault_cycs.delete();
    scrub_fault_unowned.delete();
    verify_fault_seen = 0;
    for (int b = 0; b < NumBanks; b++) begin
      rd_blocked_cycles[b] = 0;
      wr_blocked_cycles[b] = 0;
    end
  endtask

  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) begin
      $error("%s: %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // ------------------------------------------------------------------
  // Stimulus helpers
  // ------------------------------------------------------------------

  function automatic warp_data_t random_row();
    warp_data_t d;
    for (int l = 0; l < WarpSize; l++) d[l] = $urandom();
    return d;
  endfunction

  // Write a full row in one cycle, then let it settle
  task automatic write_row(input int b, input int row, input warp_data_t data);
    while (wr_blocked_prev[b]) cycle();
    wr[b].valid = 1'b1;
    wr[b].row   = RowW'(row);
    wr[b].mask  = '1;
    wr[b].data  = data;
    cycle();
  endtask

  task automatic read_row(input int b, input int row, input part_t part);
    while (rd_blocked[b]) cycle();
    rd_req[b].valid = 1'b1;
    rd_req[b].row   = RowW'(row);
    rd_req[b].part  = part;
    cycle();
    idle(2);
  endtask

  task automatic start_inject(input int b, input int row, input int word, input int bit0,
                              input int bit1, input logic two_bits, input logic verify);
    inject.valid = 1'b1;
    inject.bank = BankW'(b);
    inject.row = RowW'(row);
    inject.word = LaneW'(word);
    inject.bit0 = 6'(bit0);
    inject.bit1 = 6'(bit1);
    inject.two_bits = two_bits;
    inject.verify = verify;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rd_blocked = '1;
    clear_inputs();
    repeat (3) @(negedge clk);
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BankRows; r++) begin
        for (int l = 0; l < WarpSize; l++) model[b][r][l] = '0;
      end
      for (int k = 0; k < 4; k++) expect_q[b][k].valid = 1'b0;
      scrub_phase[b] = -1;
      scrub_reads[b] = 0;
    end
    hold_bank.delete();
    hold_from.delete();
    hold_until.delete();
    inj_engine_free = 0;
    flip_pending.delete();
    flip_at.delete();
    for (int s = 0; s < NumSlots; s++) begin
      for (int i = 0; i < NumPreds; i++) pred_model[s][i] = '0;
      pred_known[s] = 1'b0;
    end
    rst_n = 1'b1;
    reset_cyc = cyc;
  endtask

  // Count cycles until init_done, holding every port blocked meanwhile
  task automatic check_init_sweep(input int start);
    while (!init_done) begin
      // Launch-clear every predicate slot while the banks are swept
      if (cyc - start < NumSlots) begin
        warp_init.valid = 1'b1;
        warp_init.slot  = slot_t'(cyc - start);
      end
      // The write port's flag covers the next cycle, so it opens in the last cycle of the sweep
      if (rd_blocked !== '1 || (wr_blocked !== '1 && cyc - start < BankRows - 1)) begin
        $error("cycle %0d: port not blocked during the init sweep", cyc);
        errors++;
      end
      cycle();
      if (cyc - start > 200) $fatal(1, "init sweep did not finish");
    end
    expect_count("init sweep cycles", cyc - start, BankRows);
    $display("init: init_done after %0d cycles", cyc - start);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_init_and_first_access();
    warp_data_t d;
    do_reset();
    @(negedge clk);
    cyc++;
    check_init_sweep(reset_cyc);

    // Read and write in the first unblocked cycle
    d = random_row();
    rd_req[2].valid = 1'b1;
    rd_req[2].row = 7'd5;
    wr[2].valid = 1'b1;
    wr[2].row = 7'd5;
    wr[2].mask = '1;
    wr[2].data = d;
    cycle();
    idle(2);
    read_row(2, 5, 2'd0);

    // Every row of every bank reads as zero
    for (int r = 0; r < BankRows; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!(b == 2 && r == 5)) begin
          rd_req[b].valid = 1'b1;
          rd_req[b].row   = RowW'(r);
        end
      end
      cycle();
    end
    idle(3);
    $display("init: all rows read back as zero code words");
  endtask

  task automatic test_random_traffic();
    int scrub_before[NumBanks];
    int interval;
    interval = 64;
    core_cfg.scrub_interval = 16'(interval);
    idle(4);
    reset_counters();
    for (int b = 0; b < NumBanks; b++) scrub_before[b] = scrub_reads[b];
    for (int i = 0; i < RandomCycles; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!rd_blocked[b] && ($urandom_range(0, 3) != 0)) begin
          rd_req[b].valid = 1'b1;
          rd_req[b].row   = RowW'($urandom_range(0, 15));
          rd_req[b].part  = part_t'($urandom_range(0, 3));
        end
        if (!wr_blocked_prev[b] && ($urandom_range(0, 2) == 0)) begin
          wr[b].valid = 1'b1;
          wr[b].row = ($urandom_range(0, 3) == 0 && rd_req[b].valid) ? rd_req[b].row :
            RowW'($urandom_range(0, 15));
          wr[b].mask = ($urandom_range(0, 3) == 0) ? '1 : mask_t'($urandom());
          wr[b].data = random_row();
        end
      end
      if ($urandom_range(0, 1) == 0) begin
        pred_wr[0].valid = 1'b1;
        pred_wr[0].slot  = slot_t'($urandom());
        pred_wr[0].idx   = 2'($urandom());
        pred_wr[0].mask  = $urandom();
        pred_wr[0].value = $urandom();
      end
      if ($urandom_range(0, 1) == 0) begin
        pred_wr[1].valid = 1'b1;
        pred_wr[1].slot  = slot_t'($urandom());
        pred_wr[1].idx   = 2'($urandom());
        if (pred_wr[0].valid && pred_wr[0].slot == pred_wr[1].slot)
          pred_wr[1].idx = pred_wr[0].idx + 1'b1;
        pred_wr[1].mask  = $urandom();
        pred_wr[1].value = $urandom();
      end
      if ($urandom_range(0, 63) == 0) begin
        warp_init.valid = 1'b1;
        warp_init.slot  = slot_t'($urandom());
      end
      pred_rd_slot = slot_t'($urandom());
      cycle();
      if ((i + 1) % 1000 == 0) $display("random: %0d cycles", i + 1);
    end
    idle(3);

    // Scrub reads take the read port once per interval and never the write port
    for (int b = 0; b < NumBanks; b++) begin
      int reads;
      reads = scrub_reads[b] - scrub_before[b];
      if (reads < (RandomCycles / interval) - 1 || reads > (RandomCycles / interval) + 2) begin
        $error("bank %0d: %0d scrub reads in %0d cycles at interval %0d", b, reads, RandomCycles,
               interval);
        errors++;
      end
      expect_count($sformatf("bank %0d write port blocked cycles", b), wr_blocked_cycles[b], 0);
    end
    for (int b = 1; b < NumBanks; b++) begin
      if ((scrub_phase[b] - scrub_phase[0] + RsvPeriod) % RsvPeriod != b * (RsvPeriod / NumBanks)) begin
        $error("bank %0d scrub slot phase %0d against bank 0 phase %0d", b, scrub_phase[b],
               scrub_phase[0]);
        errors++;
      end
    end
    core_cfg.scrub_interval = '0;
    expect_count("corrections in clean traffic",
                 corr_seen[0] + corr_seen[1] + corr_seen[2] + corr_seen[3], 0);
    $display("random: done, scrub reads per bank %0d %0d %0d %0d", scrub_reads[0], scrub_reads[1],
             scrub_reads[2], scrub_reads[3]);
  endtask

  // Injection reports through the scrub path and never undoes a write of its own pulse cycle
  task automatic test_injection();
    int boundary_rows [4] = '{31, 32, 63, 95};
    int boundary_parts[4] = '{0, 1, 1, 2};
    warp_data_t old_data, new_data;
    int   start;
    logic owned;
    int   owner;
    idle(20);
    reset_counters();

    // Double flip with verify on an owned row, with a live write in the pulse cycle
    old_data = random_row();
    new_data = random_row();
    write_row(1, 40, old_data);
    idle(3);
    start_inject(1, 40, 9, 3, 35, 1'b1, 1'b1);
    wr[1].valid = 1'b1;
    wr[1].row = 7'd40;
    wr[1].mask = '1;
    wr[1].data = new_data;
    start = cyc;
    verify_fault_seen = 0;
    cycle();
    while (scrub_fault_seen == 0 && cyc - start < 32) cycle();
    owner = owner_of(40, owned);
    expect_count("verified injection reports on verify_fault_o", verify_fault_seen, 1);
    if (scrub_fault_seen == 0) begin
      $error("double injection with verify never reported");
      errors++;
    end else begin
      $display("inject: double flip reported %0d cycles after the injection pulse",
               last_scrub_fault_cyc - start);
      if (last_scrub_fault_cyc - start > InjectReportMax) begin
        $error("injection report took %0d cycles, limit %0d", last_scrub_fault_cyc - start,
               InjectReportMax);
        errors++;
      end
      if (last_scrub_fault.part != part_t'(owner) || last_scrub_fault.unowned ||
          last_scrub_fault.fault != FAULT_ECC_DOUBLE) begin
        $error("injection fault for partition %0d unowned %b, expected %0d owned",
               last_scrub_fault.part, last_scrub_fault.unowned, owner);
        errors++;
      end
    end
    idle(4);
    expect_count("read faults from the verify read",
                 rd_fault_seen[0] + rd_fault_seen[1] + rd_fault_seen[2] + rd_fault_seen[3], 0);
    read_row(1, 40, 2'd2);
    idle(4);
    expect_count("read faults for partition 2", rd_fault_seen[2], 1);

    // Single flip of a check bit with verify: counted as a correction, the live write survives
    write_row(3, 70, old_data);
    idle(2);
    start_inject(3, 70, 31, 36, 0, 1'b0, 1'b1);
    wr[3].valid = 1'b1;
    wr[3].row = 7'd70;
    wr[3].mask = 32'h8000_0001;
    wr[3].data = new_data;
    start = cyc;
    cycle();
    idle(10);
    owner = owner_of(70, owned);
    expect_count("corrections after single injection with verify", corr_seen[owner], 1);
    read_row(3, 70, part_t'(owner));
    idle(6);
    expect_count("corrections after reading the row", corr_seen[owner], 2);

    // Unowned row: empty region of partition 3
    part_cfg[3].reg_base = 7'd48;
    part_cfg[3].reg_limit = 7'd48;
    scrub_fault_seen = 0;
    start_inject(0, 96, 0, 1, 2, 1'b1, 1'b1);
    start = cyc;
    cycle();
    idle(10);
    expect_count("unowned injection reports", scrub_fault_seen, 1);
    if (!last_scrub_fault.unowned) begin
      $error("row 96 reported as owned by %0d", last_scrub_fault.part);
      errors++;
    end

    // First and last rows of regions
    foreach (boundary_rows[i]) begin
      scrub_fault_seen = 0;
      start_inject(i, boundary_rows[i], 0, 1, 2, 1'b1, 1'b1);
      cycle();
      idle(10);
      expect_count($sformatf("injection reports for row %0d", boundary_rows[i]), scrub_fault_seen,
                   1);
      if (last_scrub_fault.unowned || last_scrub_fault.part != boundary_parts[i]) begin
        $error("row %0d reported for partition %0d unowned %b, expected %0d", boundary_rows[i],
               last_scrub_fault.part, last_scrub_fault.unowned, boundary_parts[i]);
        errors++;
      end
    end
    part_cfg[3].reg_base = 7'd48;
    part_cfg[3].reg_limit = 7'd64;

    // Without verify the error stays latent until read
    scrub_fault_seen = 0;
    start_inject(2, 10, 4, 0, 0, 1'b0, 1'b0);
    cycle();
    idle(10);
    expect_count("reports of an unverified injection", scrub_fault_seen, 0);
    read_row(2, 10, 2'd0);
    idle(4);
    expect_count("corrections for partition 0", corr_seen[0], 1);

    // Double errors on every bank in one cycle, each charged to its reader
    for (int b = 0; b < NumBanks; b++) begin
      start_inject(b, 20 + b, b, 5, 6, 1'b1, 1'b0);
      cycle();
      idle(6);
    end
    reset_counters();
    for (int b = 0; b < NumBanks; b++) begin
      rd_req[b].valid = 1'b1;
      rd_req[b].row   = RowW'(20 + b);
      rd_req[b].part  = part_t'(b);
    end
    start = cyc;
    cycle();
    idle(8);
    for (int p = 0; p < NumParts; p++) begin
      expect_count($sformatf("read faults for partition %0d", p), rd_fault_seen[p], 1);
      if (last_rd_fault_cyc[p] - start > 6) begin
        $error("read fault for partition %0d took %0d cycles", p, last_rd_fault_cyc[p] - start);
        errors++;
      end
    end
    $display("inject: live writes kept, owned, unowned and latent cases checked");
  endtask

  // Keep a read of one bank wanted in every cycle, as a collector with a backlog does, and inject into
  // that bank. The injection takes the port at once, each displaced read is presented in the next free
  // cycle with correct data, and a verified injection is still reported 8 cycles after its pulse.
  task automatic test_inject_ahead_of_reads();
    localparam int Bank = 2;
    localparam int Row = 90;
    localparam int Span = 24;
    localparam int PulseAt = 6;
    int presented;
    int slipped;
    int pulse_cyc;
    logic owned;
    int owner;
    idle(20);
    owner = owner_of(Row, owned);
    for (int verify = 0; verify < 2; verify++) begin
      for (int same_row = 0; same_row < 2; same_row++) begin
        write_row(Bank, Row, random_row());
        write_row(Bank, Row + 1, random_row());
        idle(4);
        reset_counters();
        presented = 0;
        slipped = 0;
        pulse_cyc = -1;
        for (int n = 0; n < Span; n++) begin
          // Present the wanted read unless the flag of the cycle before blocks it
          if (rd_blocked[Bank]) begin
            slipped++;
          end else begin
            rd_req[Bank].valid = 1'b1;
            rd_req[Bank].row = RowW'(same_row && n % 2 == 0 ? Row : Row + 1);
            rd_req[Bank].part = part_t'(owner);
            presented++;
          end
          if (n == PulseAt) begin
            start_inject(Bank, Row, 5, 2, 33, 1'b1, 1'(verify));
            pulse_cyc = cyc;
          end
          cycle();
        end
        idle(RsvPeriod);
        expect_count($sformatf("reads displaced by an injection with verify %0d", verify), slipped,
                     verify ? 4 : 3);
        expect_count("reads presented", presented, Span - (verify ? 4 : 3));
        expect_count("verify reports", verify_fault_seen, verify);
        if (verify && verify_fault_seen == 1 && last_scrub_fault_cyc - pulse_cyc != InjectReportMax) begin
          $error("verified injection under reads reported %0d cycles after its pulse, expected %0d",
                 last_scrub_fault_cyc - pulse_cyc, InjectReportMax);
          errors++;
        end
        if ((rd_fault_seen[owner] > 0) != same_row) begin
          $error("%0d read faults with reads of the injected row %0d", rd_fault_seen[owner], same_row);
          errors++;
        end
        write_row(Bank, Row, random_row());
      end
    end
    $display("inject: reads of the injected bank slip by the held cycles, verify reported %0d cycles after the pulse",
             InjectReportMax);
  endtask

  // Offer verified double flips on distinct rows as fast as writes can come, honouring the
  // busy flag in each write's access phase, and check every accepted one is reported in time
  task automatic test_inject_back_to_back(input int period, input int count);
    int access_cyc[$];
    int used_bank[$];
    int used_row[$];
    int accepted;
    int refused;
    int reported;
    int worst;
    logic pulse_next;
    int phase;
    int start;
    idle(20);
    reset_counters();
    accepted = 0;
    refused = 0;
    reported = 0;
    worst = 0;
    pulse_next = 1'b0;
    phase = 0;
    start = cyc;
    while (accepted < count || pulse_next || reported < accepted) begin
      // Pulse the injection of the write accepted in the previous access phase
      if (pulse_next) begin
        start_inject(used_bank[$], used_row[$], accepted % WarpSize, accepted % EccW,
                     (accepted + 7) % EccW, 1'b1, 1'b1);
        pulse_next = 1'b0;
      end

      // Access phase of the next write, one in every period cycles
      phase = (phase + 1) % period;
      if (accepted < count && phase == 0) begin
        if (inject_busy) begin
          refused++;
        end else begin
          used_bank.push_back(accepted % NumBanks);
          used_row.push_back(100 + accepted / NumBanks);
          access_cyc.push_back(cyc);
          accepted++;
          pulse_next = 1'b1;
        end
      end

      // Match reports to writes in order
      if (scrub_fault_seen > reported) begin
        int latency;
        latency = last_scrub_fault_cyc - access_cyc[reported];
        if (latency > worst) worst = latency;
        if (latency > InjectApbLimit) begin
          $error("injection %0d reported %0d cycles after its write, limit %0d", reported, latency,
                 InjectApbLimit);
          errors++;
        end
        reported = scrub_fault_seen;
      end
      cycle();
      if (cyc - start > 50 * count) begin
        $error("back-to-back injections: %0d of %0d accepted reported", reported, accepted);
        errors++;
        break;
      end
    end
    idle(10);
    expect_count("reports of back-to-back injections", scrub_fault_seen, count);
    for (int b = 0; b < NumBanks; b++) begin
      expect_count($sformatf("bank %0d blocked cycles outside injections", b),
                   rd_blocked_cycles[b] + wr_blocked_cycles[b], 0);
    end
    if (refused == 0) begin
      $error("busy flag never refused a write at one write per %0d cycles", period);
      errors++;
    end
    $display("inject: %0d injections at one write per %0d cycles, %0d refused as busy", count,
             period, refused);
    $display("inject: worst report %0d cycles after the access phase", worst);

    // Clean the rows for the tests that follow
    foreach (used_row[i]) write_row(used_bank[i], used_row[i], random_row());
  endtask

  // Flip two bits of one word with two pulses `gap` cycles apart, as back-to-back register writes
  // give them, in each order of verify. Every verify read must see every flip before it, so the
  // second verify of two reports the double error, and a first verify counts one correction.
  task automatic test_inject_pair_one_word();
    localparam int Bank = 0;
    localparam int Row = 44;
    localparam int Word = 5;
    int first_cyc;
    int second_cyc;
    int owner;
    logic owned;
    idle(20);
    owner = owner_of(Row, owned);
    for (int gap = 1; gap <= 4; gap++) begin
      for (int order = 0; order < 3; order++) begin
        logic verify_first;
        logic verify_second;
        int want_corr;
        verify_first = (order != 0);
        verify_second = (order != 1);
        write_row(Bank, Row, random_row());
        idle(4);
        reset_counters();
        start_inject(Bank, Row, Word, 3, 0, 1'b0, verify_first);
        first_cyc = cyc;
        cycle();
        idle(gap - 1);
        start_inject(Bank, Row, Word, 17, 0, 1'b0, verify_second);
        second_cyc = cyc;
        cycle();
        while (scrub_fault_seen == 0 && cyc - second_cyc < 32) cycle();
        idle(4);
        want_corr = verify_first ? 1 : 0;
        expect_count($sformatf("gap %0d verify %b%b: verify reports", gap, verify_first,
                               verify_second), verify_fault_seen, verify_second ? 1 : 0);
        expect_count($sformatf("gap %0d verify %b%b: corrections", gap, verify_first, verify_second),
                     corr_seen[owner], want_corr);
        if (verify_second && verify_fault_seen == 1) begin
          $display("inject: pair %0d cycles apart, verify %b%b, double error reported %0d cycles after the second pulse",
                   gap, verify_first, verify_second, last_scrub_fault_cyc - second_cyc);
          if (last_scrub_fault_cyc - second_cyc > InjectApbLimit - 1) begin
            $error("gap %0d verify %b%b: report %0d cycles after the second pulse, limit %0d", gap,
                   verify_first, verify_second, last_scrub_fault_cyc - second_cyc,
                   InjectApbLimit - 1);
            errors++;
          end
          if (last_scrub_fault.unowned || last_scrub_fault.part != part_t'(owner)) begin
            $error("gap %0d: pair reported for partition %0d unowned %b, expected %0d", gap,
                   last_scrub_fault.part, last_scrub_fault.unowned, owner);
            errors++;
          end
        end

        // Both flips are in the word, so a read finds the double error
        read_row(Bank, Row, part_t'(owner));
        idle(4);
        expect_count($sformatf("gap %0d verify %b%b: read faults", gap, verify_first,
                               verify_second), rd_fault_seen[owner], 1);
      end
    end
    write_row(Bank, Row, random_row());
    $display("inject: pairs on one word 1 to 4 cycles apart, each verify sees the flips before it");
  endtask

  // Step to the cycle of the scrub read of the row, outside any injection
  task automatic wait_scrub_read(input int b, input int row);
    logic found;
    found = 1'b0;
    while (!found) begin
      found = rd_blocked[b] && !inject_holds(b, cyc);
      found &= (scrub_reads[b] % BankRows == (row + 1) % BankRows);
      if (!found) cycle();
    end
  endtask

  // The scrubber corrects a single error, and drops the write-back after an intervening write
  task automatic test_scrubber();
    warp_data_t data, late;
    int   row;
    int   target;
    int   b;
    logic owned;
    int   owner;
    reset_counters();
    b = 1;

    // Plant a single error in a row the scrubber reaches soon
    row = (scrub_reads[b] + 6) % BankRows;
    data = random_row();
    write_row(b, row, data);
    idle(2);
    start_inject(b, row, 17, 12, 0, 1'b0, 1'b0);
    cycle();
    idle(6);
    core_cfg.scrub_interval = 16'd16;
    target = scrub_reads[b] + BankRows;
    while (scrub_reads[b] < target) cycle();
    core_cfg.scrub_interval = '0;
    idle(RsvPeriod);
    owner = owner_of(row, owned);
    expect_count("scrub corrections", corr_seen[owner], 1);
    read_row(b, row, part_t'(owner));
    expect_count("bank write port uses by the scrubber", wr_blocked_cycles[b], 1);
    $display("scrub: single error corrected in bank %0d row %0d", b, row);

    // Rewrite the faulty word between the scrub read and its write-back
    for (int delay = 0; delay < 3; delay++) begin
      reset_counters();
      row  = (scrub_reads[b] + 3) % BankRows;
      data = random_row();
      late = random_row();
      write_row(b, row, data);
      idle(2);
      start_inject(b, row, 5, 20, 0, 1'b0, 1'b0);
      cycle();
      idle(6);
      core_cfg.scrub_interval = 16'd16;
      while (scrub_reads[b] % BankRows != row) cycle();
      // The scrub read of the row is in this cycle
      while (!(rd_blocked[b] && (scrub_reads[b] % BankRows == (row + 1) % BankRows))) cycle();
      idle(delay);
      wr[b].valid = 1'b1;
      wr[b].row   = RowW'(row);
      wr[b].mask  = 32'h0000_0020;
      wr[b].data  = late;
      cycle();
      core_cfg.scrub_interval = '0;
      idle(RsvPeriod);
      expect_count($sformatf("write-backs with a write %0d cycles after the scrub read", delay),
                   wr_blocked_cycles[b], 0);
      read_row(b, row, 2'd0);
    end
    $display("scrub: write-back dropped after writes 0, 1 and 2 cycles after the scrub read");

    // Start an injection on another row of the bank 0, 1 or 2 cycles after the scrub read, so
    // that it holds the bank when the write-back is due: the write-back waits and is done
    for (int delay = 0; delay < 4; delay++) begin
      logic verify;
      int other;
      int other_owner;
      int expected[NumParts];
      verify = (delay == 3);
      row = (scrub_reads[b] + 3) % BankRows;
      other = (row + 64) % BankRows;
      owner = owner_of(row, owned);
      other_owner = owner_of(other, owned);
      write_row(b, row, random_row());
      write_row(b, other, random_row());
      idle(2);
      start_inject(b, row, 11, 7, 0, 1'b0, 1'b0);
      cycle();
      idle(6);
      reset_counters();
      core_cfg.scrub_interval = 16'd16;
      wait_scrub_read(b, row);
      core_cfg.scrub_interval = '0;
      idle(delay % 3);
      start_inject(b, other, 2, 30, 0, 1'b0, verify);
      cycle();
      idle(RsvPeriod);
      expect_count($sformatf("write-backs held by an injection %0d cycles late", delay % 3),
                   wr_blocked_cycles[b], 1);
      foreach (expected[p]) expected[p] = 0;
      expected[owner]++;
      if (verify) expected[other_owner]++;
      foreach (expected[p]) begin
        expect_count($sformatf("corrections for partition %0d with a held write-back", p),
                     corr_seen[p], expected[p]);
      end

      // The row now reads clean, so a read counts no further correction
      read_row(b, row, part_t'(owner));
      idle(4);
      expect_count("corrections after reading the row", corr_seen[owner], expected[owner]);
      write_row(b, other, random_row());
    end
    $display("scrub: write-back held behind an injection on another row and then done");

    // An injection that writes the scrubbed row itself drops the held write-back
    for (int delay = 0; delay < 2; delay++) begin
      reset_counters();
      row = (scrub_reads[b] + 3) % BankRows;
      write_row(b, row, random_row());
      idle(2);
      start_inject(b, row, 11, 7, 0, 1'b0, 1'b0);
      cycle();
      idle(6);
      reset_counters();
      core_cfg.scrub_interval = 16'd16;
      wait_scrub_read(b, row);
      core_cfg.scrub_interval = '0;
      idle(delay);
      start_inject(b, row, 3, 30, 0, 1'b0, 1'b0);
      cycle();
      idle(RsvPeriod);
      expect_count($sformatf("write-backs after an injection of the row %0d cycles late", delay),
                   wr_blocked_cycles[b], 0);
      read_row(b, row, 2'd0);
      write_row(b, row, random_row());
    end
    $display("scrub: held write-back dropped when the injection writes the scrubbed row");

    // Zero the scrubbed row with a write of every lane, as a region clear does, 0 to 3 cycles after
    // the read. The write-back must not restore the old word. A double error read before a write of
    // the next 3 cycles is reported unowned, and one zeroed 3 cycles late against the row's owner.
    // Other banks hold double errors of earlier steps, so only reports within 5 cycles of the read
    // are counted, before the next bank's slot.
    for (int two = 0; two < 2; two++) begin
      for (int delay = 0; delay < 4; delay++) begin
        int want_reports;
        int reports;
        int read_cyc;
        logic owned;
        int owner;
        row = (scrub_reads[b] + 3) % BankRows;
        owner = owner_of(row, owned);
        write_row(b, row, random_row());
        idle(2);
        start_inject(b, row, 9, 4, 25, two[0], 1'b0);
        cycle();
        idle(6);
        reset_counters();
        core_cfg.scrub_interval = 16'd16;
        wait_scrub_read(b, row);
        read_cyc = cyc;
        core_cfg.scrub_interval = '0;
        idle(delay);
        wr[b].valid = 1'b1;
        wr[b].row   = RowW'(row);
        wr[b].mask  = '1;
        wr[b].data  = '0;
        cycle();
        idle(RsvPeriod);
        want_reports = two;
        reports = 0;
        foreach (scrub_fault_cycs[i]) begin
          if (scrub_fault_cycs[i] > read_cyc && scrub_fault_cycs[i] <= read_cyc + 5) begin
            logic want_unowned;
            want_unowned = delay < 3 || !owned;
            $display("scrub: report %0d cycles after the read, unowned %b, row %0d owned %b",
                     scrub_fault_cycs[i] - read_cyc, scrub_fault_unowned[i], row, owned);
            if (scrub_fault_unowned[i] !== want_unowned) begin
              $error("row zeroed %0d cycles after the scrub read: report unowned %b, expected %b", delay,
                     scrub_fault_unowned[i], want_unowned);
              errors++;
            end
            reports++;
          end
        end
        expect_count($sformatf(
                     "%s reports with the row zeroed %0d cycles after the scrub read",
                     two ? "double-error" : "single-error",
                     delay
                     ), reports, want_reports);
        expect_count("scrub reports on verify_fault_o", verify_fault_seen, 0);
        read_row(b, row, 2'd0);
      end
    end
    $display("scrub: zeroed row stays zero, double error reported unowned when zeroed 0 to 2 cycles after the read");

    // A verify read reports even when a write of every lane reaches the row in the next free cycle
    reset_counters();
    row = (scrub_reads[b] + 3) % BankRows;
    write_row(b, row, random_row());
    idle(2);
    start_inject(b, row, 9, 4, 25, 1'b1, 1'b1);
    cycle();
    idle(2);
    while (wr_blocked_prev[b]) cycle();
    wr[b].valid = 1'b1;
    wr[b].row   = RowW'(row);
    wr[b].mask  = '1;
    wr[b].data  = '0;
    cycle();
    idle(RsvPeriod);
    expect_count("verify reports with the row zeroed right after the verify read", verify_fault_seen,
                 1);
    read_row(b, row, 2'd0);
    $display("inject: verify report kept when the row is zeroed right after the verify read");
  endtask

  // Parity covers each predicate and survives partial writes
  task automatic test_pred_parity();
    slot_t slot;
    slot = 5'd13;
    check_phase = 1'b0;
    pred_wr[0].valid = 1'b1;
    pred_wr[0].slot = slot;
    pred_wr[0].idx = 2'd2;
    pred_wr[0].mask = '1;
    pred_wr[0].value = 32'h1234_5678;
    cycle();
    dut.u_ctrl.u_pred.pred_q[slot][2][9] = ~dut.u_ctrl.u_pred.pred_q[slot][2][9];
    pred_rd_slot = slot;
    // The parity check of a read is reported in the next cycle
    cycle();
    if (!pred_rd_err) begin
      $error("corrupted predicate not detected");
      errors++;
    end
    pred_wr[1].valid = 1'b1;
    pred_wr[1].slot  = slot;
    pred_wr[1].idx   = 2'd2;
    pred_wr[1].mask  = 32'h0000_00ff;
    pred_wr[1].value = 32'hffff_ffff;
    cycle();
    pred_rd_slot = slot;
    #1;
    if (!pred_fault.valid || pred_fault.part != core_cfg.slot_owner[slot] ||
        pred_fault.fault != FAULT_PRED_PARITY) begin
      $error("predicate fault event missing or wrong: valid %b part %0d", pred_fault.valid,
             pred_fault.part);
      errors++;
    end
    if (!pred_rd_err) begin
      $error("partial write hid a predicate parity error");
      errors++;
    end
    warp_init.valid = 1'b1;
    warp_init.slot  = slot;
    cycle();
    pred_rd_slot = slot;
    cycle();
    if (pred_rd_err) begin
      $error("warp init did not clear the predicate parity error");
      errors++;
    end
    for (int i = 0; i < NumPreds; i++) pred_model[slot][i] = '0;
    cycle();
    check_phase = 1'b1;
    $display("pred: parity error found, kept across a partial write, cleared by warp init");
  endtask

  // Reset in mid-traffic restarts the sweep
  task automatic test_reset_mid_traffic();
    for (int i = 0; i < 50; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!rd_blocked[b]) begin
          rd_req[b].valid = 1'b1;
          rd_req[b].row   = RowW'($urandom_range(0, 127));
        end
        if (!wr_blocked_prev[b]) begin
          wr[b].valid = 1'b1;
          wr[b].row   = RowW'($urandom_range(0, 127));
          wr[b].mask  = $urandom();
          wr[b].data  = random_row();
        end
      end
      cycle();
    end
    test_init_and_first_access();
    $display("reset: sweep repeated after a reset in mid-traffic");
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    check_phase = 1'b1;
    clear_inputs();
    pred_rd_slot = '0;
    core_cfg.slot_owner = {16'hffff, 16'haaaa, 16'h5555, 16'h0000};
    core_cfg.scrub_interval = 16'd256;
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '0;
      part_cfg[p].reg_base = 7'(16 * p);
      part_cfg[p].reg_limit = 7'(16 * p + 16);
    end
    for (int p = 0; p < NumParts; p++) last_rd_fault_cyc[p] = 0;
    reset_counters();

    test_init_and_first_access();
    test_random_traffic();
    test_injection();
    test_inject_back_to_back(2, 24);
    test_inject_back_to_back(1, 24);
    test_inject_pair_one_word();
    test_inject_ahead_of_reads();
    test_scrubber();
    test_pred_parity();
    test_reset_mid_traffic();

    if (errors != 0) $fatal(1, "tb_ksc_regfile: %0d errors", errors);
    $display("tb_ksc_regfile: PASS (%0d cycles)", cyc);
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $fatal(1, "tb_ksc_regfile: cycle watchdog expired");
  end

endmodule
