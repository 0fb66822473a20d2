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

  localparam int unsigned ShiftW = 5;
  localparam int unsigned ByteW = 8;
  localparam int unsigned DotBytes = DataW / ByteW;

  // Result source at the last stage
  typedef enum logic [1:0] {
    RES_OTHER = 2'd0,
    RES_SUM   = 2'd1,
    RES_LOW   = 2'd2,
    RES_HIGH  = 2'd3
  } res_sel_e;

  // ------------------------------------------------------------------
  // Stage 1: compares, predicate logic and operand choice
  // ------------------------------------------------------------------

  logic [DataW:0] diff;
  logic less_signed, less_unsigned, less, equal, cmp;
  logic pa_in, pb_in, plop;
  logic pred;
  logic pick_b;

  // Compare through one subtraction
  assign diff = {1'b0, a_i} - {1'b0, b_i};
  assign equal = (a_i == b_i);
  assign less_unsigned = diff[DataW];
  assign less_signed = (a_i[DataW-1] != b_i[DataW-1]) ? a_i[DataW-1] : diff[DataW];
  assign less = (opcode_i == OP_ISETPU) ? less_unsigned : less_signed;

  always_comb begin
    unique case (func_i)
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
  assign pa_in = pa_i ^ neg_a_i;
  assign pb_in = pb_i ^ neg_c_i;

  always_comb begin
    unique case (func_i)
      PLOP_AND: plop = pa_in & pb_in;
      PLOP_OR:  plop = pa_in | pb_in;
      PLOP_XOR: plop = pa_in ^ pb_in;
      default:  plop = 1'b0;
    endcase
  end

  // Decide the predicate and which operand a choice takes
  always_comb begin
    pred   = 1'b0;
    pick_b = 1'b0;
    unique case (opcode_i)
      OP_IMIN: pick_b = !((func_i[0] ? less_unsigned : less_signed) || equal);
      OP_IMAX: pick_b = (func_i[0] ? less_unsigned : less_signed) || equal;
      OP_SEL: pick_b = !(pa_i ^ func_i[2]);
      OP_MOV, OP_S2R: pick_b = 1'b1;
      OP_ISETP, OP_ISETPU: pred = cmp;
      OP_PSETP: pred = plop;
      default: pick_b = 1'b0;
    endcase
  end

  // Decode the IDP4 byte signs
  logic dot;
  logic [DotBytes-1:0] dot_ext;
  logic dot_neg;

  assign dot = opcode_i == OP_IDP4;
  assign dot_neg = dot && !func_i[1];
  for (genvar i = 0; i < DotBytes; i++) begin : g_dot_ext
    assign dot_ext[i] = !func_i[0] && a_i[ByteW*i+ByteW-1];
  end

  logic live1_q;
  opcode_e opcode1_q;
  logic [FuncW-1:0] func1_q;
  logic [DataW-1:0] a1_q, b1_q, c1_q;
  logic pick_b1_q, pred1_q;
  logic dot1_q, dot_neg1_q;
  logic [DotBytes-1:0] dot_ext1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live1_q <= 1'b0;
    end else begin
      live1_q <= live_i;
    end
  end

  always_ff @(posedge clk_i) begin
    opcode1_q  <= opcode_i;
    func1_q    <= func_i;
    a1_q       <= a_i;
    b1_q       <= b_i;
    c1_q       <= c_i;
    pick_b1_q  <= pick_b;
    pred1_q    <= pred;
    dot1_q     <= dot;
    dot_neg1_q <= dot_neg;
    dot_ext1_q <= dot_ext;
  end

  // ------------------------------------------------------------------
  // Stage 2: product rows reduced to two words, logic, shifts and choices
  // ------------------------------------------------------------------

  // Rows: one per bit of b, the IMAD or IDP4 addend, the two sign weights and their constant
  localparam int unsigned ProdW = 2 * DataW;
  localparam int unsigned Rows = DataW + 4;

  logic signed_hi;
  logic [DataW-1:0] fix_a, fix_b, addend;
  res_sel_e res_sel;
  logic [DataW-1:0] other;
  logic subtract;

  // Subtract the sign weights from the unsigned high word for a signed product
  // A weight w enters as ~w + 1 at bit 32, so an unsigned product adds two full rows that wrap to zero.
  assign signed_hi = (opcode1_q == OP_IMULHI) && (func1_q[0] == 1'b0);
  assign fix_a = (signed_hi && a1_q[DataW-1]) ? b1_q : '0;
  assign fix_b = (signed_hi && b1_q[DataW-1]) ? a1_q : '0;
  assign addend = ((opcode1_q == OP_IMAD) || dot1_q) ? c1_q : '0;

  // Extend the bytes of a for a dot product
  logic [DotBytes-1:0][DataW-1:0] dot_byte;

  for (genvar i = 0; i < DotBytes; i++) begin : g_dot_byte
    assign dot_byte[i] = {{(DataW - ByteW) {dot_ext1_q[i]}}, a1_q[ByteW*i+:ByteW]};
  end

  // Form the rows, then reduce them to two words
  // An IDP4 row r holds byte r/8 of a shifted by r%8 in the low word and keeps the IMUL bits above it,
  // which IDP4 never reads. The top row of a signed byte of b has negative weight, so it is inverted and
  // the constant row adds 1 per byte.
  logic [Rows-1:0][ProdW-1:0] rows;
  logic [ProdW-1:0] prod_sum, prod_carry;

  for (genvar r = 0; r < DataW; r++) begin : g_row
    localparam int unsigned Byte = r / ByteW;
    localparam int unsigned Bit = r % ByteW;

    logic [ProdW-1:0] shifted, masked;
    logic [DataW-1:0] low;

    assign shifted = ProdW'(a1_q) << r;
    assign low = dot1_q ? (dot_byte[Byte] << Bit) : shifted[DataW-1:0];
    assign masked = {shifted[ProdW-1:DataW], low} & {ProdW{b1_q[r]}};

    if (Bit == ByteW - 1) begin : g_top
      assign rows[r] = {masked[ProdW-1:DataW], masked[DataW-1:0] ^ {DataW{dot_neg1_q}}};
    end else begin : g_plain
      assign rows[r] = masked;
    end
  end
  assign rows[DataW]   = ProdW'(addend);
  assign rows[DataW+1] = {~fix_a, DataW'(0)};
  assign rows[DataW+2] = {~fix_b, DataW'(0)};
  assign rows[DataW+3] = (ProdW'(2) << DataW) | (dot_neg1_q ? ProdW'(DotBytes) : '0);

  ksc_csa_tree #(
      .Width(ProdW),
      .Rows (Rows)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  // Decode the result source
  always_comb begin
    unique case (opcode1_q)
      OP_IADD, OP_ISUB: res_sel = RES_SUM;
      OP_IMUL, OP_IMAD, OP_IDP4: res_sel = RES_LOW;
      OP_IMULHI: res_sel = RES_HIGH;
      default: res_sel = RES_OTHER;
    endcase
  end

  // Logic, shifts and choices
  always_comb begin
    other = '0;
    unique case (opcode1_q)
      OP_LOP: begin
        unique case (func1_q)
          LOP_AND:  other = a1_q & b1_q;
          LOP_OR:   other = a1_q | b1_q;
          LOP_XOR:  other = a1_q ^ b1_q;
          LOP_ANDN: other = a1_q & ~b1_q;
          default:  other = '0;
        endcase
      end
      OP_SHL: other = a1_q << b1_q[ShiftW-1:0];
      OP_SHR: begin
        if (func1_q[0]) begin
          other = DataW'($signed(a1_q) >>> b1_q[ShiftW-1:0]);
        end else begin
          other = a1_q >> b1_q[ShiftW-1:0];
        end
      end
      OP_IMIN, OP_IMAX, OP_SEL, OP_MOV, OP_S2R: other = pick_b1_q ? b1_q : a1_q;
      default: other = '0;
    endcase
  end

  // Turn a subtraction into an addition of the complement
  assign subtract = opcode1_q == OP_ISUB;

  logic live2_q;
  res_sel_e res_sel2_q;
  logic [ProdW-1:0] prod_sum2_q, prod_carry2_q;
  logic [DataW-1:0] add_a2_q, add_b2_q, other2_q;
  logic add_carry2_q, pred2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live2_q <= 1'b0;
    end else begin
      live2_q <= live1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    res_sel2_q    <= res_sel;
    prod_sum2_q   <= prod_sum;
    prod_carry2_q <= prod_carry;
    add_a2_q      <= a1_q;
    add_b2_q      <= subtract ? ~b1_q : b1_q;
    add_carry2_q  <= subtract;
    other2_q      <= other;
    pred2_q       <= pred1_q;
  end

  // ------------------------------------------------------------------
  // Stage 3: the adds
  // ------------------------------------------------------------------

  // The low half of the product keeps its carry for the high word.
  logic [DataW:0] low_sum;
  logic [DataW-1:0] high_part, sum;

  assign low_sum = {1'b0, prod_sum2_q[DataW-1:0]} + {1'b0, prod_carry2_q[DataW-1:0]};
  assign high_part = prod_sum2_q[ProdW-1:DataW] + prod_carry2_q[ProdW-1:DataW];
  assign sum = add_a2_q + add_b2_q + DataW'(add_carry2_q);

  logic live3_q;
  res_sel_e res_sel3_q;
  logic [DataW:0] low_sum3_q;
  logic [DataW-1:0] high_part3_q, sum3_q, other3_q;
  logic pred3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live3_q <= 1'b0;
    end else begin
      live3_q <= live2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    res_sel3_q   <= res_sel2_q;
    low_sum3_q   <= low_sum;
    high_part3_q <= high_part;
    sum3_q       <= sum;
    other3_q     <= other2_q;
    pred3_q      <= pred2_q;
  end

  // ------------------------------------------------------------------
  // Stage 4: carry into the high word and final select
  // ------------------------------------------------------------------

  logic [DataW-1:0] result;

  always_comb begin
    unique case (res_sel3_q)
      RES_SUM:  result = sum3_q;
      RES_LOW:  result = low_sum3_q[DataW-1:0];
      RES_HIGH: result = high_part3_q + DataW'(low_sum3_q[DataW]);
      default:  result = other3_q;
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
  `KSC_ASSERT_IF(DotFunc_A, live_i && dot, func_i[FuncW-1] == 1'b0)
  `KSC_ASSERT_IF(DotSelectKnown_A, live1_q, !$isunknown({dot1_q, dot_neg1_q, dot_ext1_q}))
  `KSC_ASSERT_IF(DotTakesLow_A, live1_q && dot1_q, res_sel == RES_LOW)
  `KSC_ASSERT_IF(ResultKnown_A, live4_q, !$isunknown({result4_q, pred4_q}))

endmodule
