// Completion merge

module ksc_done_merge
  import ksc_pkg::*;
#(
    parameter  int unsigned SubCores  = MaxSubCores,
    localparam int unsigned NumInputs = SubCores + 1,
    localparam int unsigned InputW    = $clog2(NumInputs)
) (
    input logic clk_i,
    input logic rst_ni,

    // Completions of the sub-cores
    input  logic  [SubCores-1:0] sc_done_valid_i,
    input  done_t [SubCores-1:0] sc_done_i,
    output logic  [SubCores-1:0] sc_done_ready_o,

    // Completions of the launch distributor
    input  logic  dist_done_valid_i,
    input  done_t dist_done_i,
    output logic  dist_done_ready_o,

    // Completion port of the core
    output logic  done_valid_o,
    output done_t done_o,
    input  logic  done_ready_i
);

  `include "ksc_assert.svh"

  localparam int unsigned DistInput = SubCores;

  // Inputs in order: the sub-cores, then the distributor
  logic  [NumInputs-1:0] valid;
  done_t [NumInputs-1:0] record;

  always_comb begin
    for (int i = 0; i < SubCores; i++) begin
      valid[i] = sc_done_valid_i[i];
      record[i] = sc_done_i[i];
      record[i].subcore = subcore_t'(i);
    end
    valid[DistInput] = dist_done_valid_i;
    record[DistInput] = dist_done_i;
    record[DistInput].subcore = '0;
  end

  // Offer the granted input
  logic [NumInputs-1:0] grant_q, grant_d;

  assign done_valid_o = |(valid & grant_q);

  always_comb begin
    done_o = '0;
    for (int i = 0; i < NumInputs; i++) begin
      if (grant_q[i]) begin
        done_o = record[i];
      end
    end
  end

  // Pass the port's ready to the granted input. It reaches that input even while it offers nothing,
  // which is harmless because each source takes a completion on valid and ready together.
  always_comb begin
    for (int i = 0; i < SubCores; i++) begin
      sc_done_ready_o[i] = done_ready_i && grant_q[i];
    end
    dist_done_ready_o = done_ready_i && grant_q[DistInput];
  end

  // Pick the next waiting input after the granted one
  logic [NumInputs-1:0] waiting;
  logic [NumInputs-1:0] next;
  // The grant is kept one-hot, so the index is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [InputW-1:0] next_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic next_valid;
  logic move;

  assign waiting = valid & ~grant_q;
  assign move = !done_valid_o || done_ready_i;

  ksc_rr_arb #(
      .N(NumInputs)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (waiting),
      .advance_i  (move),
      .gnt_o      (next),
      .gnt_idx_o  (next_idx),
      .gnt_valid_o(next_valid)
  );

  // Keep the grant while no other input waits, so a lone input streams one completion per cycle. A
  // record on an input without the grant waits at least one cycle for it.
  assign grant_d = (move && next_valid) ? next : grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= NumInputs'(1);
    end else begin
      grant_q <= grant_d;
    end
  end

  // Checks
  `KSC_ASSERT(GrantOneHot, $onehot(grant_q))
  `KSC_ASSERT_HANDSHAKE(DoneHeld, done_valid_o, done_ready_i, done_o)
  `KSC_ASSERT(DoneGrantHeld, done_valid_o && !done_ready_i |=> $stable(grant_q))
  `KSC_ASSERT(OneInputTaken, $onehot0({dist_done_ready_o, sc_done_ready_o}))
  `KSC_ASSERT(ReadyOnlyFromPort, |{dist_done_ready_o, sc_done_ready_o} |-> done_ready_i)
  `KSC_ASSERT(WaitingOfferedNext, !done_valid_o && |valid |=> done_valid_o)
  `KSC_ASSERT(AcceptedPassesOn,
              done_valid_o && done_ready_i && |waiting |=> |(grant_q & $past(waiting)))
  `KSC_ASSERT(LoneInputKeepsGrant,
              done_valid_o && done_ready_i && !(|waiting) |=> $stable(grant_q))
  for (genvar i = 0; i < SubCores; i++) begin : g_input_check
    `KSC_ASSERT_HANDSHAKE(SubCoreDoneHeld, sc_done_valid_i[i], sc_done_ready_o[i], sc_done_i[i])
  end
  `KSC_ASSERT_HANDSHAKE(DistDoneHeld, dist_done_valid_i, dist_done_ready_o, dist_done_i)

endmodule
