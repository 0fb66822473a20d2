// INT32 lane

`include "ksc_assert.svh"

module ksc_int_lane
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                live_i,
    input  opcode_e             opcode_i,
    input  logic    [FuncW-1:0] func_i,
    input  logic                neg_a_i,
    input  logic                neg_c_i,
    input  logic    [DataW-1:0] a_i,
    input  logic    [DataW-1:0] b_i,
    input  logic    [DataW-1:0] c_i,
    input  logic                pa_i,
    input  logic                pb_i,
    output logic                live_o,
    output logic    [DataW-1:0] result_o,
    output logic                pred_o
);

  localparam int unsigned HalfW = DataW / 2;
  localparam int unsigned ProdW = 2 * HalfW;
  localparam int unsigned LowSumW = DataW + 2;
  localparam int unsigned ShiftW = 5;

  // Multiplier result selection
  typedef enum logic [1:0] {
    MUL_NONE = 2'd0,
    MUL_LOW  = 2'd1,
    MUL_HIGH = 2'd2
  } mul_sel_e;

  // Stage 1: operands
  logic live1_q;
  opcode_e opcode1_q;
  logic [FuncW-1:0] func1_q;
  logic neg_a1_q, neg_c1_q;
  logic [DataW-1:0] a1_q, b1_q, c1_q;
  logic pa1_q, pb1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live1_q <= 1'b0;
    end else begin
      live1_q <= live_i;
    end
  end

  always_ff @(posedge clk_i) begin
    opcode1_q <= opcode_i;
    func1_q   <= func_i;
    neg_a1_q  <= neg_a_i;
    neg_c1_q  <= neg_c_i;
    a1_q      <= a_i;
    b1_q      <= b_i;
    c1_q      <= c_i;
    pa1_q     <= pa_i;
    pb1_q     <= pb_i;
  end

  // Stage 2: partial products and the one-cycle operations
  logic [HalfW-1:0] a_lo, a_hi, b_lo, b_hi;
  logic [ProdW-1:0] pp_ll, pp_lh, pp_hl, pp_hh;
  logic signed_hi;
  logic [DataW-1:0] sign_fix;
  logic [DataW:0] diff;
  logic less_signed, less_unsigned, less, equal, cmp;
  logic pa_in, pb_in, plop;
  logic [DataW-1:0] alu;
  logic alu_pred;
  mul_sel_e mul_sel;

  assign {a_hi, a_lo} = a1_q;
  assign {b_hi, b_lo} = b1_q;
  assign pp_ll = a_lo * b_lo;
  assign pp_lh = a_lo * b_hi;
  assign pp_hl = a_hi * b_lo;
  assign pp_hh = a_hi * b_hi;

  // Subtract the sign weights from the unsigned high word for a signed product
  assign signed_hi = (opcode1_q == OP_IMULHI) && (func1_q[0] == 1'b0);
  assign sign_fix = ((signed_hi && a1_q[DataW-1]) ? b1_q : '0) +
                    ((signed_hi && b1_q[DataW-1]) ? a1_q : '0);

  // Compare through one subtraction
  assign diff = {1'b0, a1_q} - {1'b0, b1_q};
  assign equal = (a1_q == b1_q);
  assign less_unsigned = diff[DataW];
  assign less_signed = (a1_q[DataW-1] != b1_q[DataW-1]) ? a1_q[DataW-1] : diff[DataW];
  assign less = (opcode1_q == OP_ISETPU) ? less_unsigned : less_signed;

  always_comb begin
    unique case (func1_q)
      CMP_EQ:  cmp = equal;
      CMP_NE:  cmp = !equal;
      CMP_LT:  cmp = less;
      CMP_LE:  cmp = less || equal;
      CMP_GT:  cmp = !less && !equal;
      CMP_GE:  cmp = !less;
      default: cmp = 1'b0;
    endcase
  end

  // Combine predicates
  assign pa_in = pa1_q ^ neg_a1_q;
  assign pb_in = pb1_q ^ neg_c1_q;

  always_comb begin
    unique case (func1_q)
      PLOP_AND: plop = pa_in & pb_in;
      PLOP_OR:  plop = pa_in | pb_in;
      PLOP_XOR: plop = pa_in ^ pb_in;
      default:  plop = 1'b0;
    endcase
  end

  // Select the one-cycle result
  always_comb begin
    alu = '0;
    alu_pred = 1'b0;
    mul_sel = MUL_NONE;
    unique case (opcode1_q)
      OP_IADD: alu = a1_q + b1_q;
      OP_ISUB: alu = diff[DataW-1:0];
      OP_IMUL, OP_IMAD: mul_sel = MUL_LOW;
      OP_IMULHI: mul_sel = MUL_HIGH;
      OP_LOP: begin
        unique case (func1_q)
          LOP_AND:  alu = a1_q & b1_q;
          LOP_OR:   alu = a1_q | b1_q;
          LOP_XOR:  alu = a1_q ^ b1_q;
          LOP_ANDN: alu = a1_q & ~b1_q;
          default:  alu = '0;
        endcase
      end
      OP_SHL: alu = a1_q << b1_q[ShiftW-1:0];
      OP_SHR: begin
        if (func1_q[0]) begin
          alu = DataW'($signed(a1_q) >>> b1_q[ShiftW-1:0]);
        end else begin
          alu = a1_q >> b1_q[ShiftW-1:0];
        end
      end
      OP_IMIN: alu = ((func1_q[0] ? less_unsigned : less_signed) || equal) ? a1_q : b1_q;
      OP_IMAX: alu = ((func1_q[0] ? less_unsigned : less_signed) || equal) ? b1_q : a1_q;
      OP_SEL: alu = (pa1_q ^ func1_q[2]) ? a1_q : b1_q;
      OP_MOV, OP_S2R: alu = b1_q;
      OP_ISETP, OP_ISETPU: alu_pred = cmp;
      OP_PSETP: alu_pred = plop;
      default: alu = '0;
    endcase
  end

  logic live2_q;
  mul_sel_e mul_sel2_q;
  logic [ProdW-1:0] pp_ll2_q, pp_lh2_q, pp_hl2_q, pp_hh2_q;
  logic [DataW-1:0] sign_fix2_q, addend2_q, alu2_q;
  logic pred2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live2_q <= 1'b0;
    end else begin
      live2_q <= live1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_sel2_q  <= mul_sel;
    pp_ll2_q    <= pp_ll;
    pp_lh2_q    <= pp_lh;
    pp_hl2_q    <= pp_hl;
    pp_hh2_q    <= pp_hh;
    sign_fix2_q <= sign_fix;
    addend2_q   <= (opcode1_q == OP_IMAD) ? c1_q : '0;
    alu2_q      <= alu;
    pred2_q     <= alu_pred;
  end

  // Stage 3: sum the partial products
  // The low sum keeps two carry bits for the high word, and its addend is zero unless IMAD.
  logic [LowSumW-1:0] low_sum;
  logic [  DataW-1:0] high_part;

  assign low_sum = LowSumW'(pp_ll2_q) + LowSumW'({pp_lh2_q[HalfW-1:0], {HalfW{1'b0}}}) +
                   LowSumW'({pp_hl2_q[HalfW-1:0], {HalfW{1'b0}}}) + LowSumW'(addend2_q);
  assign high_part = pp_hh2_q + DataW'(pp_lh2_q[ProdW-1:HalfW]) +
                     DataW'(pp_hl2_q[ProdW-1:HalfW]) - sign_fix2_q;

  logic live3_q;
  mul_sel_e mul_sel3_q;
  logic [LowSumW-1:0] low_sum3_q;
  logic [DataW-1:0] high_part3_q, alu3_q;
  logic pred3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live3_q <= 1'b0;
    end else begin
      live3_q <= live2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_sel3_q   <= mul_sel2_q;
    low_sum3_q   <= low_sum;
    high_part3_q <= high_part;
    alu3_q       <= alu2_q;
    pred3_q      <= pred2_q;
  end

  // Stage 4: carry into the high word and final select
  logic [DataW-1:0] result;

  always_comb begin
    unique case (mul_sel3_q)
      MUL_LOW:  result = low_sum3_q[DataW-1:0];
      MUL_HIGH: result = high_part3_q + DataW'(low_sum3_q[LowSumW-1:DataW]);
      default:  result = alu3_q;
    endcase
  end

  logic live4_q;
  logic [DataW-1:0] result4_q;
  logic pred4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live4_q <= 1'b0;
    end else begin
      live4_q <= live3_q;
    end
  end

  // Clear the result of a masked-off lane
  always_ff @(posedge clk_i) begin
    result4_q <= live3_q ? result : '0;
    pred4_q   <= live3_q && pred3_q;
  end

  assign live_o   = live4_q;
  assign result_o = result4_q;
  assign pred_o   = pred4_q;

  `KSC_ASSERT_KNOWN(LiveKnown_A, {live1_q, live2_q, live3_q, live4_q})
  `KSC_ASSERT_IF(ResultKnown_A, live4_q, !$isunknown({result4_q, pred4_q}))

endmodule
