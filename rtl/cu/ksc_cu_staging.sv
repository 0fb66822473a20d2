// Collector staging queue and half-warp dispatch

`include "ksc_assert.svh"

module ksc_cu_staging
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    parameter int unsigned Stages = IntStages,
    parameter int unsigned Parts  = NumParts
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  rank_t                  rank_i,
    input  logic       [Parts-1:0] part_flush_i,
    // Hand-off from a collector unit
    input  logic                   push_valid_i,
    input  logic                   push_reclaimed_i,
    input  logic                   push_drop_i,
    output logic                   push_ready_o,
    output logic                   push_reclaim_ready_o,
    output logic                   push_drop_ready_o,
    input  meta_t                  push_meta_i,
    input  opcode_e                push_opcode_i,
    input  logic       [FuncW-1:0] push_func_i,
    input  logic       [  RmW-1:0] push_rm_i,
    input  logic                   push_neg_a_i,
    input  logic                   push_neg_c_i,
    input  mask_t                  push_exec_i,
    input  mask_t                  push_pa_i,
    input  mask_t                  push_pb_i,
    input  warp_data_t             push_a_i,
    input  warp_data_t             push_b_i,
    input  warp_data_t             push_c_i,
    // Pipe side
    output pipe_req_t              req_o,
    output pipe_drop_t             drop_o,
    input  pool_credit_t           pool_credit_i,
    output logic       [Parts-1:0] part_busy_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned Places = Depth + 1;
  localparam int unsigned ReclaimPlace = Depth;
  localparam int unsigned PlaceW = $clog2(Places);
  localparam logic [PlaceW-1:0] ReclaimIndex = PlaceW'(ReclaimPlace);
  localparam int unsigned CreditW = $clog2(PoolEntries + 1);
  localparam int unsigned ReclaimCreditW = $clog2(ReclaimPoolEntries + 1);
  localparam int unsigned DropCreditW = $clog2(DropPoolEntries + 1);

  typedef struct packed {
    meta_t            meta;
    opcode_e          opcode;
    logic [FuncW-1:0] func;
    logic [RmW-1:0]   rm;
    logic             neg_a;
    logic             neg_c;
    mask_t            exec;
    mask_t            pa;
    mask_t            pb;
    warp_data_t       a;
    warp_data_t       b;
    warp_data_t       c;
  } entry_t;

  typedef struct packed {
    logic  valid;
    part_t part;
  } flight_t;

  logic [Places-1:0] valid_q, valid_d;
  entry_t [Places-1:0] entry_q;
  logic older_q, older_d;
  logic second_q, second_d;
  logic [PlaceW-1:0] index_q, index_d;
  trap_cause_e trap_q, trap_d;
  logic [CreditW-1:0] credit_q, credit_d;
  logic [ReclaimCreditW-1:0] reclaim_credit_q, reclaim_credit_d;
  logic [DropCreditW-1:0] drop_credit_q, drop_credit_d;
  pipe_drop_t drop_q, drop_d;
  flight_t [Stages-1:0] flight_q;

  // Drop a reclaim-place entry of a flushed partition past the pipe
  // The entry leaves for the pool's drop entry instead of taking a dispatch turn, so a kill
  // never waits for an idle pipe. An entry whose half 1 goes out now has left already.
  part_t reclaim_part;
  logic reclaim_flushed;
  logic place_drop;

  assign reclaim_part = entry_q[ReclaimPlace].meta.part;
  assign reclaim_flushed = part_flush_i[reclaim_part];
  assign place_drop = valid_q[ReclaimPlace] && reclaim_flushed &&
                      !(second_q && (index_q == ReclaimIndex)) && (drop_credit_q != '0);

  // Find the place that takes a push
  // Reclaimed instructions go only to the reclaim place and in-budget ones only to the two
  // ordinary places. A place that sends its half 1 in this cycle takes a push of its own class.
  // A killed reclaimed instruction goes to the drop register, which the reclaim place leaves
  // alone in that cycle.
  logic ordinary_valid;
  logic push, push_reclaim, push_drop;
  logic [PlaceW-1:0] push_index;

  assign ordinary_valid = (valid_q[Depth-1:0] != '0);
  assign push_ready_o = !valid_q[0] || !valid_q[1] || (second_q && (index_q != ReclaimIndex));
  assign push_reclaim_ready_o = !valid_q[ReclaimPlace] || (second_q && (index_q == ReclaimIndex));
  assign push_drop_ready_o = (drop_credit_q != '0) && !place_drop;
  assign push = push_valid_i && !push_reclaimed_i && push_ready_o;
  assign push_reclaim = push_valid_i && push_reclaimed_i && !push_drop_i && push_reclaim_ready_o;
  assign push_drop = push_valid_i && push_reclaimed_i && push_drop_i && push_drop_ready_o;
  assign push_index = !valid_q[0] ? PlaceW'(0) : !valid_q[1] ? PlaceW'(1) : index_q;

  // Pick the better-ranked ordinary entry, then the older one
  // The ordinary places are a pool of two so that a worse-ranked entry never holds a better-ranked
  // one back.
  logic [Depth-1:0][PartW:0] key;
  logic [PartW:0] reclaim_key;
  logic [Depth-1:0] ranked_below;
  logic pick;
  logic [PlaceW-1:0] head;
  logic start, start_ordinary, start_reclaim, reclaim_due;
  logic reclaim_in_budget, start_again;

  for (genvar e = 0; e < Depth; e++) begin : g_key
    assign key[e] = rank_key(rank_i, entry_q[e].meta.part, 1'b0);
    assign ranked_below[e] = !valid_q[e] || (key[e] < reclaim_key);
  end

  assign reclaim_key = rank_key(rank_i, reclaim_part, 1'b0);

  always_comb begin
    if (valid_q[0] && valid_q[1]) begin
      if (key[0] != key[1]) begin
        pick = (key[1] > key[0]);
      end else begin
        pick = older_q;
      end
    end else begin
      pick = valid_q[1];
    end
  end

  // Start an ordinary entry whenever the pipe and an ordinary credit are free. Start the reclaim
  // entry only when no ordinary entry is held or pushed in this cycle, so that its half 1 never
  // falls in a cycle an in-budget entry could have started in. The push term comes late in the
  // cycle, after the route choice, and only reaches the sequencing flops.
  //
  // A reclaim entry whose partition is in budget again competes as that partition's in-budget
  // work. It passes only ordinary entries of worse-ranked partitions, whatever the ordinary
  // credit, and needs no push term. A flushed one is never sent.
  assign reclaim_in_budget = rank_i.in_budget[reclaim_part];
  assign start_again = !second_q && valid_q[ReclaimPlace] && !reclaim_flushed &&
                       reclaim_in_budget && (reclaim_credit_q != '0) && (ranked_below == '1);
  assign reclaim_due = !second_q && !ordinary_valid && valid_q[ReclaimPlace] && !reclaim_flushed &&
                       !reclaim_in_budget && (reclaim_credit_q != '0);
  assign head = (ordinary_valid && !start_again) ? PlaceW'(pick) : ReclaimIndex;
  assign start_ordinary = !second_q && ordinary_valid && (credit_q != '0) && !start_again;
  assign start_reclaim = (reclaim_due && !push) || start_again;
  assign start = start_ordinary || start_reclaim;

  // Sequence the two halves
  entry_t sent;
  logic [PlaceW-1:0] sent_index;
  trap_cause_e sent_trap;

  always_comb begin
    sent_index = second_q ? index_q : head;
    sent = (sent_index == ReclaimIndex) ? entry_q[ReclaimPlace] : entry_q[sent_index[0]];
    if (second_q) begin
      sent_trap = trap_q;
    end else if (part_flush_i[sent.meta.part] && (sent.meta.trap != TRAP_FAULT)) begin
      sent_trap = TRAP_KILLED;
    end else begin
      sent_trap = sent.meta.trap;
    end
  end

  always_comb begin
    second_d = start;
    index_d  = sent_index;
    trap_d   = start ? sent_trap : trap_q;
  end

  // Track entries and the order of the ordinary ones
  always_comb begin
    valid_d = valid_q;
    if (second_q) begin
      valid_d[index_q] = 1'b0;
    end
    if (place_drop) begin
      valid_d[ReclaimPlace] = 1'b0;
    end
    if (push) begin
      valid_d[push_index] = 1'b1;
    end
    if (push_reclaim) begin
      valid_d[ReclaimPlace] = 1'b1;
    end
    older_d = older_q;
    if (valid_d[0] && !valid_d[1]) begin
      older_d = 1'b0;
    end else if (valid_d[1] && !valid_d[0]) begin
      older_d = 1'b1;
    end else if (push) begin
      older_d = !push_index[0];
    end
  end

  // Count free result-pool entries of each kind
  always_comb begin
    credit_d = credit_q;
    if (start_ordinary && !pool_credit_i.ordinary) begin
      credit_d = credit_q - 1'b1;
    end else if (!start_ordinary && pool_credit_i.ordinary) begin
      credit_d = credit_q + 1'b1;
    end
    reclaim_credit_d = reclaim_credit_q;
    if (start_reclaim && !pool_credit_i.reclaim) begin
      reclaim_credit_d = reclaim_credit_q - 1'b1;
    end else if (!start_reclaim && pool_credit_i.reclaim) begin
      reclaim_credit_d = reclaim_credit_q + 1'b1;
    end
    drop_credit_d = drop_credit_q;
    if (drop_d.valid && !pool_credit_i.drop) begin
      drop_credit_d = drop_credit_q - 1'b1;
    end else if (!drop_d.valid && pool_credit_i.drop) begin
      drop_credit_d = drop_credit_q + 1'b1;
    end
  end

  // Form the drop, killed unless it holds a fault
  always_comb begin
    drop_d = '0;
    drop_d.valid = place_drop || push_drop;
    if (place_drop) begin
      drop_d.meta = entry_q[ReclaimPlace].meta;
    end else if (push_drop) begin
      drop_d.meta = push_meta_i;
    end
    if (drop_d.valid && (drop_d.meta.trap != TRAP_FAULT)) begin
      drop_d.meta.trap = TRAP_KILLED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      older_q  <= 1'b0;
      second_q <= 1'b0;
      index_q  <= '0;
      trap_q   <= TRAP_NONE;
      credit_q <= CreditW'(PoolEntries);
      reclaim_credit_q <= ReclaimCreditW'(ReclaimPoolEntries);
      drop_credit_q <= DropCreditW'(DropPoolEntries);
      drop_q   <= '0;
      flight_q <= '0;
    end else begin
      valid_q  <= valid_d;
      older_q  <= older_d;
      second_q <= second_d;
      index_q  <= index_d;
      trap_q   <= trap_d;
      credit_q <= credit_d;
      reclaim_credit_q <= reclaim_credit_d;
      drop_credit_q <= drop_credit_d;
      drop_q   <= drop_d;
      flight_q <= {flight_q[Stages-2:0], flight_t'{valid: req_o.valid, part: req_o.meta.part}};
    end
  end

  // Store entries and mark those of a flushed partition killed, keeping a fault
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Places; e++) begin
      if ((e == ReclaimPlace) ? push_reclaim : (push && (push_index == PlaceW'(e)))) begin
        entry_q[e] <= '{
            meta: push_meta_i,
            opcode: push_opcode_i,
            func: push_func_i,
            rm: push_rm_i,
            neg_a: push_neg_a_i,
            neg_c: push_neg_c_i,
            exec: push_exec_i,
            pa: push_pa_i,
            pb: push_pb_i,
            a: push_a_i,
            b: push_b_i,
            c: push_c_i
        };
      end else if (valid_q[e] && part_flush_i[entry_q[e].meta.part] &&
                   (entry_q[e].meta.trap != TRAP_FAULT)) begin
        entry_q[e].meta.trap <= TRAP_KILLED;
      end
    end
  end

  // Form one half-warp
  // A trapped instruction leaves with an empty mask so no lane computes for it.
  logic half;
  pipe_req_t req_d;

  assign half = second_q;

  always_comb begin
    req_d = '0;
    req_d.valid = start || second_q;
    req_d.half = half;
    req_d.meta = sent.meta;
    req_d.meta.trap = sent_trap;
    req_d.opcode = sent.opcode;
    req_d.func = sent.func;
    req_d.rm = sent.rm;
    req_d.neg_a = sent.neg_a;
    req_d.neg_c = sent.neg_c;
    for (int l = 0; l < HalfLanes; l++) begin
      req_d.mask[l] = (sent_trap == TRAP_NONE) && sent.exec[{half, 4'(l)}];
      req_d.pa[l] = sent.pa[{half, 4'(l)}];
      req_d.pb[l] = sent.pb[{half, 4'(l)}];
      req_d.a[l] = sent.a[{half, 4'(l)}];
      req_d.b[l] = sent.b[{half, 4'(l)}];
      req_d.c[l] = sent.c[{half, 4'(l)}];
    end
  end

  // Drive the pipe from a register, so the choice between entries and the pipe's first stage do
  // not share a cycle. Only the valid bit and the partition are reset. The payload loads whenever
  // a place is held, which keeps the late push term off its enable.
  logic req_load;
  logic req_valid_q;
  part_t req_part_q;
  pipe_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_part_q  <= '0;
    end else begin
      req_valid_q <= req_d.valid;
      req_part_q  <= req_d.meta.part;
    end
  end

  assign req_load = (valid_q != '0);

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= req_d;
    end
  end

  always_comb begin
    req_o = req_q;
    req_o.valid = req_valid_q;
    req_o.meta.part = req_part_q;
  end

  assign drop_o = drop_q;

  // Report partitions that still hold an entry, a drop, a half in the output register or a half
  // in the pipe
  always_comb begin
    part_busy_o = '0;
    if (req_valid_q) begin
      part_busy_o[req_part_q] = 1'b1;
    end
    if (drop_q.valid) begin
      part_busy_o[drop_q.meta.part] = 1'b1;
    end
    for (int e = 0; e < Places; e++) begin
      if (valid_q[e]) begin
        part_busy_o[entry_q[e].meta.part] = 1'b1;
      end
    end
    for (int s = 0; s < int'(Stages); s++) begin
      if (flight_q[s].valid) begin
        part_busy_o[flight_q[s].part] = 1'b1;
      end
    end
  end

  `KSC_ASSERT(CreditInRange_A, credit_q <= CreditW'(PoolEntries))
  `KSC_ASSERT(ReclaimCreditInRange_A, int'(reclaim_credit_q) <= int'(ReclaimPoolEntries))
  `KSC_ASSERT(CreditNoOverflow_A,
              pool_credit_i.ordinary && !start_ordinary |-> credit_q < CreditW'(PoolEntries))
  `KSC_ASSERT(ReclaimCreditNoOverflow_A, pool_credit_i.reclaim && !start_reclaim |->
              reclaim_credit_q < ReclaimCreditW'(ReclaimPoolEntries))
  `KSC_ASSERT(SecondHalfValid_A, second_q |-> valid_q[index_q])
  `KSC_ASSERT(HalvesBackToBack_A, start |=> second_q && req_d.valid && req_d.half)
  `KSC_ASSERT(DropCreditInRange_A, int'(drop_credit_q) <= int'(DropPoolEntries))
  `KSC_ASSERT(DropCreditNoOverflow_A, pool_credit_i.drop && !drop_d.valid |->
              int'(drop_credit_q) < int'(DropPoolEntries))
  `KSC_ASSERT_IF(PushToFreePlace_A, push_valid_i,
                 !push_reclaimed_i ? push_ready_o :
                 push_drop_i ? push_drop_ready_o : push_reclaim_ready_o)
  `KSC_ASSERT_IF(DropOnlyReclaimed_A, push_valid_i && push_drop_i, push_reclaimed_i)
  `KSC_ASSERT_IF(PushDropKilled_A, push_drop,
                 (push_meta_i.trap == TRAP_KILLED) || (push_meta_i.trap == TRAP_FAULT))
  `KSC_ASSERT_IF(PlaceDropFlushed_A, place_drop, valid_q[ReclaimPlace] && reclaim_flushed)
  `KSC_ASSERT(OneDropAtATime_A, !(place_drop && push_drop))
  `KSC_ASSERT_IF(DropKilled_A, drop_o.valid,
                 (drop_o.meta.trap == TRAP_KILLED) || (drop_o.meta.trap == TRAP_FAULT))
  `KSC_ASSERT_IF(PushKnown_A, push || push_reclaim,
                 !$isunknown({push_meta_i, push_opcode_i, push_exec_i}))
  `KSC_ASSERT_IF(PushClassMatches_A, push_valid_i, push_reclaimed_i == push_meta_i.reclaimed)
  `KSC_ASSERT(ReclaimStartsAlone_A,
              start_reclaim && !reclaim_in_budget |-> !ordinary_valid && !push && !second_q)
  for (genvar e = 0; e < Depth; e++) begin : g_again_check
    `KSC_ASSERT(ReclaimAgainBelowOwn_A, start_reclaim && reclaim_in_budget && valid_q[e] |->
                rank_key(rank_i, entry_q[e].meta.part, 1'b0) < reclaim_key)
  end
  `KSC_ASSERT(ReclaimNeverFlushed_A, start_reclaim |-> !reclaim_flushed)
  `KSC_ASSERT(OrdinaryNeverWaits_A,
              second_q && (index_q == ReclaimIndex) && !$past(start_again) |-> !ordinary_valid)
  `KSC_ASSERT_KNOWN(ReqValidKnown_A, req_o.valid)
  for (genvar e = 0; e < Places; e++) begin : g_place_check
    `KSC_ASSERT_IF(PlaceHoldsOwnClass_A, valid_q[e],
                   entry_q[e].meta.reclaimed == (e == ReclaimPlace))
  end
  `KSC_COVER(BothEntriesHeld_C, valid_q[Depth-1:0] == '1)
  `KSC_COVER(YoungerPasses_C, start && valid_q[Depth-1:0] == '1 && pick != older_q)
  `KSC_COVER(ReclaimSent_C, start_reclaim)
  `KSC_COVER(ReclaimHeldForPush_C, reclaim_due && push)
  `KSC_COVER(ReclaimAgainPasses_C, start_again && ordinary_valid)
  `KSC_COVER(PlaceDrop_C, place_drop)
  `KSC_COVER(UnitDrop_C, push_drop)

endmodule
