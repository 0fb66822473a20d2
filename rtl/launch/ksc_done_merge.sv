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

  // Hold the input on the port while it waits, so a newly valid input cannot replace it
  logic locked_q, locked_d;
  logic [InputW-1:0] locked_idx_q, locked_idx_d;
  logic [NumInputs-1:0] req;
  logic [NumInputs-1:0] gnt;
  logic [InputW-1:0] gnt_idx;
  logic gnt_valid;

  always_comb begin
    req = valid;
    if (locked_q) begin
      req = valid & (NumInputs'(1) << locked_idx_q);
    end
  end

  ksc_rr_arb #(
      .N(NumInputs)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (done_ready_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign done_valid_o = gnt_valid;

  always_comb begin
    done_o = record[0];
    for (int i = 1; i < NumInputs; i++) begin
      if (gnt_idx == InputW'(i)) begin
        done_o = record[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SubCores; i++) begin
      sc_done_ready_o[i] = done_ready_i && gnt[i];
    end
    dist_done_ready_o = done_ready_i && gnt[DistInput];
  end

  always_comb begin
    locked_d = gnt_valid && !done_ready_i;
    locked_idx_d = locked_q ? locked_idx_q : gnt_idx;
    if (!locked_d) begin
      locked_idx_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_idx_q <= '0;
    end else begin
      locked_q <= locked_d;
      locked_idx_q <= locked_idx_d;
    end
  end

  // Checks
  `KSC_ASSERT_HANDSHAKE(DoneHeld, done_valid_o, done_ready_i, done_o)
  `KSC_ASSERT(LockedStillValid, locked_q |-> valid[locked_idx_q])
  `KSC_ASSERT(OneInputTaken, $onehot0({dist_done_ready_o, sc_done_ready_o}))
  for (genvar i = 0; i < SubCores; i++) begin : g_input_check
    `KSC_ASSERT_HANDSHAKE(SubCoreDoneHeld, sc_done_valid_i[i], sc_done_ready_o[i], sc_done_i[i])
  end
  `KSC_ASSERT_HANDSHAKE(DistDoneHeld, dist_done_valid_i, dist_done_ready_o, dist_done_i)

endmodule
