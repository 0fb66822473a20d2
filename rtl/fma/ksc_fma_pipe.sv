// FP32 FMA pipe

`include "ksc_assert.svh"

module ksc_fma_pipe
  import ksc_pkg::*;
(
  input  logic      clk_i,
  // Assertions disable on the reset that also clears the flops, which lint reads as a
  // synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  input  logic      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  pipe_req_t req_i,
  output pipe_rsp_t rsp_o
);

  import ksc_isa_pkg::*;

  // Valid, half, meta and mask beside the lanes
  pipe_rsp_t envelope;

  ksc_pipe_envelope #(
    .Stages(FmaStages)
  ) u_envelope (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req_i),
    .env_o  (envelope)
  );

  // Lanes
  half_mask_t lane_live;
  half_mask_t lane_pred;
  half_data_t lane_result;

  for (genvar l = 0; l < HalfLanes; l++) begin : g_lane
    ksc_fma_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .live_i  (req_i.valid & req_i.mask[l]),
        .opcode_i(req_i.opcode),
        .func_i  (req_i.func),
        .rm_i    (req_i.rm),
        .neg_a_i (req_i.neg_a),
        .neg_c_i (req_i.neg_c),
        .a_i     (req_i.a[l]),
        .b_i     (req_i.b[l]),
        .c_i     (req_i.c[l]),
        .live_o  (lane_live[l]),
        .result_o(lane_result[l]),
        .pred_o  (lane_pred[l])
    );
  end

  // Drive the response
  always_comb begin
    rsp_o        = envelope;
    rsp_o.result = lane_result;
    rsp_o.pred   = lane_pred;
  end

  // Predicate inputs are not used by floating-point operations
  logic unused_pred;
  assign unused_pred = ^{req_i.pa, req_i.pb};

  // Assertions
  `KSC_ASSERT_IF(ReqKnown_A, req_i.valid, !$isunknown({req_i.opcode, req_i.rm, req_i.mask,
                                                       req_i.half}))
  `KSC_ASSERT_IF(RmLegal_A, req_i.valid, req_i.rm <= RM_RMM)
  `KSC_ASSERT_IF(RspKnown_A, rsp_o.valid, !$isunknown({rsp_o.half, rsp_o.mask, rsp_o.result,
                                                       rsp_o.pred}))
  `KSC_ASSERT(LiveInsideValid_A, (lane_live & ~(rsp_o.mask &{HalfLanes{rsp_o.valid}})) == '0)

endmodule
