// Register-file control

module ksc_rf_ctrl
  import ksc_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic       [ NumBanks-1:0]           wr_valid_i,
    input  logic       [ NumBanks-1:0][RowW-1:0] wr_row_i,
    input  mask_t      [ NumBanks-1:0]           wr_mask_i,
    output logic       [ NumBanks-1:0]           rd_rsp_valid_o,
    output logic       [ NumBanks-1:0]           rd_rsp_err_single_o,
    output logic       [ NumBanks-1:0]           rd_rsp_err_double_o,
    output logic       [ NumBanks-1:0]           rd_blocked_o,
    output logic       [ NumBanks-1:0]           wr_blocked_o,
    input  logic                                 pred_rd_valid_i,
    input  slot_t                                pred_rd_slot_i,
    output mask_t      [ NumPreds-1:0]           pred_rd_data_o,
    output logic                                 pred_rd_err_o,
    input  pred_wr_t   [NumPredWr-1:0]           pred_wr_i,
    // Only the valid bit and slot of a warp launch are used here
    // verilator lint_off UNUSEDSIGNAL
    input  warp_init_t                           warp_init_i,
    // verilator lint_on UNUSEDSIGNAL
    input  core_cfg_t                            core_cfg_i,
    input  rf_inject_t                           inject_i,
    output logic                                 inject_busy_o,
    output logic                                 init_done_o,
    output fault_evt_t                           rd_fault_o,
    output fault_evt_t                           scrub_fault_o,
    output fault_evt_t                           verify_fault_o,
    output fault_evt_t                           pred_fault_o,
    output logic       [ NumParts-1:0]           ecc_corrected_o,
    output logic       [ NumBanks-1:0]           bank_rd_allow_o,
    output logic       [ NumBanks-1:0]           bank_maint_rd_o,
    output logic       [     RowW-1:0]           bank_maint_row_o,
    output logic       [ NumBanks-1:0]           bank_wr_allow_o,
    output logic                                 bank_clear_o,
    output logic       [     RowW-1:0]           bank_clear_row_o,
    output logic       [ NumBanks-1:0]           bank_raw_o,
    output logic       [     RowW-1:0]           bank_raw_row_o,
    output logic       [    LaneW-1:0]           bank_raw_word_o,
    output logic       [     EccW-1:0]           bank_raw_flip_o,
    output logic       [ NumBanks-1:0]           bank_held_o,
    output logic       [     RowW-1:0]           bank_held_row_o,
    output mask_t                                bank_held_mask_o,
    output warp_data_t                           bank_held_data_o,
    input  logic       [ NumBanks-1:0]           rsp_valid_i,
    input  logic       [ NumBanks-1:0]           rsp_maint_i,
    input  logic       [ NumBanks-1:0][RowW-1:0] rsp_row_i,
    input  part_t      [ NumBanks-1:0]           rsp_part_i,
    input  logic       [ NumBanks-1:0]           rsp_owned_i,
    input  part_t      [ NumBanks-1:0]           rsp_owner_i,
    input  logic       [ NumBanks-1:0]           rsp_dirty_i,
    input  logic       [ NumBanks-1:0]           rsp_replaced_i,
    input  warp_data_t [ NumBanks-1:0]           rsp_data_i,
    input  mask_t      [ NumBanks-1:0]           rsp_single_i,
    input  mask_t      [ NumBanks-1:0]           rsp_double_i
);

  `include "ksc_assert.svh"

  localparam int unsigned InitCountW = RowW + 1;
  localparam int unsigned IntervalW = 16;
  localparam int unsigned ScrubStride = ReservedPeriod / NumBanks;
  localparam int unsigned InjectDepth = 2;
  localparam int unsigned CorrCountW = 4;
  localparam int unsigned CorrIncW = 3;
  localparam logic [CorrCountW-1:0] CorrCountMax = '1;
  localparam logic [5:0] MaxBit = 6'(EccW - 1);

  typedef enum logic [2:0] {
    INJ_IDLE,
    INJ_READ,
    INJ_WAIT,
    INJ_WRITE,
    INJ_VERIFY
  } inj_state_e;

  typedef enum logic [1:0] {
    MAINT_SCRUB,
    MAINT_INJECT,
    MAINT_VERIFY
  } maint_kind_e;

  typedef struct packed {
    logic             valid;
    maint_kind_e      kind;
    logic [BankW-1:0] bank;
  } maint_t;

  // Reserved-slot counter and init sweep
  logic [ReservedPeriodW-1:0] slot_q, slot_d;
  logic [InitCountW-1:0] init_row_q;
  logic init_done;

  // Scrubber
  logic [IntervalW-1:0] interval_q, interval_d;
  logic scrub_tick;
  logic [NumBanks-1:0] scrub_pend_q, scrub_pend_d;
  logic [NumBanks-1:0] scrub_rd_q, scrub_rd_d;
  logic [NumBanks-1:0][RowW-1:0] scrub_row_q;

  // Scrub write-back buffer
  logic wb_valid_q, wb_valid_d, wb_load;
  logic wb_offer;
  logic wb_issue;
  logic wb_overwritten;
  logic [BankW-1:0] wb_bank_q;
  logic [RowW-1:0] wb_row_q;
  mask_t wb_mask_q;
  warp_data_t wb_data_q;

  // Injection engine
  inj_state_e inj_state_q, inj_state_d;
  // The held request keeps its valid bit, which the state already implies
  // verilator lint_off UNUSEDSIGNAL
  rf_inject_t inj_q;
  // verilator lint_on UNUSEDSIGNAL
  rf_inject_t inj_src;
  logic inj_start;
  logic inj_drop;
  logic inj_fifo_valid;
  rf_inject_t inj_fifo_head;
  logic inj_fifo_ready;
  logic [$clog2(InjectDepth + 1)-1:0] inj_fifo_count;
  logic [NumBanks-1:0] inj_hold;
  logic [EccW-1:0] inj_flip;

  // Maintenance read pipeline
  maint_t maint_req, maint_addr_q, maint_dec_q;
  logic [RowW-1:0] maint_row;

  // Writes that each bank takes in this cycle
  logic [NumBanks-1:0] wr_now_valid;
  logic [NumBanks-1:0][RowW-1:0] wr_now_row;
  logic [NumBanks-1:0] wr_now_full;

  // Fault and correction reporting
  logic pred_err;
  logic pred_rd_valid_q;
  slot_t pred_rd_slot_q;
  pred_wr_t [NumPredWr-1:0] pred_wr_q;
  logic pred_init_valid_q;
  slot_t pred_init_slot_q;
  logic maint_report;
  logic [NumParts-1:0] rd_fault_new;
  logic [NumParts-1:0] rd_fault_pend_q, rd_fault_pend_d;
  logic [NumParts-1:0] rd_fault_req;
  logic [NumParts-1:0] rd_fault_gnt;
  part_t rd_fault_idx;
  logic rd_fault_any;
  fault_evt_t rd_fault_q, scrub_fault_q, scrub_fault_d, pred_fault_q;
  fault_evt_t verify_fault_q;
  logic maint_verify;
  logic [NumParts-1:0][CorrIncW-1:0] corr_inc;
  logic [NumParts-1:0][CorrCountW-1:0] corr_pend_q, corr_pend_d;

  // ------------------------------------------------------------------
  // Reserved slots and init sweep
  // ------------------------------------------------------------------

  assign slot_d = slot_q + 1'b1;
  assign init_done = init_row_q[RowW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      init_row_q <= '0;
    end else begin
      slot_q <= slot_d;
      if (!init_done) begin
        init_row_q <= init_row_q + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Scrubber
  // ------------------------------------------------------------------

  // Count cycles between scrub rows
  always_comb begin
    scrub_tick = 1'b0;
    interval_d = '0;
    if (init_done && (core_cfg_i.scrub_interval != '0)) begin
      scrub_tick = (interval_q >= core_cfg_i.scrub_interval - 1'b1);
      interval_d = scrub_tick ? '0 : interval_q + 1'b1;
    end
  end

  // Give each bank its own reserved read slot, four cycles apart, so one write-back buffer
  // serves all banks and at most one maintenance read is decoded per cycle. Skip the slot while a
  // correction waits, because back-to-back injections can hold it past the next decode.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      scrub_rd_d[b] = scrub_pend_q[b] && init_done && (inj_state_d == INJ_IDLE) && !wb_valid_q &&
                      (slot_d == ReservedPeriodW'(b * ScrubStride));
      scrub_pend_d[b] = (scrub_pend_q[b] && !scrub_rd_d[b]) || scrub_tick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q   <= '0;
      scrub_pend_q <= '0;
      scrub_rd_q   <= '0;
      scrub_row_q  <= '0;
    end else begin
      interval_q   <= interval_d;
      scrub_pend_q <= scrub_pend_d;
      scrub_rd_q   <= scrub_rd_d;
      for (int b = 0; b < NumBanks; b++) begin
        if (scrub_rd_q[b]) begin
          scrub_row_q[b] <= scrub_row_q[b] + 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Injection engine
  // ------------------------------------------------------------------

  // Queue every injection
  ksc_fifo #(
      .Depth (InjectDepth),
      .data_t(rf_inject_t)
  ) u_inject_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(inject_i.valid),
      .push_ready_o(inj_fifo_ready),
      .push_data_i (inject_i),
      .pop_valid_o (inj_fifo_valid),
      .pop_ready_i (inj_start),
      .pop_data_o  (inj_fifo_head),
      .count_o     (inj_fifo_count)
  );

  // Start only from the queue, so the blocked flags are known a cycle ahead, and start the next
  // injection in the last cycle of the one before
  logic inj_last;

  assign inj_last = (inj_state_q == INJ_VERIFY) || ((inj_state_q == INJ_WRITE) && !inj_q.verify);
  assign inj_src = inj_fifo_head;
  assign inj_start = ((inj_state_q == INJ_IDLE) || inj_last) && init_done && inj_fifo_valid;
  assign inj_drop = inject_i.valid && !inj_fifo_ready;

  // Refuse the next write while one more pulse could fill the queue. A pulse of the previous
  // write may still be on its way, so one entry is kept free for it.
  assign inject_busy_o = (32'(inj_fifo_count) >= InjectDepth - 1);

  // Step read, wait, write-back and the optional verify read
  always_comb begin
    inj_state_d = inj_state_q;
    unique case (inj_state_q)
      INJ_IDLE:   inj_state_d = inj_start ? INJ_READ : INJ_IDLE;
      INJ_READ:   inj_state_d = INJ_WAIT;
      INJ_WAIT:   inj_state_d = INJ_WRITE;
      INJ_WRITE:  inj_state_d = inj_q.verify ? INJ_VERIFY : (inj_start ? INJ_READ : INJ_IDLE);
      INJ_VERIFY: inj_state_d = inj_start ? INJ_READ : INJ_IDLE;
      default:    inj_state_d = INJ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_state_q <= INJ_IDLE;
      inj_q <= '0;
    end else begin
      inj_state_q <= inj_state_d;
      if (inj_start) begin
        inj_q <= inj_src;
      end
    end
  end

  // Hold the whole bank from the first read to the last access
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      inj_hold[b] = (inj_state_q != INJ_IDLE) && (inj_q.bank == BankW'(b));
    end
  end

  // Choose the bits to flip in the stored code word, which the bank reads back itself
  assign inj_flip = (EccW'(1) << inj_q.bit0) | (inj_q.two_bits ? (EccW'(1) << inj_q.bit1) : '0);

  // ------------------------------------------------------------------
  // Port sharing
  // ------------------------------------------------------------------

  // Both blocked flags cover the next cycle, because the collector and the writeback arbiter
  // register them. A write port is held for the sweep and the injection of the next cycle and for
  // a scrub write-back that is already waiting. A write-back loaded this cycle is not known ahead,
  // so it gives way to a write that arrives in its first cycle and takes the port in the next.
  logic [NumBanks-1:0] inj_hold_next;
  logic [NumBanks-1:0] rd_blocked;
  logic init_done_next;

  assign init_done_next = init_done || (init_row_q[RowW-1:0] == '1);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      inj_hold_next[b] = (inj_state_d != INJ_IDLE) &&
                         ((inj_start ? inj_src.bank : inj_q.bank) == BankW'(b));
      rd_blocked[b] = !init_done || scrub_rd_q[b] || inj_hold[b];
      rd_blocked_o[b] = !init_done_next || scrub_rd_d[b] || inj_hold_next[b];
      wr_blocked_o[b] = !init_done_next || (wb_valid_q && (wb_bank_q == BankW'(b))) ||
                        inj_hold_next[b];
    end
  end

  // Pick this cycle's maintenance read
  always_comb begin
    maint_req = '0;
    maint_row = '0;
    if ((inj_state_q == INJ_READ) || (inj_state_q == INJ_VERIFY)) begin
      maint_req.valid = 1'b1;
      maint_req.kind = (inj_state_q == INJ_READ) ? MAINT_INJECT : MAINT_VERIFY;
      maint_req.bank = inj_q.bank;
      maint_row = inj_q.row;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (scrub_rd_q[b]) begin
        maint_req.valid = 1'b1;
        maint_req.kind = MAINT_SCRUB;
        maint_req.bank = BankW'(b);
        maint_row = scrub_row_q[b];
      end
    end
  end

  // Open each bank's ports and offer the maintenance reads and writes. Every signal here comes from
  // registers, and each bank picks between its own ports and these in the bank itself.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_maint_rd_o[b] = maint_req.valid && (maint_req.bank == BankW'(b));
      bank_rd_allow_o[b] = !rd_blocked[b];
      bank_wr_allow_o[b] = init_done && !inj_hold[b];
      bank_raw_o[b] = (inj_state_q == INJ_WRITE) && inj_hold[b];
      bank_held_o[b] = wb_offer && (wb_bank_q == BankW'(b));
    end
  end

  assign bank_maint_row_o = maint_row;
  assign bank_clear_o = !init_done;
  assign bank_clear_row_o = init_row_q[RowW-1:0];
  assign bank_raw_row_o = inj_q.row;
  assign bank_raw_word_o = inj_q.word;
  assign bank_raw_flip_o = inj_flip;
  assign bank_held_row_o = wb_row_q;
  assign bank_held_mask_o = wb_mask_q;
  assign bank_held_data_o = wb_data_q;

  // Flag collector reads in the decode cycle, unregistered. The data goes from the bank straight to
  // the port.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rd_rsp_valid_o[b] = rsp_valid_i[b] && !rsp_maint_i[b];
      rd_rsp_err_single_o[b] = |rsp_single_i[b];
      rd_rsp_err_double_o[b] = |rsp_double_i[b];
    end
  end

  // Follow the choice of each bank, in the same order: sweep, injection, port, held write-back
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic take_port;
      take_port = bank_wr_allow_o[b] && wr_valid_i[b];
      wr_now_valid[b] = bank_clear_o || bank_raw_o[b] || take_port || bank_held_o[b];
      wr_now_row[b] = wb_row_q;
      wr_now_full[b] = bank_held_o[b] && (wb_mask_q == '1);
      if (bank_clear_o) begin
        wr_now_row[b]  = init_row_q[RowW-1:0];
        wr_now_full[b] = 1'b1;
      end else if (bank_raw_o[b]) begin
        wr_now_row[b]  = inj_q.row;
        wr_now_full[b] = ((mask_t'(1) << inj_q.word) == '1);
      end else if (take_port) begin
        wr_now_row[b]  = wr_row_i[b];
        wr_now_full[b] = (wr_mask_i[b] == '1);
      end
    end
  end

  // ------------------------------------------------------------------
  // Maintenance decode and write-back
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_addr_q <= '0;
      maint_dec_q  <= '0;
    end else begin
      maint_addr_q <= maint_req;
      maint_dec_q  <= maint_addr_q;
    end
  end

  assign maint_report = maint_dec_q.valid && (maint_dec_q.kind != MAINT_INJECT);

  // Add the write of the decode cycle to what the bank saw of the row since the read
  logic dec_wr_hit;
  logic dec_dirty;
  logic dec_replaced;

  assign dec_wr_hit = (wr_now_row[maint_dec_q.bank] == rsp_row_i[maint_dec_q.bank]);
  assign dec_dirty = rsp_dirty_i[maint_dec_q.bank] || (wr_now_valid[maint_dec_q.bank] && dec_wr_hit);
  assign dec_replaced = rsp_replaced_i[maint_dec_q.bank] ||
                        (wr_now_full[maint_dec_q.bank] && dec_wr_hit);

  // Keep a scrub correction unless the row was written since the read
  assign wb_load = maint_dec_q.valid && (maint_dec_q.kind == MAINT_SCRUB) &&
                   (|rsp_single_i[maint_dec_q.bank]) && !dec_dirty;

  // Hold the write-back while an injection owns the bank or is about to, or while a write takes the
  // port, and drop it when any write reaches the row first
  assign wb_offer = wb_valid_q && !inj_hold[wb_bank_q] && !inj_hold_next[wb_bank_q];
  assign wb_issue = wb_offer && !wr_valid_i[wb_bank_q];
  assign wb_overwritten = !wb_issue && wr_now_valid[wb_bank_q] && (wr_now_row[wb_bank_q] == wb_row_q);
  assign wb_valid_d = wb_load || (wb_valid_q && !wb_issue && !wb_overwritten);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_bank_q <= maint_dec_q.bank;
      wb_row_q  <= rsp_row_i[maint_dec_q.bank];
      wb_mask_q <= rsp_single_i[maint_dec_q.bank];
      wb_data_q <= rsp_data_i[maint_dec_q.bank];
    end
  end

  // ------------------------------------------------------------------
  // Faults and corrections
  // ------------------------------------------------------------------

  // Charge a collector read's double error to the reading partition
  always_comb begin
    rd_fault_new = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rsp_valid_i[b] && !rsp_maint_i[b] && (|rsp_double_i[b])) begin
        rd_fault_new[rsp_part_i[b]] = 1'b1;
      end
    end
  end

  assign rd_fault_req = rd_fault_pend_q | rd_fault_new;

  ksc_rr_arb #(
      .N(NumParts)
  ) u_rd_fault_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_fault_req),
      .advance_i  (1'b1),
      .gnt_o      (rd_fault_gnt),
      .gnt_idx_o  (rd_fault_idx),
      .gnt_valid_o(rd_fault_any)
  );

  assign rd_fault_pend_d = rd_fault_req & ~rd_fault_gnt;

  // Report a scrub or verify double error for the row's owner. A scrub read of a row that a write
  // of every lane has replaced since the read reports it unowned, because the word is gone but the
  // RAM may have a hard fault. A verify read always names the owner, on its own port.
  logic maint_owned;

  assign maint_verify = (maint_dec_q.kind == MAINT_VERIFY);
  assign maint_owned  = rsp_owned_i[maint_dec_q.bank] && (maint_verify || !dec_replaced);

  always_comb begin
    scrub_fault_d = '0;
    if (maint_report && (|rsp_double_i[maint_dec_q.bank])) begin
      scrub_fault_d.valid = 1'b1;
      scrub_fault_d.part = maint_owned ? rsp_owner_i[maint_dec_q.bank] : '0;
      scrub_fault_d.unowned = !maint_owned;
      scrub_fault_d.fault = FAULT_ECC_DOUBLE;
    end
  end

  // Count corrected rows per owning partition
  always_comb begin
    corr_inc = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rsp_valid_i[b] && (!rsp_maint_i[b] || maint_report) && (|rsp_single_i[b]) && rsp_owned_i[b]) begin
        corr_inc[rsp_owner_i[b]] = corr_inc[rsp_owner_i[b]] + 1'b1;
      end
    end
  end

  // Drain the counts one pulse per cycle, saturating
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [CorrCountW:0] sum;
      sum = {1'b0, corr_pend_q[p]} + (CorrCountW + 1)'(corr_inc[p]) -
            (CorrCountW + 1)'(corr_pend_q[p] != '0);
      corr_pend_d[p] = sum[CorrCountW] ? CorrCountMax : sum[CorrCountW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fault_pend_q <= '0;
      rd_fault_q <= '0;
      scrub_fault_q <= '0;
      verify_fault_q <= '0;
      pred_fault_q <= '0;
      corr_pend_q <= '0;
    end else begin
      rd_fault_pend_q <= rd_fault_pend_d;
      rd_fault_q.valid <= rd_fault_any;
      rd_fault_q.part <= rd_fault_idx;
      rd_fault_q.unowned <= 1'b0;
      rd_fault_q.fault <= rd_fault_any ? FAULT_ECC_DOUBLE : FAULT_NONE;
      scrub_fault_q <= maint_verify ? '0 : scrub_fault_d;
      verify_fault_q <= maint_verify ? scrub_fault_d : '0;
      pred_fault_q.valid <= pred_err;
      pred_fault_q.part <= core_cfg_i.slot_owner[pred_rd_slot_q];
      pred_fault_q.unowned <= 1'b0;
      pred_fault_q.fault <= pred_err ? FAULT_PRED_PARITY : FAULT_NONE;
      corr_pend_q <= corr_pend_d;
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ecc_corrected_o[p] = (corr_pend_q[p] != '0);
    end
  end

  assign init_done_o = init_done;
  assign rd_fault_o = rd_fault_q;
  assign scrub_fault_o = scrub_fault_q;
  assign verify_fault_o = verify_fault_q;
  assign pred_fault_o = pred_fault_q;

  // ------------------------------------------------------------------
  // Predicate file
  // ------------------------------------------------------------------

  // Register the predicate read where it enters and return the data in the next cycle, so the
  // issue path ends here and the collector forms the execution mask from registers. Register the
  // writes and launch clears as well, because a parity update reads the old predicate and does not
  // fit behind the input budget. The file applies them a cycle later and forwards them to the read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_rd_valid_q   <= 1'b0;
      pred_rd_slot_q    <= '0;
      pred_wr_q         <= '0;
      pred_init_valid_q <= 1'b0;
      pred_init_slot_q  <= '0;
    end else begin
      pred_rd_valid_q   <= pred_rd_valid_i;
      pred_rd_slot_q    <= pred_rd_slot_i;
      pred_wr_q         <= pred_wr_i;
      pred_init_valid_q <= warp_init_i.valid;
      pred_init_slot_q  <= warp_init_i.slot;
    end
  end

  ksc_rf_pred u_pred (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (pred_rd_valid_q),
      .rd_slot_i   (pred_rd_slot_q),
      .rd_data_o   (pred_rd_data_o),
      .rd_err_o    (pred_err),
      .wr_i        (pred_wr_q),
      .init_valid_i(pred_init_valid_q),
      .init_slot_i (pred_init_slot_q)
  );

  assign pred_rd_err_o = pred_err;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  for (genvar b = 0; b < NumBanks; b++) begin : g_assert
    `KSC_ASSERT(WriteNotHeld, wr_valid_i[b] |-> init_done && !inj_hold[b])
    `KSC_ASSERT(OneMaintenanceWrite, $onehot0({bank_clear_o, bank_raw_o[b], bank_held_o[b]}))
  end

  `KSC_ASSERT(OneScrubRead, $onehot0(scrub_rd_q))
  `KSC_ASSERT(ScrubNotDuringInjection,
              !((|scrub_rd_q) && ((inj_state_q == INJ_READ) || (inj_state_q == INJ_VERIFY))))
  `KSC_ASSERT(WriteBackNotDuringInjection, !(wb_issue && inj_hold[wb_bank_q]))
  `KSC_ASSERT(WriteBackNotOverwritten, !(wb_load && wb_valid_q && !wb_issue))
  `KSC_ASSERT(InjectNeverDropped, !inj_drop)
  `KSC_ASSERT_IF(InjectBitsInRange, inject_i.valid,
                 (inject_i.bit0 <= MaxBit) && (!inject_i.two_bits || (inject_i.bit1 <= MaxBit)))
  `KSC_ASSERT(InitDoneStays, init_done |=> init_done)
  `KSC_ASSERT(InjectQueueBounded, 32'(inj_fifo_count) <= InjectDepth)
  `KSC_ASSERT(InjectStartsWithinFour, inj_fifo_valid && init_done |-> inj_start || $past
                                      (inj_start, 1) || $past(inj_start, 2) || $past(inj_start, 3))
  `KSC_ASSERT(InjectReadAfterStart, inj_start |=> inj_state_q == INJ_READ)
  `KSC_ASSERT(
      VerifyAfterWriteBack,
      (inj_state_q == INJ_WRITE) && inj_q.verify |=> maint_req.valid && (maint_req.kind == MAINT_VERIFY) && (maint_req.bank == $past
      (inj_q.bank)) && (maint_row == $past(inj_q.row)))
  `KSC_ASSERT(WriteBackEmptyAtScrubRead, (|scrub_rd_q) |-> !wb_valid_q)

  // Check that every started injection writes its word once and a verified one is decoded once.
  // The sweep of 128 cycles keeps the history behind init_done clear of the reset.
  `KSC_ASSERT_IF(RawWritePerStart, init_done, (|bank_raw_o) == $past(inj_start, 3))
  `KSC_ASSERT_IF(VerifyDecodePerStart, init_done, (maint_dec_q.valid && maint_verify) == $past
                 (inj_start && inj_src.verify, 6))
  `KSC_ASSERT_IF(VerifyDecodeOfItsRow, maint_dec_q.valid && maint_verify, (maint_dec_q.bank == $past
                 (inj_src.bank, 6)) && (rsp_row_i[maint_dec_q.bank] == $past(inj_src.row, 6)))
  `KSC_ASSERT(
      VerifyDoubleReported,
      maint_dec_q.valid && maint_verify && (|rsp_double_i[maint_dec_q.bank]) |=> verify_fault_q.valid && (verify_fault_q.fault == FAULT_ECC_DOUBLE))
  `KSC_COVER(InjectBusy, inject_busy_o)
  `KSC_COVER(InjectQueueFull, 32'(inj_fifo_count) == InjectDepth)
  `KSC_COVER(ScrubWriteBack, wb_issue)
  `KSC_COVER(ScrubWriteBackHeld, wb_valid_q && !wb_issue)
  `KSC_COVER(ScrubWriteBackOverwritten, wb_valid_q && !wb_issue && wb_overwritten)
  `KSC_COVER(
      ScrubWriteBackDropped,
      maint_dec_q.valid && (maint_dec_q.kind == MAINT_SCRUB) && (|rsp_single_i[maint_dec_q.bank]) && !wb_load)

endmodule
