// INT32 pipe

`include "ksc_assert.svh"

module ksc_int_pipe
  import ksc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  pipe_req_t req_i,
    output pipe_rsp_t rsp_o
);

  ksc_lane_pipe #(
      .Kind(PIPE_INT)
  ) u_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .rsp_o (rsp_o)
  );

  `KSC_ASSERT_IF(ReqKnown_A, req_i.valid, !$isunknown({req_i.opcode, req_i.func, req_i.mask,
                                                       req_i.half}))

endmodule
