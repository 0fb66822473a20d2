// Scoreboard

module ksc_scoreboard
  import ksc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  issue_t                    issue_i,
    input  sb_clr_t    [NumSbClr-1:0] clr_i,
    input  warp_init_t                warp_init_i,
    input  dec_t       [NumSlots-1:0] head_next_i,
    input  dec_t       [NumSlots-1:0] head_after_pop_i,
    output logic       [NumSlots-1:0] hazard_free_o
);

  import ksc_isa_pkg::PredIdxW;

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

  // Gather the releases and the issue of each warp, so no port waits for another
  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      reg_bits_t  reg_clr;
      pred_bits_t pred_clr;

      reg_clr  = '0;
      pred_clr = '0;
      for (int k = 0; k < NumSbClr; k++) begin
        if (clr_i[k].valid && (clr_i[k].slot == slot_t'(w))) begin
          if (clr_i[k].kind == WR_REG) begin
            reg_clr[clr_i[k].idx] = 1'b1;
          end
          if (clr_i[k].kind == WR_PRED) begin
            pred_clr[clr_i[k].idx[PredIdxW-1:0]] = 1'b1;
          end
        end
      end

      reg_pend_d[w]  = reg_pend_q[w] & ~reg_clr;
      pred_pend_d[w] = pred_pend_q[w] & ~pred_clr;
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

  // Check the head of the next cycle against the next pending bits
  logic [NumSlots-1:0] hazard_free_d;
  logic [NumSlots-1:0] hazard_free_q;

  for (genvar w = 0; w < NumSlots; w++) begin : g_warp
    dec_t head;
    logic src_busy;
    logic pred_busy;
    logic dst_busy;

    assign head = (issue_i.valid && (issue_i.slot == slot_t'(w))) ? head_after_pop_i[w] : head_next_i[w];

    assign src_busy = (head.reads_a && reg_pend_d[w][head.ra])
                   || (head.reads_b && reg_pend_d[w][head.rb])
                   || (head.reads_c && reg_pend_d[w][head.rc]);

    assign pred_busy = (head.guard_en && pred_pend_d[w][head.guard_pred])
                    || (head.reads_pa && pred_pend_d[w][head.pa])
                    || (head.reads_pb && pred_pend_d[w][head.pb]);

    assign dst_busy = ((head.wr_kind == WR_REG) && reg_pend_d[w][head.rd])
                   || ((head.wr_kind == WR_PRED) && pred_pend_d[w][head.rd[PredIdxW-1:0]]);

    assign hazard_free_d[w] = !(src_busy || pred_busy || dst_busy);

    // Ignore the fields that name no register
    logic unused_head;

    assign unused_head = ^{head.opcode,
                           head.pipe,
                           head.func,
                           head.rm,
                           head.neg_a,
                           head.neg_c,
                           head.b_imm,
                           head.imm,
                           head.guard_neg,
                           head.trap,
                           head.pc};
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
