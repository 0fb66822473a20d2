// Operand collector

`include "ksc_assert.svh"

module ksc_collector
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  issue_t                      issue_i,
    input  block_table_t [NumSlots-1:0] block_table_i,
    input  slot_info_t   [NumSlots-1:0] slot_info_i,
    input  part_cfg_t    [NumParts-1:0] part_cfg_i,
    input  rank_t                       rank_i,
    input  mask_t        [NumPreds-1:0] pred_rd_data_i,
    input  logic                        pred_rd_err_i,
    output rf_rd_req_t   [NumBanks-1:0] rf_rd_req_o,
    input  rf_rd_rsp_t   [NumBanks-1:0] rf_rd_rsp_i,
    input  logic         [NumBanks-1:0] rf_rd_blocked_i,
    output logic         [   NumCu-1:0] cu_busy_o,
    output part_t        [   NumCu-1:0] cu_part_o,
    output pipe_req_t                   int_req_o,
    output pipe_req_t                   fma_req_o,
    input  logic                        int_pool_credit_i,
    input  logic                        fma_pool_credit_i,
    output mem_in_t                     mem_in_o,
    input  logic         [NumParts-1:0] mem_ctx_ready_i,
    output ctrl_in_t                    ctrl_in_o,
    input  logic         [NumParts-1:0] part_flush_i,
    output logic         [NumParts-1:0] part_busy_o,
    output fault_evt_t                  region_fault_o
);

  localparam int unsigned OpA = 0;
  localparam int unsigned OpB = 1;
  localparam int unsigned OpC = 2;
  localparam int unsigned GenW = 2;
  localparam int unsigned RegionW = RowW + 1;
  localparam int unsigned HalfBlockBit = 2;

  // Instruction facts held by a unit from issue to hand-off
  typedef struct packed {
    slot_t              slot;
    part_t              part;
    logic [SeqW-1:0]    seq;
    logic [PcW-1:0]     pc;
    logic               reclaimed;
    pipe_e              pipe;
    wr_kind_e           wr_kind;
    logic [RegIdxW-1:0] rd;
    logic [BankW-1:0]   dst_bank;
    logic [RowW-1:0]    dst_row;
    opcode_e            opcode;
    logic [FuncW-1:0]   func;
    logic [RmW-1:0]     rm;
    logic               neg_a;
    logic               neg_c;
    logic [ImmW-1:0]    imm;
    mask_t              active;
  } unit_info_t;

  // Predicate fields of the last issue, applied when its predicates return
  typedef struct packed {
    logic                guard_en;
    logic                guard_neg;
    logic [PredIdxW-1:0] guard_pred;
    logic [PredIdxW-1:0] pa;
    logic [PredIdxW-1:0] pb;
    mask_t               active;
  } pred_use_t;

  // Bank read in flight
  typedef struct packed {
    logic                   valid;
    logic [CuW-1:0]         unit;
    logic [GenW-1:0]        gen;
    logic [NumOperands-1:0] operands;
  } read_tag_t;

  logic [NumCu-1:0] busy_q, busy_d;
  logic [NumCu-1:0] killed_q, killed_d;
  logic [NumCu-1:0][GenW-1:0] gen_q, gen_d;
  trap_cause_e [NumCu-1:0] trap_q, trap_d;
  unit_info_t [NumCu-1:0] info_q;
  mask_t [NumCu-1:0] exec_q;
  mask_t [NumCu-1:0] pa_q;
  mask_t [NumCu-1:0] pb_q;
  logic [NumCu-1:0][NumOperands-1:0] need_q, need_d;
  logic [NumCu-1:0][NumOperands-1:0] wait_q, wait_d;
  logic [NumCu-1:0][NumOperands-1:0][BankW-1:0] bank_q;
  logic [NumCu-1:0][NumOperands-1:0][RowW-1:0] row_q;
  warp_data_t [NumCu-1:0][NumOperands-1:0] data_q;

  // Register the rank, the partition flush and the bank-blocked flags where they enter, so that no
  // path from another unit runs through the collector into a third. The blocked flags arrive a
  // cycle ahead and so cover the cycle in which they are used.
  rank_t rank_q;
  logic [NumParts-1:0] flush_q;
  logic [NumBanks-1:0] blocked_q;
  logic mem_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q     <= '0;
      flush_q    <= '0;
      blocked_q  <= '1;
      mem_sent_q <= 1'b0;
    end else begin
      rank_q     <= rank_i;
      flush_q    <= part_flush_i;
      blocked_q  <= rf_rd_blocked_i;
      mem_sent_q <= mem_in_o.valid;
    end
  end

  // ------------------------------------------------------------------
  // Allocation at issue
  // ------------------------------------------------------------------

  logic alloc;
  logic [CuW-1:0] alloc_unit;
  logic alloc_found;

  // Take the lowest free unit
  always_comb begin
    alloc_found = 1'b0;
    alloc_unit  = '0;
    for (int u = NumCu - 1; u >= 0; u--) begin
      if (!busy_q[u]) begin
        alloc_found = 1'b1;
        alloc_unit  = CuW'(u);
      end
    end
  end

  assign alloc = issue_i.valid;

  // Keep the owner of every unit known from reset
  part_t [NumCu-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (alloc) begin
      owner_q[alloc_unit] <= issue_i.part;
    end
  end

  // Give every unit its own registered copy of its partition's rank key, flush and memory context
  // flag, so the arbitration and the hand-off start from registers and not from a select by
  // partition
  part_t [NumCu-1:0] unit_part_d;
  logic [NumCu-1:0] unit_reclaimed_d;
  logic [NumCu-1:0][PartW:0] key_q;
  logic [NumCu-1:0] unit_flush_q;
  logic [NumCu-1:0] unit_flush_last_q;
  logic [NumCu-1:0] unit_ready_q;
  logic [NumCu-1:0] unit_open;

  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      if (alloc && (alloc_unit == CuW'(u))) begin
        unit_part_d[u] = issue_i.part;
        unit_reclaimed_d[u] = issue_i.reclaimed;
      end else begin
        unit_part_d[u] = owner_q[u];
        unit_reclaimed_d[u] = info_q[u].reclaimed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      unit_flush_q <= '0;
      unit_flush_last_q <= '0;
      unit_ready_q <= '0;
    end else begin
      for (int u = 0; u < NumCu; u++) begin
        key_q[u] <= rank_key(rank_i, unit_part_d[u], unit_reclaimed_d[u]);
        unit_flush_q[u] <= part_flush_i[unit_part_d[u]];
        unit_flush_last_q[u] <= flush_q[unit_part_d[u]];
        unit_ready_q[u] <= mem_ctx_ready_i[unit_part_d[u]];
      end
    end
  end

  // Trust a context's ready flag of the last cycle only when no memory instruction left in that
  // cycle and no flush of the partition was lifted, because only these two can take it down.
  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      unit_open[u] = unit_ready_q[u] && !mem_sent_q && (unit_flush_q[u] || !unit_flush_last_q[u]);
    end
  end

  // Translate registers through the block table
  dec_t inst;
  block_table_t table_row;
  slot_info_t info;
  logic [NumOperands-1:0][RegIdxW-1:0] src_reg;
  logic [NumOperands-1:0] src_read;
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
  logic [NumOperands-1:0] src_outside;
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

  // Keep the last issue's unit, region check and predicate fields for the next cycle
  logic alloc_q;
  logic [CuW-1:0] alloc_unit_q;
  logic region_bad_q;
  pred_use_t pred_use_q;
  logic [NumCu-1:0] fresh;
  logic [NumCu-1:0] fresh_bad;
  logic [NumCu-1:0] late_fault;
  trap_cause_e [NumCu-1:0] trap_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_unit_q <= '0;
      region_bad_q <= 1'b0;
    end else begin
      alloc_q <= alloc;
      alloc_unit_q <= alloc_unit;
      region_bad_q <= alloc && region_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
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
    for (int u = 0; u < NumCu; u++) begin
      fresh[u] = alloc_q && (alloc_unit_q == CuW'(u));
      fresh_bad[u] = fresh[u] && region_bad_q;
      late_fault[u] = fresh[u] && (region_bad_q || pred_rd_err_i) && (trap_q[u] == TRAP_NONE);
      trap_now[u] = late_fault[u] ? TRAP_FAULT : trap_q[u];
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
      exec_q[alloc_unit_q] <= exec;
      pa_q[alloc_unit_q]   <= pred_rd_data_i[pred_use_q.pa];
      pb_q[alloc_unit_q]   <= pred_rd_data_i[pred_use_q.pb];
    end
  end

  // Choose the trap known at issue
  trap_cause_e alloc_trap;
  logic alloc_killed;

  assign alloc_trap   = inst.trap;
  assign alloc_killed = flush_q[issue_i.part];

  // Fill operand B with the immediate or the special register
  logic [DataW-1:0] special;
  warp_data_t fill_b;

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
        fill_b[l] = (inst.func == SR_LANE) ? DataW'(l) : special;
      end else begin
        fill_b[l] = inst.imm;
      end
    end
  end

  // Store the instruction
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      info_q[alloc_unit] <= '{
          slot: issue_i.slot,
          part: issue_i.part,
          seq: issue_i.seq,
          pc: inst.pc,
          reclaimed: issue_i.reclaimed,
          pipe: inst.pipe,
          wr_kind: inst.wr_kind,
          rd: inst.rd,
          dst_bank: dst_bank,
          dst_row: dst_row,
          opcode: inst.opcode,
          func: inst.func,
          rm: inst.rm,
          neg_a: inst.neg_a,
          neg_c: inst.neg_c,
          imm: inst.imm,
          active: issue_i.active
      };
      bank_q[alloc_unit] <= src_bank;
      row_q[alloc_unit] <= src_row;
    end
  end

  // ------------------------------------------------------------------
  // Ordering between units
  // ------------------------------------------------------------------

  logic [NumCu-1:0][NumCu-1:0] older;
  logic [NumCu-1:0] reads_open;
  logic [NumCu-1:0] behind;
  logic [NumCu-1:0][NumCu-1:0] beats;
  logic [NumCu-1:0][PartW:0] key;

  ksc_age_matrix #(
      .N(NumCu)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc),
      .alloc_idx_i  (alloc_unit),
      .older_o      (older)
  );

  // Find units behind an older unit of the same warp that still reads
  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      reads_open[u] = busy_q[u] && ((need_q[u] != '0) || (wait_q[u] != '0));
    end
    for (int u = 0; u < NumCu; u++) begin
      behind[u] = 1'b0;
      for (int v = 0; v < NumCu; v++) begin
        if ((v != u) && reads_open[v] && older[v][u] && (info_q[v].slot == info_q[u].slot)) begin
          behind[u] = 1'b1;
        end
      end
    end
  end

  // Rank units by partition rank, then age
  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      key[u] = key_q[u];
    end
    for (int u = 0; u < NumCu; u++) begin
      for (int v = 0; v < NumCu; v++) begin
        beats[u][v] = (key[u] > key[v]) || ((key[u] == key[v]) && older[u][v]);
      end
    end
  end

  // Grant the best-ranked requester of a set
  function automatic logic [NumCu-1:0] choose(input logic [NumCu-1:0] req,
                                              input logic [NumCu-1:0][NumCu-1:0] wins);
    logic [NumCu-1:0] grant;
    for (int u = 0; u < NumCu; u++) begin
      grant[u] = req[u];
      for (int v = 0; v < NumCu; v++) begin
        if ((v != u) && req[v] && !wins[u][v]) begin
          grant[u] = 1'b0;
        end
      end
    end
    return grant;
  endfunction

  // ------------------------------------------------------------------
  // Bank reads
  // ------------------------------------------------------------------

  logic [NumBanks-1:0][NumCu-1:0] bank_req;
  logic [NumBanks-1:0][NumCu-1:0][RowW-1:0] bank_row;
  logic [NumBanks-1:0][NumCu-1:0][NumOperands-1:0] bank_operands;
  logic [NumBanks-1:0][NumCu-1:0] bank_grant;
  read_tag_t [NumBanks-1:0] granted;
  read_tag_t [NumBanks-1:0] read1_q, read2_q;

  // Pick the first pending operand of each unit in each bank
  // Operands naming the same row ride on one read.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int u = 0; u < NumCu; u++) begin
        bank_req[b][u] = 1'b0;
        bank_row[b][u] = '0;
        bank_operands[b][u] = '0;
        for (int k = NumOperands - 1; k >= 0; k--) begin
          if (need_q[u][k] && (bank_q[u][k] == BankW'(b))) begin
            bank_req[b][u] = busy_q[u] && !killed_q[u] && !unit_flush_q[u] &&
                             !behind[u] && !fresh_bad[u] && !blocked_q[b];
            bank_row[b][u] = row_q[u][k];
          end
        end
        for (int k = 0; k < NumOperands; k++) begin
          bank_operands[b][u][k] = need_q[u][k] && (bank_q[u][k] == BankW'(b)) &&
                                   (row_q[u][k] == bank_row[b][u]);
        end
      end
      bank_grant[b] = choose(bank_req[b], beats);
    end
  end

  // Drive the bank requests
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_rd_req_o[b] = '0;
      granted[b] = '0;
      for (int u = 0; u < NumCu; u++) begin
        if (bank_grant[b][u]) begin
          rf_rd_req_o[b].valid = 1'b1;
          rf_rd_req_o[b].row = bank_row[b][u];
          rf_rd_req_o[b].part = info_q[u].part;
          granted[b] = '{
              valid: 1'b1,
              unit: CuW'(u),
              gen: gen_q[u],
              operands: bank_operands[b][u]
          };
        end
      end
    end
  end

  // Follow each read to its return two cycles later
  // A unit is never freed with a read in flight, so the allocation check is a second guard against
  // a kill race. It is made a cycle before the return to keep it off the operand write.
  logic [NumBanks-1:0] read_hit, read_hit_d;
  logic [NumCu-1:0][NumOperands-1:0] fill_q, fill_d;
  logic [NumCu-1:0][NumOperands-1:0][BankW-1:0] fill_bank_q, fill_bank_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      read_hit_d[b] = read1_q[b].valid && busy_q[read1_q[b].unit] &&
                      (gen_q[read1_q[b].unit] == read1_q[b].gen);
    end
    for (int u = 0; u < NumCu; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        fill_d[u][k] = 1'b0;
        fill_bank_d[u][k] = '0;
        for (int b = 0; b < NumBanks; b++) begin
          if (read1_q[b].valid && (read1_q[b].unit == CuW'(u)) && read1_q[b].operands[k] &&
              busy_q[u] && (gen_q[u] == read1_q[b].gen)) begin
            fill_d[u][k] = 1'b1;
            fill_bank_d[u][k] = BankW'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q <= '0;
      read2_q <= '0;
      read_hit <= '0;
      fill_q <= '0;
      fill_bank_q <= '0;
    end else begin
      read1_q <= granted;
      read2_q <= read1_q;
      read_hit <= read_hit_d;
      fill_q <= fill_d;
      fill_bank_q <= fill_bank_d;
    end
  end

  // ------------------------------------------------------------------
  // Hand-off
  // ------------------------------------------------------------------

  logic [NumCu-1:0] ready;
  logic [NumCu-1:0] mem_behind;
  logic [NumCu-1:0] int_req, fma_req, mem_req, ctrl_req;
  logic [NumCu-1:0] int_pick, fma_pick, mem_pick, ctrl_pick;
  logic int_ready, fma_ready;
  logic [NumCu-1:0] released;

  // Keep memory instructions of a partition in issue order
  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      mem_behind[u] = 1'b0;
      for (int v = 0; v < NumCu; v++) begin
        if ((v != u) && busy_q[v] && older[v][u] && (info_q[v].pipe == PIPE_MEM) &&
            (info_q[v].part == info_q[u].part)) begin
          mem_behind[u] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      ready[u] = busy_q[u] && !fresh[u] && (need_q[u] == '0) && (wait_q[u] == '0) && !behind[u];
      int_req[u] = ready[u] && (info_q[u].pipe == PIPE_INT);
      fma_req[u] = ready[u] && (info_q[u].pipe == PIPE_FMA);
      mem_req[u] = ready[u] && (info_q[u].pipe == PIPE_MEM) && !mem_behind[u] && unit_open[u];
      ctrl_req[u] = ready[u] && (info_q[u].pipe == PIPE_CTRL);
    end
    int_pick  = choose(int_req, beats) & {NumCu{int_ready}};
    fma_pick  = choose(fma_req, beats) & {NumCu{fma_ready}};
    mem_pick  = choose(mem_req, beats);
    ctrl_pick = choose(ctrl_req, beats);
    released  = int_pick | fma_pick | mem_pick | ctrl_pick;
  end

  // Gather the handed-off unit of each route
  function automatic logic [CuW-1:0] index_of(input logic [NumCu-1:0] onehot);
    logic [CuW-1:0] index;
    index = '0;
    for (int u = 0; u < NumCu; u++) begin
      if (onehot[u]) begin
        index = CuW'(u);
      end
    end
    return index;
  endfunction

  // Build the facts that travel to retirement
  // A unit hands off no earlier than two cycles after issue, so its late checks are in trap_q by
  // then and the parity input stays off the hand-off ports.
  meta_t [NumCu-1:0] unit_meta;

  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      unit_meta[u].slot = info_q[u].slot;
      unit_meta[u].part = info_q[u].part;
      unit_meta[u].seq = info_q[u].seq;
      unit_meta[u].pc = info_q[u].pc;
      unit_meta[u].reclaimed = info_q[u].reclaimed;
      unit_meta[u].wr_kind = info_q[u].wr_kind;
      unit_meta[u].rd = info_q[u].rd;
      unit_meta[u].dst_bank = info_q[u].dst_bank;
      unit_meta[u].dst_row = info_q[u].dst_row;
      unit_meta[u].trap = (killed_q[u] || unit_flush_q[u]) ? TRAP_KILLED : trap_q[u];
    end
  end

  logic [CuW-1:0] int_unit, fma_unit, mem_unit, ctrl_unit;
  meta_t mem_meta, ctrl_meta;

  assign int_unit  = index_of(int_pick);
  assign fma_unit  = index_of(fma_pick);
  assign mem_unit  = index_of(mem_pick);
  assign ctrl_unit = index_of(ctrl_pick);
  assign mem_meta  = unit_meta[mem_unit];
  assign ctrl_meta = unit_meta[ctrl_unit];

  logic [NumParts-1:0] int_part_busy, fma_part_busy;

  ksc_cu_staging #(
      .Stages(IntStages)
  ) u_int_staging (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rank_i       (rank_q),
      .part_flush_i (flush_q),
      .push_valid_i (int_req != '0),
      .push_ready_o (int_ready),
      .push_meta_i  (unit_meta[int_unit]),
      .push_opcode_i(info_q[int_unit].opcode),
      .push_func_i  (info_q[int_unit].func),
      .push_rm_i    (info_q[int_unit].rm),
      .push_neg_a_i (info_q[int_unit].neg_a),
      .push_neg_c_i (info_q[int_unit].neg_c),
      .push_exec_i  (exec_q[int_unit]),
      .push_pa_i    (pa_q[int_unit]),
      .push_pb_i    (pb_q[int_unit]),
      .push_a_i     (data_q[int_unit][OpA]),
      .push_b_i     (data_q[int_unit][OpB]),
      .push_c_i     (data_q[int_unit][OpC]),
      .req_o        (int_req_o),
      .pool_credit_i(int_pool_credit_i),
      .part_busy_o  (int_part_busy)
  );

  ksc_cu_staging #(
      .Stages(FmaStages)
  ) u_fma_staging (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rank_i       (rank_q),
      .part_flush_i (flush_q),
      .push_valid_i (fma_req != '0),
      .push_ready_o (fma_ready),
      .push_meta_i  (unit_meta[fma_unit]),
      .push_opcode_i(info_q[fma_unit].opcode),
      .push_func_i  (info_q[fma_unit].func),
      .push_rm_i    (info_q[fma_unit].rm),
      .push_neg_a_i (info_q[fma_unit].neg_a),
      .push_neg_c_i (info_q[fma_unit].neg_c),
      .push_exec_i  (exec_q[fma_unit]),
      .push_pa_i    (pa_q[fma_unit]),
      .push_pb_i    (pb_q[fma_unit]),
      .push_a_i     (data_q[fma_unit][OpA]),
      .push_b_i     (data_q[fma_unit][OpB]),
      .push_c_i     (data_q[fma_unit][OpC]),
      .req_o        (fma_req_o),
      .pool_credit_i(fma_pool_credit_i),
      .part_busy_o  (fma_part_busy)
  );

  // Hand memory instructions to the partition's coalescing context
  // A trapped instruction leaves with an empty mask so nothing downstream acts on it.
  always_comb begin
    mem_in_o = '0;
    mem_in_o.valid = (mem_pick != '0);
    mem_in_o.meta = mem_meta;
    mem_in_o.opcode = info_q[mem_unit].opcode;
    mem_in_o.imm = info_q[mem_unit].imm;
    mem_in_o.mask = (mem_meta.trap == TRAP_NONE) ? exec_q[mem_unit] : '0;
    mem_in_o.addr = data_q[mem_unit][OpA];
    mem_in_o.data = data_q[mem_unit][OpB];
  end

  // Hand control and trapping instructions to the divergence unit through a register
  ctrl_in_t ctrl_q, ctrl_d;

  always_comb begin
    ctrl_d = '0;
    ctrl_d.valid = (ctrl_pick != '0);
    ctrl_d.meta = ctrl_meta;
    ctrl_d.opcode = info_q[ctrl_unit].opcode;
    ctrl_d.imm = info_q[ctrl_unit].imm;
    ctrl_d.exec = exec_q[ctrl_unit];
    ctrl_d.active = info_q[ctrl_unit].active;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // Kill an instruction whose partition is flushed while it waits in the register
  always_comb begin
    ctrl_in_o = ctrl_q;
    if (flush_q[ctrl_q.meta.part]) begin
      ctrl_in_o.meta.trap = TRAP_KILLED;
    end
    if (ctrl_in_o.meta.trap != TRAP_NONE) begin
      ctrl_in_o.exec = '0;
    end
  end

  // ------------------------------------------------------------------
  // Unit state
  // ------------------------------------------------------------------

  always_comb begin
    busy_d = busy_q;
    killed_d = killed_q;
    gen_d = gen_q;
    trap_d = trap_now;
    need_d = need_q;
    wait_d = wait_q;

    // Release handed-off units
    busy_d = busy_q & ~released;

    // Mark units of a flushed partition and drop their unrequested reads
    for (int u = 0; u < NumCu; u++) begin
      if (busy_q[u] && unit_flush_q[u]) begin
        killed_d[u] = 1'b1;
        need_d[u]   = '0;
      end
    end

    // Drop the reads of a unit that failed its region check
    for (int u = 0; u < NumCu; u++) begin
      if (fresh_bad[u]) begin
        need_d[u] = '0;
      end
    end

    // Move granted operands to waiting
    for (int b = 0; b < NumBanks; b++) begin
      if (granted[b].valid) begin
        need_d[granted[b].unit] &= ~granted[b].operands;
        wait_d[granted[b].unit] |= granted[b].operands;
      end
    end

    // Complete returned operands
    for (int b = 0; b < NumBanks; b++) begin
      if (read_hit[b]) begin
        wait_d[read2_q[b].unit] &= ~read2_q[b].operands;
        if (rf_rd_rsp_i[b].err_double && !killed_q[read2_q[b].unit]) begin
          trap_d[read2_q[b].unit] = TRAP_FAULT;
        end
      end
    end

    // Start a new instruction
    if (alloc) begin
      busy_d[alloc_unit] = 1'b1;
      killed_d[alloc_unit] = alloc_killed;
      gen_d[alloc_unit] = gen_q[alloc_unit] + 1'b1;
      trap_d[alloc_unit] = alloc_trap;
      need_d[alloc_unit] = (alloc_trap == TRAP_NONE && !alloc_killed) ? src_read : '0;
      wait_d[alloc_unit] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      killed_q <= '0;
      gen_q <= '0;
      trap_q <= {NumCu{TRAP_NONE}};
      need_q <= '0;
      wait_q <= '0;
    end else begin
      busy_q <= busy_d;
      killed_q <= killed_d;
      gen_q <= gen_d;
      trap_q <= trap_d;
      need_q <= need_d;
      wait_q <= wait_d;
    end
  end

  // Write operand slots from the immediate fill or a bank return
  // Returns for a killed unit are dropped.
  logic [NumCu-1:0][NumOperands-1:0] data_we;
  warp_data_t [NumCu-1:0][NumOperands-1:0] data_d;

  always_comb begin
    for (int u = 0; u < NumCu; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        data_we[u][k] = 1'b0;
        data_d[u][k]  = '0;
        if (alloc && (alloc_unit == CuW'(u))) begin
          data_we[u][k] = 1'b1;
          data_d[u][k]  = (k == OpB) ? fill_b : '0;
        end
        if (fill_q[u][k] && !killed_q[u]) begin
          data_we[u][k] = 1'b1;
          data_d[u][k]  = rf_rd_rsp_i[fill_bank_q[u][k]].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < NumCu; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        if (data_we[u][k]) begin
          data_q[u][k] <= data_d[u][k];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Status toward the scheduler and the safety manager
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_fault_o <= '0;
    end else begin
      region_fault_o <= '{
          valid: alloc && region_bad,
          part: issue_i.part,
          unowned: 1'b0,
          fault: FAULT_REGION
      };
    end
  end

  assign cu_busy_o = busy_q;

  assign cu_part_o = owner_q;

  always_comb begin
    part_busy_o = int_part_busy | fma_part_busy;
    if (ctrl_q.valid) begin
      part_busy_o[ctrl_q.meta.part] = 1'b1;
    end
    for (int u = 0; u < NumCu; u++) begin
      if (busy_q[u]) begin
        part_busy_o[info_q[u].part] = 1'b1;
      end
    end
  end

  // Fields of the inputs that the collector does not use
  logic unused_inputs;

  always_comb begin
    unused_inputs = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      unused_inputs ^= rf_rd_rsp_i[b].err_single;
    end
    for (int s = 0; s < NumSlots; s++) begin
      unused_inputs ^= ^slot_info_i[s].reg_count;
    end
    for (int p = 0; p < NumParts; p++) begin
      unused_inputs ^= ^{part_cfg_i[p].state, part_cfg_i[p].level, part_cfg_i[p].budget,
                         part_cfg_i[p].slack_en, part_cfg_i[p].cu_min, part_cfg_i[p].tag_quota,
                         part_cfg_i[p].starve_limit, part_cfg_i[p].progress_limit};
    end
    unused_inputs ^= ^{inst.reads_pa, inst.reads_pb, inst.b_imm, info.reg_count};
  end

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_IF(IssueFindsFreeUnit_A, issue_i.valid, alloc_found)
  `KSC_ASSERT_KNOWN(BusyKnown_A, busy_q)
  `KSC_ASSERT_KNOWN(IssueValidKnown_A, issue_i.valid)
  `KSC_ASSERT_KNOWN(OutValidKnown_A, {mem_in_o.valid, ctrl_in_o.valid, rf_rd_req_o[0].valid,
                                      rf_rd_req_o[1].valid, rf_rd_req_o[2].valid,
                                      rf_rd_req_o[3].valid})
  `KSC_ASSERT(SinglePipeHandoff_A, $onehot0(int_pick) && $onehot0(fma_pick) && $onehot0(mem_pick)
              && $onehot0(ctrl_pick))
  `KSC_ASSERT(ReleaseOnlyBusy_A, (released & ~busy_q) == '0)
  `KSC_ASSERT_IF(MemInReady_A, mem_in_o.valid, mem_ctx_ready_i[mem_in_o.meta.part])
  `KSC_ASSERT(FreshUnitHoldsOn_A, (released & fresh) == '0)

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KSC_ASSERT(OneGrantPerBank_A, $onehot0(bank_grant[b]))
    `KSC_ASSERT(NoReadOnBlockedBank_A, $past(rf_rd_blocked_i[b]) |-> !rf_rd_req_o[b].valid)
    `KSC_ASSERT(ReturnMatchesRead_A, rf_rd_rsp_i[b].valid == read2_q[b].valid)
    `KSC_ASSERT_IF(ReturnToHeldUnit_A, read2_q[b].valid, read_hit[b])
  end

  for (genvar u = 0; u < NumCu; u++) begin : g_unit_check
    `KSC_ASSERT(KilledRequestsNothing_A, killed_q[u] |-> need_q[u] == '0)
    `KSC_ASSERT(ReleaseWithoutReads_A, released[u] |-> wait_q[u] == '0)
    `KSC_ASSERT(PendingOnlyWhenBusy_A, !busy_q[u] |-> (need_q[u] == '0) && (wait_q[u] == '0))
    `KSC_ASSERT_IF(UnitFlushCopy_A, busy_q[u], unit_flush_q[u] == flush_q[info_q[u].part])
    `KSC_ASSERT_IF(UnitKeyCopy_A, busy_q[u], key_q[u] == rank_key(
                   rank_q, info_q[u].part, info_q[u].reclaimed))
  end

  `KSC_COVER(ReadReturnsToKilledUnit_C,
             (read_hit & {NumBanks{1'b1}}) != '0 && killed_q[read2_q[0].unit] && read2_q[0].valid)
  `KSC_COVER(AllUnitsBusy_C, busy_q == '1)
  `KSC_COVER(TwoOperandsOneRead_C, granted[0].valid && $countones(granted[0].operands) > 1)

endmodule
