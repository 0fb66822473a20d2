// Collector allocation and register translation

`include "ksc_assert.svh"

module ksc_cu_issue
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter  int unsigned Units = NumCu,
    parameter  int unsigned Parts = NumParts,
    localparam int unsigned AllUnits = Units + ReclaimUnits,
    localparam int unsigned UnitW = $clog2(AllUnits)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  issue_t                                    issue_i,
    input  block_table_t [   NumSlots-1:0]            block_table_i,
    input  slot_info_t   [   NumSlots-1:0]            slot_info_i,
    input  part_cfg_t    [      Parts-1:0]            part_cfg_i,
    input  mask_t        [   NumPreds-1:0]            pred_rd_data_i,
    input  logic                                      pred_rd_err_i,
    input  logic         [      Parts-1:0]            flush_i,
    input  logic         [   AllUnits-1:0]            busy_i,
    // New instruction
    output logic                                      alloc_o,
    output logic         [      UnitW-1:0]            alloc_unit_o,
    output unit_info_t                                alloc_info_o,
    output logic         [NumOperands-1:0][BankW-1:0] alloc_bank_o,
    output logic         [NumOperands-1:0][ RowW-1:0] alloc_row_o,
    output operands_t                                 alloc_need_o,
    output trap_cause_e                               alloc_trap_o,
    output logic                                      alloc_killed_o,
    output warp_data_t                                alloc_fill_b_o,
    // Checks and masks of the last issue
    output logic         [   AllUnits-1:0]            fresh_o,
    output logic         [   AllUnits-1:0]            fresh_bad_o,
    output logic         [   AllUnits-1:0]            fresh_fault_o,
    output mask_t        [   AllUnits-1:0]            exec_o,
    output mask_t        [   AllUnits-1:0]            pa_o,
    output mask_t        [   AllUnits-1:0]            pb_o,
    output fault_evt_t                                region_fault_o
);

  localparam int unsigned RegionW = RowW + 1;
  localparam int unsigned HalfBlockBit = 2;

  // Predicate fields of the last issue, applied when its predicates return
  typedef struct packed {
    logic                guard_en;
    logic                guard_neg;
    logic [PredIdxW-1:0] guard_pred;
    logic [PredIdxW-1:0] pa;
    logic [PredIdxW-1:0] pb;
    mask_t               active;
  } pred_use_t;

  // Take the lowest free unit of the issue's class
  // Reclaim units follow the ordinary ones, and each class allocates only its own, so a reclaimed
  // instruction never holds a unit that an in-budget issue could want.
  logic alloc_found;
  logic [UnitW-1:0] alloc_unit;

  always_comb begin
    alloc_found = 1'b0;
    alloc_unit  = '0;
    for (int u = AllUnits - 1; u >= 0; u--) begin
      if (!busy_i[u] && ((u >= int'(Units)) == issue_i.reclaimed)) begin
        alloc_found = 1'b1;
        alloc_unit  = UnitW'(u);
      end
    end
  end

  assign alloc_o = issue_i.valid;
  assign alloc_unit_o = alloc_unit;

  // Translate registers through the block table
  dec_t inst;
  block_table_t table_row;
  slot_info_t info;
  logic [NumOperands-1:0][RegIdxW-1:0] src_reg;
  operands_t src_read;
  logic [NumOperands-1:0][BankW-1:0] src_bank;
  logic [NumOperands-1:0][RowW-1:0] src_row;
  logic [BankW-1:0] dst_bank;
  logic [RowW-1:0] dst_row;

  function automatic logic [BankW-1:0] bank_of(input logic [BankW-1:0] r,
                                               input logic [BankW-1:0] s);
    return r + s;
  endfunction

  function automatic logic [RowW-1:0] row_of(input logic [RegIdxW-1:0] r, input block_table_t bt);
    return {bt[r[RegIdxW-1:BlockIdxW]], r[HalfBlockBit]};
  endfunction

  assign inst = issue_i.inst;
  assign table_row = block_table_i[issue_i.slot];
  assign info = slot_info_i[issue_i.slot];
  assign src_reg = {inst.rc, inst.rb, inst.ra};
  assign src_read = {inst.reads_c, inst.reads_b, inst.reads_a};

  for (genvar k = 0; k < NumOperands; k++) begin : g_translate
    assign src_bank[k] = bank_of(src_reg[k][BankW-1:0], issue_i.slot[BankW-1:0]);
    assign src_row[k]  = row_of(src_reg[k], table_row);
  end

  assign dst_bank = bank_of(inst.rd[BankW-1:0], issue_i.slot[BankW-1:0]);
  assign dst_row  = row_of(inst.rd, table_row);

  // Check every physical row against the partition's region
  logic [RegionW-1:0] region_lo, region_hi;
  operands_t src_outside;
  logic dst_outside;
  logic region_bad;

  function automatic logic outside(input logic [RowW-1:0] row, input logic [RegionW-1:0] lo,
                                   input logic [RegionW-1:0] hi);
    return (RegionW'(row) < lo) || (RegionW'(row) >= hi);
  endfunction

  assign region_lo = {part_cfg_i[issue_i.part].reg_base, 1'b0};
  assign region_hi = {part_cfg_i[issue_i.part].reg_limit, 1'b0};

  for (genvar k = 0; k < NumOperands; k++) begin : g_region
    assign src_outside[k] = src_read[k] && outside(src_row[k], region_lo, region_hi);
  end

  assign dst_outside = (inst.wr_kind == WR_REG) && outside(dst_row, region_lo, region_hi);
  assign region_bad  = (inst.trap == TRAP_NONE) && ((src_outside != '0) || dst_outside);

  // Choose the trap known at issue
  assign alloc_trap_o   = inst.trap;
  assign alloc_killed_o = flush_i[issue_i.part];
  assign alloc_need_o   = (inst.trap == TRAP_NONE && !alloc_killed_o) ? src_read : '0;
  assign alloc_bank_o   = src_bank;
  assign alloc_row_o    = src_row;

  // Gather the facts a unit keeps
  always_comb begin
    alloc_info_o = '{
        meta: '{
            slot: issue_i.slot,
            part: issue_i.part,
            seq: issue_i.seq,
            pc: inst.pc,
            reclaimed: issue_i.reclaimed,
            win: issue_i.win,
            wr_kind: inst.wr_kind,
            rd: inst.rd,
            dst_bank: dst_bank,
            dst_row: dst_row,
            trap: TRAP_NONE
        },
        pipe: inst.pipe,
        opcode: inst.opcode,
        func: inst.func,
        rm: inst.rm,
        neg_a: inst.neg_a,
        neg_c: inst.neg_c,
        imm: inst.imm,
        active: issue_i.active
    };
  end

  // Fill operand B with the immediate or the special register
  logic [DataW-1:0] special;

  always_comb begin
    unique case (inst.func)
      SR_WARP_SLOT: special = DataW'(issue_i.slot);
      SR_CTA:       special = DataW'(info.cta);
      SR_ARG:       special = info.arg;
      SR_PARTITION: special = DataW'(info.part);
      SR_LAUNCH_ID: special = DataW'(info.launch_id);
      default:      special = '0;
    endcase
  end

  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      if (inst.opcode == OP_S2R) begin
        alloc_fill_b_o[l] = (inst.func == SR_LANE) ? DataW'(l) : special;
      end else begin
        alloc_fill_b_o[l] = inst.imm;
      end
    end
  end

  // Keep the last issue's unit, region check and predicate fields for the next cycle
  logic alloc_q;
  logic [UnitW-1:0] alloc_unit_q;
  logic region_bad_q;
  pred_use_t pred_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_unit_q <= '0;
      region_bad_q <= 1'b0;
    end else begin
      alloc_q <= alloc_o;
      alloc_unit_q <= alloc_unit;
      region_bad_q <= alloc_o && region_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_o) begin
      pred_use_q <= '{
          guard_en: inst.guard_en,
          guard_neg: inst.guard_neg,
          guard_pred: inst.guard_pred,
          pa: inst.pa,
          pb: inst.pb,
          active: issue_i.active
      };
    end
  end

  // Apply the region check and the predicate parity check in the cycle after issue. A unit
  // outside its region requests no read in that cycle, and one with a parity error reads its
  // operands and then leaves with a fault.
  always_comb begin
    for (int u = 0; u < AllUnits; u++) begin
      fresh_o[u] = alloc_q && (alloc_unit_q == UnitW'(u));
      fresh_bad_o[u] = fresh_o[u] && region_bad_q;
      fresh_fault_o[u] = fresh_o[u] && (region_bad_q || pred_rd_err_i);
    end
  end

  // Form the execution mask from the guard predicate, which returns in the cycle after issue
  mask_t guard;
  mask_t exec;

  assign guard = pred_use_q.guard_en ?
      (pred_rd_data_i[pred_use_q.guard_pred] ^ {WarpSize{pred_use_q.guard_neg}}) : '1;
  assign exec = pred_use_q.active & guard;

  always_ff @(posedge clk_i) begin
    if (alloc_q) begin
      exec_o[alloc_unit_q] <= exec;
      pa_o[alloc_unit_q]   <= pred_rd_data_i[pred_use_q.pa];
      pb_o[alloc_unit_q]   <= pred_rd_data_i[pred_use_q.pb];
    end
  end

  // Report a region violation in the cycle after issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_fault_o <= '0;
    end else begin
      region_fault_o <= '{
          valid: alloc_o && region_bad,
          part: issue_i.part,
          unowned: 1'b0,
          fault: FAULT_REGION
      };
    end
  end

  // Fields of the inputs that the collector does not use
  logic unused_inputs;

  always_comb begin
    unused_inputs = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      unused_inputs ^= ^slot_info_i[s].reg_count;
    end
    for (int p = 0; p < Parts; p++) begin
      unused_inputs ^= ^{part_cfg_i[p].state, part_cfg_i[p].level, part_cfg_i[p].budget,
                         part_cfg_i[p].slack_en, part_cfg_i[p].cu_min, part_cfg_i[p].tag_quota,
                         part_cfg_i[p].starve_limit, part_cfg_i[p].progress_limit};
    end
    unused_inputs ^= ^{inst.reads_pa, inst.reads_pb, inst.b_imm, info.reg_count};
  end

  `KSC_ASSERT_IF(IssueFindsFreeUnit_A, issue_i.valid, alloc_found)
  `KSC_ASSERT_IF(IssueTakesOwnClass_A, issue_i.valid && alloc_found,
                 (int'(alloc_unit) >= int'(Units)) == issue_i.reclaimed)
  `KSC_ASSERT_KNOWN(IssueValidKnown_A, issue_i.valid)

endmodule
