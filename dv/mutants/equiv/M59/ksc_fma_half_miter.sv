// Binary16 element datapath against its mutant

module ksc_fma_half_miter
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    localparam int unsigned HalfW = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                live_i,
    input opcode_e             opcode_i,
    input logic    [  RmW-1:0] rm_i,
    input logic                neg_a_i,
    input logic                neg_c_i,
    input logic    [HalfW-1:0] a_i,
    input logic    [HalfW-1:0] b_i,
    input logic    [HalfW-1:0] c_i,
    input logic    [DataW-1:0] single_i,
    input logic    [HalfW-1:0] early_i
);

  logic [HalfW-1:0] gold_result, gate_result;

  ksc_fma_half u_gold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .live_i  (live_i),
      .opcode_i(opcode_i),
      .rm_i    (rm_i),
      .neg_a_i (neg_a_i),
      .neg_c_i (neg_c_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .c_i     (c_i),
      .single_i(single_i),
      .early_i (early_i),
      .result_o(gold_result)
  );

  ksc_fma_half_mutant u_gate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .live_i  (live_i),
      .opcode_i(opcode_i),
      .rm_i    (rm_i),
      .neg_a_i (neg_a_i),
      .neg_c_i (neg_c_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .c_i     (c_i),
      .single_i(single_i),
      .early_i (early_i),
      .result_o(gate_result)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Start the stage registers, which have no reset, equal in both designs
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.stage1_q == u_gate.stage1_q);
      assume (u_gold.stage2_q == u_gate.stage2_q);
      assume (u_gold.stage3_q == u_gate.stage3_q);
      assume (u_gold.stage4_q == u_gate.stage4_q);
    end else begin
      assume (rst_ni);
    end
  end

  // Compare the result, and every register as the induction invariant
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (gold_result == gate_result);
      assert (u_gold.live_q == u_gate.live_q);
      assert (u_gold.stage1_q == u_gate.stage1_q);
      assert (u_gold.stage2_q == u_gate.stage2_q);
      assert (u_gold.stage3_q == u_gate.stage3_q);
      assert (u_gold.stage4_q == u_gate.stage4_q);
    end
  end

endmodule
