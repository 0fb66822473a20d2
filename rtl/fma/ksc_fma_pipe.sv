// FMA pipe

`include "ksc_assert.svh"

module ksc_fma_pipe
  import ksc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  pipe_req_t req_i,
    output pipe_rsp_t rsp_o
);

  import ksc_isa_pkg::*;

  ksc_lane_pipe #(
      .Kind(PIPE_FMA)
  ) u_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .rsp_o (rsp_o)
  );

  `KSC_ASSERT_IF(ReqKnown_A, req_i.valid, !$isunknown({req_i.opcode, req_i.rm, req_i.mask,
                                                       req_i.half}))
`ifdef KSC_ASSERTIONS_ON
  // Check the rounding mode only where the operation rounds, because the others ignore the field
  logic rounds;

  assign rounds = (req_i.opcode == OP_FADD) || (req_i.opcode == OP_FMUL) || (req_i.opcode == OP_FFMA) ||
                  (req_i.opcode == OP_F2I) || (req_i.opcode == OP_I2F) ||
                  (req_i.opcode == OP_HADD2) || (req_i.opcode == OP_HMUL2) ||
                  (req_i.opcode == OP_HFMA2) || (req_i.opcode == OP_F2H2) ||
                  (req_i.opcode == OP_FDOT2);

  `KSC_ASSERT_IF(RmLegal_A, req_i.valid && rounds, req_i.rm <= RM_RMM)
`endif

endmodule
