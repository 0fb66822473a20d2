// Scoreboard

module ksc_scoreboard
  import ksc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // The issue window is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                    issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sb_clr_t    [NumSbClr-1:0] clr_i,
    input  warp_init_t                warp_init_i,
    input  dec_t       [NumSlots-1:0] head_next_i,
    input  dec_t       [NumSlots-1:0] head_after_pop_i,
    output logic       [NumSlots-1:0] hazard_free_o
);

  import ksc_isa_pkg::PredIdxW;
  import ksc_isa_pkg::RegIdxW;

  `include "ksc_assert.svh"

  typedef logic [MaxRegs-1:0] reg_bits_t;
  typedef logic [NumPreds-1:0] pred_bits_t;

  reg_bits_t  [NumSlots-1:0] reg_pend_q;
  reg_bits_t  [NumSlots-1:0] reg_pend_d;
  pred_bits_t [NumSlots-1:0] pred_pend_q;
  pred_bits_t [NumSlots-1:0] pred_pend_d;

  // Decode the issued destination
  logic                      issue_reg;
  logic                      issue_pred;
  reg_bits_t                 issue_reg_bit;
  pred_bits_t                issue_pred_bit;

  assign issue_reg      = issue_i.valid && (issue_i.inst.wr_kind == WR_REG);
  assign issue_pred     = issue_i.valid && (issue_i.inst.wr_kind == WR_PRED);
  assign issue_reg_bit  = reg_bits_t'(1) << issue_i.inst.rd;
  assign issue_pred_bit = pred_bits_t'(1) << issue_i.inst.rd[PredIdxW-1:0];

  // Any bit that a head reads or writes is set
  function automatic logic head_busy(reg_bits_t regs, pred_bits_t preds, dec_t inst);
    logic src_busy;
    logic pred_busy;
    logic dst_busy;
    logic unused_fields;

    unused_fields = ^{inst.opcode, inst.pipe, inst.func, inst.rm, inst.neg_a, inst.neg_c, inst.b_imm,
                      inst.imm, inst.guard_neg, inst.trap, inst.pc};

    src_busy = (inst.reads_a && regs[inst.ra])
            || (inst.reads_b && regs[inst.rb])
            || (inst.reads_c && regs[inst.rc]);

    pred_busy = (inst.guard_en && preds[inst.guard_pred])
             || (inst.reads_pa && preds[inst.pa])
             || (inst.reads_pb && preds[inst.pb]);

    dst_busy = ((inst.wr_kind == WR_REG) && regs[inst.rd])
            || ((inst.wr_kind == WR_PRED) && preds[inst.rd[PredIdxW-1:0]]);

    return src_busy || pred_busy || dst_busy;
  endfunction

  // The head reads or writes the issued destination
  function automatic logic head_names(logic is_reg, logic is_pred, logic [RegIdxW-1:0] dst,
                                       dec_t inst);
    logic [PredIdxW-1:0] pred;
    logic                unused_fields;

    unused_fields = ^{inst.opcode, inst.pipe, inst.func, inst.rm, inst.neg_a, inst.neg_c, inst.b_imm,
                      inst.imm, inst.guard_neg, inst.trap, inst.pc};
    pred = dst[PredIdxW-1:0];
    return (is_reg && ((inst.reads_a && (inst.ra == dst))
                    || (inst.reads_b && (inst.rb == dst))
                    || (inst.reads_c && (inst.rc == dst))
                    || ((inst.wr_kind == WR_REG) && (inst.rd == dst))))
        || (is_pred && ((inst.guard_en && (inst.guard_pred == pred))
                     || (inst.reads_pa && (inst.pa == pred))
                     || (inst.reads_pb && (inst.pb == pred))
                     || ((inst.wr_kind == WR_PRED) && (inst.rd[PredIdxW-1:0] == pred))));
  endfunction

  // Gather the releases and the issue of each warp, so no port waits for another
  reg_bits_t  [NumSlots-1:0] reg_clr;
  pred_bits_t [NumSlots-1:0] pred_clr;

  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      reg_clr[w]  = '0;
      pred_clr[w] = '0;
      for (int k = 0; k < NumSbClr; k++) begin
        if (clr_i[k].valid && (clr_i[k].slot == slot_t'(w))) begin
          if (clr_i[k].kind == WR_REG) begin
            reg_clr[w][clr_i[k].idx] = 1'b1;
          end
          if (clr_i[k].kind == WR_PRED) begin
            pred_clr[w][clr_i[k].idx[PredIdxW-1:0]] = 1'b1;
          end
        end
      end

      reg_pend_d[w]  = reg_pend_q[w] & ~reg_clr[w];
      pred_pend_d[w] = pred_pend_q[w] & ~pred_clr[w];
      if (issue_reg && (issue_i.slot == slot_t'(w))) begin
        reg_pend_d[w] = reg_pend_d[w] | issue_reg_bit;
      end
      if (issue_pred && (issue_i.slot == slot_t'(w))) begin
        pred_pend_d[w] = pred_pend_d[w] | issue_pred_bit;
      end
      if (warp_init_i.valid && (warp_init_i.slot == slot_t'(w))) begin
        reg_pend_d[w]  = '0;
        pred_pend_d[w] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_pend_q  <= '0;
      pred_pend_q <= '0;
    end else begin
      reg_pend_q  <= reg_pend_d;
      pred_pend_q <= pred_pend_d;
    end
  end

  // Check the head of the next cycle against the next pending bits. Both possible heads are checked
  // against the bits after this cycle's releases, and the issue picks one and adds its own destination
  // last, to keep the issue off the wide lookups.
  logic [NumSlots-1:0] hazard_free_d;
  logic [NumSlots-1:0] hazard_free_q;

  for (genvar w = 0; w < NumSlots; w++) begin : g_warp
    reg_bits_t  reg_left;
    pred_bits_t pred_left;
    logic       stay_busy;
    logic       pop_busy;
    logic       pop;
    logic       issue_busy;
    logic       init;

    assign reg_left  = reg_pend_q[w] & ~reg_clr[w];
    assign pred_left = pred_pend_q[w] & ~pred_clr[w];

    assign stay_busy = head_busy(reg_left, pred_left, head_next_i[w]);
    assign pop_busy  = head_busy(reg_left, pred_left, head_after_pop_i[w]);

    assign pop  = issue_i.valid && (issue_i.slot == slot_t'(w));
    assign init = warp_init_i.valid && (warp_init_i.slot == slot_t'(w));

    assign issue_busy = head_names(issue_reg, issue_pred, issue_i.inst.rd, head_after_pop_i[w]);

    assign hazard_free_d[w] = init || (pop ? !(pop_busy || issue_busy) : !stay_busy);

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_free_q <= '1;
    end else begin
      hazard_free_q <= hazard_free_d;
    end
  end

  assign hazard_free_o = hazard_free_q;

  // Ignore the issue fields that carry no destination
  logic unused_issue;

  assign unused_issue = ^{issue_i.part,
                          issue_i.seq,
                          issue_i.reclaimed,
                          issue_i.active,
                          warp_init_i.part,
                          warp_init_i.pc,
                          warp_init_i.mask};

  // A destination is never issued while it is pending
  `KSC_ASSERT_IF(NoSetOfPendingReg, issue_reg, !reg_pend_q[issue_i.slot][issue_i.inst.rd])
  `KSC_ASSERT_IF(NoSetOfPendingPred, issue_pred,
                 !pred_pend_q[issue_i.slot][issue_i.inst.rd[PredIdxW-1:0]])

  // A release always finds its bit pending, once
  for (genvar k = 0; k < NumSbClr; k++) begin : g_clr_check
    `KSC_ASSERT_IF(ClrOfPendingReg, clr_i[k].valid && (clr_i[k].kind == WR_REG),
                   reg_pend_q[clr_i[k].slot][clr_i[k].idx])
    `KSC_ASSERT_IF(ClrOfPendingPred, clr_i[k].valid && (clr_i[k].kind == WR_PRED),
                   pred_pend_q[clr_i[k].slot][clr_i[k].idx[PredIdxW-1:0]])
    for (genvar j = k + 1; j < NumSbClr; j++) begin : g_pair
      `KSC_ASSERT(NoDoubleClr,
                  !(clr_i[k].valid && clr_i[j].valid
                    && (clr_i[k].kind != WR_NONE)
                    && (clr_i[k].slot == clr_i[j].slot)
                    && (clr_i[k].kind == clr_i[j].kind)
                    && ((clr_i[k].kind == WR_REG) ? (clr_i[k].idx == clr_i[j].idx)
                        : (clr_i[k].idx[PredIdxW-1:0] == clr_i[j].idx[PredIdxW-1:0]))))
    end
  end

  // No issue meets a launch of the same slot
  `KSC_ASSERT_IF(NoIssueAtInit, warp_init_i.valid,
                 !(issue_i.valid && (issue_i.slot == warp_init_i.slot)))

endmodule
