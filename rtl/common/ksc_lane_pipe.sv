// Pipe of 16 lanes

`include "ksc_assert.svh"

module ksc_lane_pipe
  import ksc_pkg::*;
#(
    parameter pipe_e Kind = PIPE_INT
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  pipe_req_t req_i,
    output pipe_rsp_t rsp_o
);

  import ksc_isa_pkg::*;

  localparam int unsigned Stages = (Kind == PIPE_FMA) ? FmaStages : IntStages;

  // Valid, half, meta and mask beside the lanes
  pipe_rsp_t envelope;

  ksc_pipe_envelope #(
      .Stages(Stages)
  ) u_envelope (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .env_o (envelope)
  );

  // Lanes
  half_mask_t lane_live;
  half_mask_t lane_pred;
  half_data_t lane_result;

  for (genvar l = 0; l < HalfLanes; l++) begin : g_lane
    if (Kind == PIPE_FMA) begin : g_fma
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
    end else begin : g_int
      ksc_int_lane u_lane (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .live_i  (req_i.valid & req_i.mask[l]),
          .opcode_i(req_i.opcode),
          .func_i  (req_i.func),
          .neg_a_i (req_i.neg_a),
          .neg_c_i (req_i.neg_c),
          .a_i     (req_i.a[l]),
          .b_i     (req_i.b[l]),
          .c_i     (req_i.c[l]),
          .pa_i    (req_i.pa[l]),
          .pb_i    (req_i.pb[l]),
          .live_o  (lane_live[l]),
          .result_o(lane_result[l]),
          .pred_o  (lane_pred[l])
      );
    end
  end

  // Drive the response
  always_comb begin
    rsp_o        = envelope;
    rsp_o.result = lane_result;
    rsp_o.pred   = lane_pred;
  end

  // Assertions
  `KSC_ASSERT_IF(RspKnown_A, rsp_o.valid, !$isunknown({rsp_o.half, rsp_o.mask, rsp_o.result,
                                                       rsp_o.pred}))
  `KSC_ASSERT(LiveInsideValid_A, (lane_live & ~(rsp_o.mask &{HalfLanes{rsp_o.valid}})) == '0)

  // Tie off the operands that one kind of lane does not take
  if (Kind == PIPE_FMA) begin : g_fma_unused
    logic unused_pred;
    assign unused_pred = ^{req_i.pa, req_i.pb};
  end else begin : g_int_unused
    logic unused_rm;
    assign unused_rm = ^req_i.rm;
  end

endmodule
