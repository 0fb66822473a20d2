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

  // Facts that pass the pipe unchanged
  typedef struct packed {
    logic       half;
    meta_t      meta;
    half_mask_t mask;
  } envelope_t;

  logic [FmaStages-1:0] valid_q;
  envelope_t [FmaStages-1:0] envelope_q;

  // Delay valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FmaStages-2:0], req_i.valid};
    end
  end

  // Delay the envelope
  always_ff @(posedge clk_i) begin
    envelope_q[0] <= '{half: req_i.half, meta: req_i.meta, mask: req_i.mask};
    for (int unsigned s = 1; s < FmaStages; s++) begin
      envelope_q[s] <= envelope_q[s-1];
    end
  end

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
    rsp_o        = '0;
    rsp_o.valid  = valid_q[FmaStages-1];
    rsp_o.half   = envelope_q[FmaStages-1].half;
    rsp_o.meta   = envelope_q[FmaStages-1].meta;
    rsp_o.mask   = envelope_q[FmaStages-1].mask;
    rsp_o.result = lane_result;
    rsp_o.pred   = lane_pred;
  end

  // Predicate inputs are not used by floating-point operations
  logic unused_pred;
  assign unused_pred = ^{req_i.pa, req_i.pb};

  // Assertions
  `KSC_ASSERT_KNOWN(ValidKnown_A, valid_q)
  `KSC_ASSERT_IF(ReqKnown_A, req_i.valid, !$isunknown({req_i.opcode, req_i.rm, req_i.mask,
                                                       req_i.half}))
  `KSC_ASSERT_IF(RmLegal_A, req_i.valid, req_i.rm <= RM_RMM)
  `KSC_ASSERT_IF(RspKnown_A, rsp_o.valid, !$isunknown({rsp_o.half, rsp_o.mask, rsp_o.result,
                                                       rsp_o.pred}))
  `KSC_ASSERT(LiveInsideValid_A, (lane_live & ~(rsp_o.mask &{HalfLanes{rsp_o.valid}})) == '0)

endmodule
