// Packed binary16 and dot-product operations of one FMA lane

`include "ksc_assert.svh"

module ksc_fma_half_ops
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                live_i,
    input  opcode_e             opcode_i,
    input  logic    [FuncW-1:0] func_i,
    input  logic    [  RmW-1:0] rm_i,
    input  logic                neg_a_i,
    input  logic                neg_c_i,
    input  logic    [DataW-1:0] a_i,
    input  logic    [DataW-1:0] b_i,
    input  logic    [DataW-1:0] c_i,
    output logic    [DataW-1:0] half_o,
    output logic    [DataW-1:0] dot_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned Elements = 2;
  localparam int unsigned HalfW = DataW / Elements;

  // Binary16 and binary32 fields
  localparam int unsigned HalfExpW = 5;
  localparam int unsigned HalfFracW = 10;
  localparam int unsigned HalfMagW = HalfW - 1;
  localparam logic [HalfExpW-1:0] HalfExpMax = '1;
  localparam int unsigned SingleExpW = 8;
  localparam int unsigned SingleFracW = 23;
  localparam int unsigned PadW = SingleFracW - HalfFracW;
  localparam int unsigned ShiftCountW = 4;
  localparam logic [SingleExpW-1:0] SingleExpMax = '1;

  // Binary32 exponent of a subnormal binary16 value before its normalizing shift is taken off
  localparam logic [SingleExpW-1:0] SubnormalExpBase = 8'd113;

  // Binary32 bias less binary16 bias
  localparam logic [SingleExpW-1:0] BiasDiff = 8'd112;

  // Widen a binary16 value to binary32
  function automatic logic [DataW-1:0] widen(input logic [HalfW-1:0] value);
    logic [HalfExpW-1:0] exp;
    logic [HalfFracW-1:0] frac, frac_norm;
    logic [ShiftCountW-1:0] shift;
    logic [DataW-1:0] result;
    exp   = value[HalfMagW-1-:HalfExpW];
    frac  = value[HalfFracW-1:0];

    // Find the shift that brings the leading one of a subnormal fraction above bit 9
    shift = '0;
    for (int unsigned i = 0; i < HalfFracW; i++) begin
      if (frac[i]) begin
        shift = ShiftCountW'(HalfFracW - i);
      end
    end
    frac_norm = frac << shift;

    if (exp == HalfExpMax) begin
      result = frac == '0 ? {value[HalfW-1], SingleExpMax, SingleFracW'(0)} : CanonicalNan;
    end else if (exp != '0) begin
      result = {value[HalfW-1], SingleExpW'(exp) + BiasDiff, frac, PadW'(0)};
    end else if (frac == '0) begin
      result = {value[HalfW-1], (DataW - 1)'(0)};
    end else begin
      result = {value[HalfW-1], SubnormalExpBase - SingleExpW'(shift), frac_norm, PadW'(0)};
    end
    return result;
  endfunction

  // Convert both elements and pick the one that func[0] names
  // The pick comes last because func fans out to every lane of the pipe.
  logic [DataW-1:0] widened, widened_low, widened_high;

  assign widened_low  = widen(a_i[HalfW-1:0]);
  assign widened_high = widen(a_i[DataW-1-:HalfW]);
  assign widened      = func_i[0] ? widened_high : widened_low;

  // Only func[0] picks an element
  logic unused_func;
  assign unused_func = ^func_i[FuncW-1:1];

  // Element datapaths
  // A conversion from binary32 rounds a into element 0 and b into element 1. A conversion to binary32
  // passes its result through the early path of both elements, low half in element 0.
  logic [Elements-1:0][DataW-1:0] singles;

  assign singles = {b_i, a_i};

  for (genvar e = 0; e < Elements; e++) begin : g_element
    ksc_fma_half u_half (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .live_i  (live_i),
        .opcode_i(opcode_i),
        .rm_i    (rm_i),
        .neg_a_i (neg_a_i),
        .neg_c_i (neg_c_i),
        .a_i     (a_i[e*HalfW+:HalfW]),
        .b_i     (b_i[e*HalfW+:HalfW]),
        .c_i     (c_i[e*HalfW+:HalfW]),
        .single_i(singles[e]),
        .early_i (widened[e*HalfW+:HalfW]),
        .result_o(half_o[e*HalfW+:HalfW])
    );
  end

  // Dot product
  logic is_dot;
  logic [DataW-1:0] dot_result;

  assign is_dot = opcode_i == OP_FDOT2;

  ksc_fma_dot u_dot (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .live_i  (live_i && is_dot),
      .rm_i    (rm_i),
      .neg_a_i (neg_a_i),
      .neg_c_i (neg_c_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .c_i     (c_i),
      .result_o(dot_result)
  );

  // Select the dot product by a registered bit, so no logic follows its last register
  logic [Stages-1:0] dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dot_q <= '0;
    end else begin
      dot_q <= {dot_q[Stages-2:0], live_i && is_dot};
    end
  end

  assign dot_o = dot_q[Stages-1] ? dot_result : '0;

  // The lane's own stage 1 returns zero for every opcode handled here
  `KSC_ASSERT_KNOWN(DotKnown_A, dot_q)
  `KSC_ASSERT_IF(DotResultKnown_A, dot_q[Stages-1], !$isunknown(dot_result))
  `KSC_ASSERT_IF(DotAloneHalf_A, dot_q[Stages-2], half_o == '0)

endmodule
