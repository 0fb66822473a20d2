// Pipe envelope delay

`include "ksc_assert.svh"

module ksc_pipe_envelope
  import ksc_pkg::*;
#(
  parameter int unsigned Stages = 4
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  pipe_req_t req_i,
  output pipe_rsp_t env_o
);

  // Facts that pass the pipe unchanged
  typedef struct packed {
    logic       half;
    meta_t      meta;
    half_mask_t mask;
  } envelope_t;

  logic [Stages-1:0] valid_q;
  envelope_t [Stages-1:0] envelope_q;

  // Delay valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], req_i.valid};
    end
  end

  // Delay the envelope
  always_ff @(posedge clk_i) begin
    envelope_q[0] <= '{half: req_i.half, meta: req_i.meta, mask: req_i.mask};
    for (int unsigned s = 1; s < Stages; s++) begin
      envelope_q[s] <= envelope_q[s-1];
    end
  end

  // Drive everything but the lane results
  always_comb begin
    env_o       = '0;
    env_o.valid = valid_q[Stages-1];
    env_o.half  = envelope_q[Stages-1].half;
    env_o.meta  = envelope_q[Stages-1].meta;
    env_o.mask  = envelope_q[Stages-1].mask;
  end

  // The operands travel in the lanes
  logic unused_operands;
  assign unused_operands = ^{req_i.opcode, req_i.func, req_i.rm, req_i.neg_a, req_i.neg_c, req_i.a,
                             req_i.b, req_i.c, req_i.pa, req_i.pb};

  `KSC_ASSERT_KNOWN(ValidKnown_A, valid_q)

endmodule
