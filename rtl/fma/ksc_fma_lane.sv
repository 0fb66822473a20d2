// FMA lane

`include "ksc_assert.svh"

module ksc_fma_lane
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
    output logic                live_o,
    output logic    [DataW-1:0] result_o,
    output logic                pred_o
);

  // Register stages
  localparam int unsigned Stages = 5;

  // Binary32 fields
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned MagW = DataW - 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW-1:0] ExpMaxFinite = ExpMax - 1'b1;
  localparam logic [DataW-1:0] FloatOne = 32'h3F80_0000;

  // Product width
  localparam int unsigned ProdW = 2 * SigW;

  // Sum field: addend on top, two gap bits, product, three low bits
  localparam int unsigned ProdLsb = 3;
  localparam int unsigned SumW = SigW + 2 + ProdW + ProdLsb;
  localparam int unsigned AddendLsb = SumW - SigW;
  localparam int unsigned AlignW = SumW + SigW;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned MaxAlignShift = SumW;

  // Sum field with one bit above it, which holds the carry out of a subtraction
  localparam int unsigned WideW = SumW + 1;

  // Carry groups of the stage 3 adder
  localparam int unsigned GroupW = 6;
  localparam int unsigned Groups = WideW / GroupW;

  // Leading-zero groups of the magnitude, padded at the bottom to whole groups
  localparam int unsigned ZeroGroupW = 8;
  localparam int unsigned ZeroGroupCountW = 3;
  localparam int unsigned ZeroGroups = (SumW + ZeroGroupW - 1) / ZeroGroupW;
  localparam int unsigned PaddedW = ZeroGroups * ZeroGroupW;
  localparam int unsigned ZeroGroupIdxW = ShiftW - ZeroGroupCountW;

  // Sticky bits below the guard, kept in groups from stage 4 to stage 5
  localparam int unsigned StickyGroupW = 4;
  localparam int unsigned StickyGroups = (AddendLsb - 1) / StickyGroupW;

  // Exponent arithmetic, signed and wide enough for every intermediate
  localparam int unsigned ExpCalcW = 10;
  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  // Biased exponent of sum bit SumW-1 is ea + eb - ProdTopOffset
  localparam exp_calc_t ProdTopOffset = 100;

  // Exponent that makes sum bit ProdLsb weigh one, for integer sources
  localparam exp_calc_t IntTopExp = 200;

  // Conversion to integer: shift = F2iShiftBase - exp, through the align shifter
  localparam exp_calc_t F2iShiftBase = 158;
  localparam exp_calc_t F2iShiftMax = 64;
  localparam int unsigned IntLsb = AlignW - DataW;

  // Integer limits
  localparam logic [DataW-1:0] IntMax = 32'h7FFF_FFFF;
  localparam logic [DataW-1:0] IntMin = 32'h8000_0000;
  localparam logic [DataW-1:0] UintMax = 32'hFFFF_FFFF;

  // Result source at the last stage
  typedef enum logic [1:0] {
    SRC_EARLY = 2'd0,
    SRC_FMA   = 2'd1,
    SRC_F2I   = 2'd2
  } src_e;

  // Placement of the addend against the product
  typedef enum logic [1:0] {
    PLACE_FIXED = 2'd0,
    PLACE_ADD   = 2'd1,
    PLACE_FMA   = 2'd2,
    PLACE_MUL   = 2'd3
  } place_e;

  typedef struct packed {
    logic              addend_top;
    logic [ShiftW-1:0] shift;
  } placement_t;

  // Unpacked binary32 operand
  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [SigW-1:0] sig;
    logic            is_zero;
    logic            is_inf;
    logic            is_nan;
  } unpacked_t;

  // Result source, rounding mode, early result and predicate, carried to the last stage
  typedef struct packed {
    src_e             src;
    logic [RmW-1:0]   rm;
    logic [DataW-1:0] early;
    logic             pred;
  } carried_t;

  typedef struct packed {
    carried_t        carried;
    logic            is_unsigned;
    logic [SigW-1:0] sig_a;
    logic [SigW-1:0] sig_b;
    logic [SigW-1:0] shift_sig;
    place_e          place_sel;
    placement_t      place_add;
    placement_t      place_fma;
    placement_t      place_mul;
    placement_t      place_fixed;
    exp_calc_t       exp_prod_add;
    exp_calc_t       exp_prod_mul;
    exp_calc_t       exp_b;
    exp_calc_t       exp_c;
    exp_calc_t       exp_fixed;
    logic            sign_prod;
    logic            sign_add;
    logic            sub;
  } stage1_t;

  typedef struct packed {
    carried_t          carried;
    logic              is_unsigned;
    logic [WideW-1:0]  half_sum;
    logic [WideW-1:0]  carry_gen;
    logic [Groups-1:0] group_gen;
    logic [Groups-1:0] group_prop;
    exp_calc_t         exp_top;
    logic              sign_prod;
    logic              sign_add;
    logic              sub;
  } stage2_t;

  typedef struct packed {
    carried_t                                   carried;
    logic [SumW-1:0]                            mag;
    logic [ZeroGroups-1:0]                      group_nonzero;
    logic [ZeroGroups-1:0][ZeroGroupCountW-1:0] group_zeros;
    logic                                       sign;
    logic                                       sub;
    exp_calc_t                                  exp_top;
    logic [ShiftW-1:0]                          shift_limit;
    logic                                       is_unsigned;
    logic [DataW-1:0]                           int_mag;
  } stage3_t;

  typedef struct packed {
    carried_t                carried;
    logic [SigW-1:0]         sig;
    logic                    guard;
    logic [StickyGroups-1:0] sticky;
    logic [ExpW-1:0]         exp;
    logic                    overflow;
    logic                    zero;
    logic                    sign;
  } stage4_t;

  // Split a binary32 word
  function automatic unpacked_t unpack(input logic [DataW-1:0] word);
    unpacked_t op;
    op.sign = word[DataW-1];
    op.exp = (word[MagW-1-:ExpW] == '0) ? ExpW'(1) : word[MagW-1-:ExpW];
    op.sig = {word[MagW-1-:ExpW] != '0, word[FracW-1:0]};
    op.is_zero = word[MagW-1:0] == '0;
    op.is_inf = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] == '0);
    op.is_nan = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] != '0);
    return op;
  endfunction

  // Decide a round-up from the rounding mode
  function automatic logic round_up(input logic [RmW-1:0] rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    logic up;
    unique case (rm)
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign & (guard | sticky);
      RM_RUP:  up = ~sign & (guard | sticky);
      RM_RMM:  up = guard;
      default: up = guard & (sticky | lsb);
    endcase
    return up;
  endfunction

  // Place the addend against the product
  // A zero product never pushes the addend out of the field.
  function automatic placement_t place(input exp_calc_t exp_prod, input exp_calc_t exp_add,
                                       input logic prod_zero);
    placement_t placement;
    exp_calc_t  diff;
    diff = exp_prod - exp_add;
    if (diff <= 0 || prod_zero) begin
      placement.addend_top = 1'b1;
      placement.shift      = '0;
    end else if (diff >= exp_calc_t'(MaxAlignShift)) begin
      placement.addend_top = 1'b0;
      placement.shift      = ShiftW'(MaxAlignShift);
    end else begin
      placement.addend_top = 1'b0;
      placement.shift      = diff[ShiftW-1:0];
    end
    return placement;
  endfunction

  // Pad the magnitude to whole leading-zero groups
  function automatic logic [PaddedW-1:0] padded_mag(input logic [SumW-1:0] value);
    return {value, (PaddedW - SumW)'(0)};
  endfunction

  // Count leading zeros of a group
  function automatic logic [ZeroGroupCountW-1:0] count_group_zeros(
      input logic [ZeroGroupW-1:0] value);
    logic [ZeroGroupCountW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < ZeroGroupW; i++) begin
      if (value[i]) begin
        count = ZeroGroupCountW'(ZeroGroupW - 1 - i);
      end
    end
    return count;
  endfunction

  // ------------------------------------------------------------------
  // Stage 1: decode, specials, compares, significands, placements
  // ------------------------------------------------------------------

  stage1_t stage1_d, stage1_q;

  logic is_fadd, is_fmul, is_ffma, is_fmin, is_fmax, is_fsetp, is_f2i, is_i2f;
  logic [DataW-1:0] mul_b, add_c;
  unpacked_t op_a, op_b, op_c, cmp_b;

  // Decode the operation
  assign is_fadd = opcode_i == OP_FADD;
  assign is_fmul = opcode_i == OP_FMUL;
  assign is_ffma = opcode_i == OP_FFMA;
  assign is_fmin = opcode_i == OP_FMIN;
  assign is_fmax = opcode_i == OP_FMAX;
  assign is_fsetp = opcode_i == OP_FSETP;
  assign is_f2i = opcode_i == OP_F2I;
  assign is_i2f = opcode_i == OP_I2F;

  // Map an add onto a * 1.0 + b
  assign mul_b = is_fadd ? FloatOne : b_i;
  assign add_c = is_fadd ? b_i : c_i;

  assign op_a = unpack(a_i);
  assign op_b = unpack(mul_b);
  assign op_c = unpack(add_c);
  assign cmp_b = unpack(b_i);

  // Exponents come from the raw operands, and compares read only the class and sign of b
  logic unused_fields;
  assign unused_fields = ^{op_b.exp, op_c.is_zero, op_c.exp, cmp_b.sig, cmp_b.is_inf};

  // Compare a and b
  logic unordered, both_zero, mag_lt, mag_gt, order_lt, order_gt, cmp_eq, cmp_lt, cmp_gt;
  logic cmp_pred;

  assign unordered = op_a.is_nan | cmp_b.is_nan;
  assign both_zero = op_a.is_zero & cmp_b.is_zero;
  assign mag_lt    = a_i[MagW-1:0] < b_i[MagW-1:0];
  assign mag_gt    = a_i[MagW-1:0] > b_i[MagW-1:0];

  // Order with -0 below +0
  always_comb begin
    if (op_a.sign != cmp_b.sign) begin
      order_lt = op_a.sign;
      order_gt = cmp_b.sign;
    end else if (op_a.sign) begin
      order_lt = mag_gt;
      order_gt = mag_lt;
    end else begin
      order_lt = mag_lt;
      order_gt = mag_gt;
    end
  end

  // Apply IEEE equality of zeros
  assign cmp_eq = (a_i == b_i) | both_zero;
  assign cmp_lt = order_lt & ~both_zero;
  assign cmp_gt = order_gt & ~both_zero;

  always_comb begin
    unique case (func_i)
      CMP_EQ:  cmp_pred = ~unordered & cmp_eq;
      CMP_NE:  cmp_pred = unordered | ~cmp_eq;
      CMP_LT:  cmp_pred = ~unordered & cmp_lt;
      CMP_LE:  cmp_pred = ~unordered & (cmp_lt | cmp_eq);
      CMP_GT:  cmp_pred = ~unordered & cmp_gt;
      CMP_GE:  cmp_pred = ~unordered & (cmp_gt | cmp_eq);
      CMP_NUM: cmp_pred = ~unordered;
      default: cmp_pred = unordered;
    endcase
  end

  // Pick the minimum or maximum number
  logic [DataW-1:0] minmax;

  always_comb begin
    if (op_a.is_nan && cmp_b.is_nan) begin
      minmax = CanonicalNan;
    end else if (op_a.is_nan) begin
      minmax = b_i;
    end else if (cmp_b.is_nan) begin
      minmax = a_i;
    end else if (is_fmin) begin
      minmax = order_lt ? a_i : b_i;
    end else begin
      minmax = order_lt ? b_i : a_i;
    end
  end

  // Resolve special operands of add, multiply and fused multiply-add
  logic sign_prod, prod_inf, prod_invalid, use_add;
  logic [DataW-1:0] fma_special;
  logic fma_is_special;

  assign use_add      = is_fadd | is_ffma;
  assign sign_prod    = op_a.sign ^ op_b.sign ^ neg_a_i;
  assign prod_inf     = op_a.is_inf | op_b.is_inf;
  assign prod_invalid = (op_a.is_inf & op_b.is_zero) | (op_a.is_zero & op_b.is_inf);

  always_comb begin
    fma_is_special = 1'b1;
    if (op_a.is_nan || op_b.is_nan || (use_add && op_c.is_nan) || prod_invalid) begin
      fma_special = CanonicalNan;
    end else if (prod_inf && use_add && op_c.is_inf && (sign_prod != (op_c.sign ^ neg_c_i))) begin
      fma_special = CanonicalNan;
    end else if (prod_inf) begin
      fma_special = {sign_prod, ExpMax, FracW'(0)};
    end else if (use_add && op_c.is_inf) begin
      fma_special = {op_c.sign ^ neg_c_i, ExpMax, FracW'(0)};
    end else begin
      fma_is_special = 1'b0;
      fma_special = '0;
    end
  end

  // Take the magnitude of an integer source
  logic i2f_sign;
  logic [DataW-1:0] i2f_mag;

  assign i2f_sign = a_i[DataW-1] & ~func_i[0];
  assign i2f_mag  = i2f_sign ? -a_i : a_i;

  // Resolve special operands of the conversion to integer
  logic f2i_is_special, f2i_large;
  logic [DataW-1:0] f2i_special;
  exp_calc_t f2i_shift;

  assign f2i_large = exp_calc_t'(op_a.exp) > F2iShiftBase;

  always_comb begin
    f2i_is_special = 1'b1;
    if (op_a.is_nan || (!op_a.sign && (op_a.is_inf || f2i_large))) begin
      f2i_special = func_i[0] ? UintMax : IntMax;
    end else if (op_a.is_inf || f2i_large) begin
      f2i_special = func_i[0] ? '0 : IntMin;
    end else begin
      f2i_is_special = 1'b0;
      f2i_special = '0;
    end
  end

  // Clamp the conversion shift so every dropped bit still reaches the sticky
  always_comb begin
    f2i_shift = F2iShiftBase - exp_calc_t'(op_a.exp);
    if (f2i_shift > F2iShiftMax) begin
      f2i_shift = F2iShiftMax;
    end
  end

  // Place the addend against the product for each kind of operation
  // Every kind forms its own placement from the raw exponents and stage 2 picks one by the registered
  // kind. Picking in stage 1 would put the opcode decode, which fans out to every lane, ahead of the
  // exponent arithmetic.
  exp_calc_t exp_a, exp_b, exp_c, exp_prod_mul, exp_prod_add;
  placement_t place_add, place_fma, place_mul;

  assign exp_a        = exp_calc_t'(op_a.exp);
  assign exp_b        = exp_calc_t'(cmp_b.exp);
  assign exp_c        = exp_calc_t'(unpack(c_i).exp);
  assign exp_prod_mul = exp_a + exp_b - ProdTopOffset;
  assign exp_prod_add = exp_a + exp_calc_t'(FloatOne[MagW-1-:ExpW]) - ProdTopOffset;

  assign place_add    = place(exp_prod_add, exp_b, op_a.is_zero);
  assign place_fma    = place(exp_prod_mul, exp_c, op_a.is_zero || cmp_b.is_zero);
  assign place_mul    = place(exp_prod_mul, exp_calc_t'(1), op_a.is_zero || cmp_b.is_zero);

  // Assemble stage 1
  // A conversion from integer carries its magnitude in early, which joins the product rows.
  always_comb begin
    stage1_d               = '0;
    stage1_d.carried.rm    = rm_i;
    stage1_d.is_unsigned   = func_i[0];
    stage1_d.carried.pred  = is_fsetp & cmp_pred;
    stage1_d.sign_prod     = sign_prod;
    stage1_d.sign_add      = use_add ? op_c.sign ^ neg_c_i : sign_prod;
    stage1_d.sig_a         = '0;
    stage1_d.sig_b         = op_b.sig;
    stage1_d.shift_sig     = use_add ? op_c.sig : '0;
    stage1_d.place_sel     = PLACE_FIXED;
    stage1_d.place_add     = place_add;
    stage1_d.place_fma     = place_fma;
    stage1_d.place_mul     = place_mul;
    stage1_d.place_fixed   = '0;
    stage1_d.exp_prod_add  = exp_prod_add;
    stage1_d.exp_prod_mul  = exp_prod_mul;
    stage1_d.exp_b         = exp_b;
    stage1_d.exp_c         = exp_c;
    stage1_d.exp_fixed     = '0;
    stage1_d.carried.src   = SRC_EARLY;
    stage1_d.carried.early = '0;

    if (is_fadd || is_fmul || is_ffma) begin
      stage1_d.carried.src   = fma_is_special ? SRC_EARLY : SRC_FMA;
      stage1_d.carried.early = fma_special;
      stage1_d.sig_a         = op_a.sig;
      stage1_d.place_sel     = is_fadd ? PLACE_ADD : (is_ffma ? PLACE_FMA : PLACE_MUL);
    end else if (is_fmin || is_fmax) begin
      stage1_d.carried.early = minmax;
    end else if (is_i2f) begin
      stage1_d.carried.src   = SRC_FMA;
      stage1_d.carried.early = i2f_mag;
      stage1_d.sign_prod     = i2f_sign;
      stage1_d.sign_add      = i2f_sign;
      stage1_d.shift_sig     = '0;
      stage1_d.exp_fixed     = IntTopExp;
    end else if (is_f2i) begin
      stage1_d.carried.src       = f2i_is_special ? SRC_EARLY : SRC_F2I;
      stage1_d.carried.early     = f2i_special;
      stage1_d.sign_prod         = op_a.sign;
      stage1_d.sign_add          = op_a.sign;
      stage1_d.shift_sig         = op_a.sig;
      stage1_d.place_fixed.shift = f2i_shift[ShiftW-1:0];
    end

    stage1_d.sub = stage1_d.sign_prod ^ stage1_d.sign_add;
  end

  // ------------------------------------------------------------------
  // Stage 2: product rows and aligned addend reduced to two words
  // ------------------------------------------------------------------

  stage2_t stage2_d, stage2_q;

  // Pick the placement of the operation and the exponent of the top of the field
  placement_t placement;
  exp_calc_t  exp_top;

  always_comb begin
    unique case (stage1_q.place_sel)
      PLACE_ADD: begin
        placement = stage1_q.place_add;
        exp_top   = placement.addend_top ? stage1_q.exp_b : stage1_q.exp_prod_add;
      end
      PLACE_FMA: begin
        placement = stage1_q.place_fma;
        exp_top   = placement.addend_top ? stage1_q.exp_c : stage1_q.exp_prod_mul;
      end
      PLACE_MUL: begin
        placement = stage1_q.place_mul;
        exp_top   = placement.addend_top ? exp_calc_t'(1) : stage1_q.exp_prod_mul;
      end
      default: begin
        placement = stage1_q.place_fixed;
        exp_top   = stage1_q.exp_fixed;
      end
    endcase
  end

  // Reduce product rows and aligned addend to two words and carry groups
  // A conversion from integer enters its magnitude as one more product row.
  logic [WideW-1:0] half_sum, carry_gen;
  logic [Groups-1:0] group_gen, group_prop;

  ksc_fma_sum u_sum (
      .sig_a_i     (stage1_q.sig_a),
      .sig_b_i     (stage1_q.sig_b),
      .int_i       ((stage1_q.carried.src == SRC_FMA) ? stage1_q.carried.early : '0),
      .shift_sig_i (stage1_q.shift_sig),
      .shift_i     (placement.shift),
      .sub_i       (stage1_q.sub),
      .half_sum_o  (half_sum),
      .carry_gen_o (carry_gen),
      .group_gen_o (group_gen),
      .group_prop_o(group_prop)
  );

  always_comb begin
    stage2_d             = '0;
    stage2_d.carried     = stage1_q.carried;
    stage2_d.is_unsigned = stage1_q.is_unsigned;
    stage2_d.half_sum    = half_sum;
    stage2_d.carry_gen   = carry_gen;
    stage2_d.group_gen   = group_gen;
    stage2_d.group_prop  = group_prop;
    stage2_d.exp_top     = exp_top;
    stage2_d.sign_prod   = stage1_q.sign_prod;
    stage2_d.sign_add    = stage1_q.sign_add;
    stage2_d.sub         = stage1_q.sub;
  end

  // ------------------------------------------------------------------
  // Stage 3: add or subtract, round the integer conversion
  // ------------------------------------------------------------------

  stage3_t stage3_d, stage3_q;

  logic [WideW-1:0] total, total_inc;
  logic [Groups-1:0] group_carry, group_carry_inc;
  logic prod_larger;

  // Add the two words, and the same plus the one that completes a subtraction
  // With the addend complemented, the carry out says the product is larger. Otherwise the inverted sum
  // is already the addend minus the product.
  always_comb begin
    logic carry, carry_inc;
    carry     = 1'b0;
    carry_inc = 1'b1;
    for (int unsigned k = 0; k < Groups; k++) begin
      group_carry[k]     = carry;
      group_carry_inc[k] = carry_inc;
      carry              = stage2_q.group_gen[k] | (stage2_q.group_prop[k] & carry);
      carry_inc          = stage2_q.group_gen[k] | (stage2_q.group_prop[k] & carry_inc);
    end
  end

  // Carry within each group
  always_comb begin
    for (int unsigned k = 0; k < Groups; k++) begin
      logic carry, carry_inc;
      carry     = group_carry[k];
      carry_inc = group_carry_inc[k];
      for (int unsigned j = k * GroupW; j < (k + 1) * GroupW; j++) begin
        total[j]     = stage2_q.half_sum[j] ^ carry;
        total_inc[j] = stage2_q.half_sum[j] ^ carry_inc;
        carry        = stage2_q.carry_gen[j] | (stage2_q.half_sum[j] & carry);
        carry_inc    = stage2_q.carry_gen[j] | (stage2_q.half_sum[j] & carry_inc);
      end
    end
  end

  assign prod_larger = total[SumW];

  // The sum never leaves the wide field, and the incremented one is read below it only
  logic unused_total;
  assign unused_total = total_inc[SumW];

  // Round the integer part of the conversion, which passes the reduction unchanged
  logic [DataW-1:0] int_part;
  logic int_guard, int_sticky, int_inc;

  assign int_part   = stage2_q.half_sum[SumW-1-:DataW];
  assign int_guard  = stage2_q.half_sum[IntLsb-SigW-1];
  assign int_sticky = |stage2_q.half_sum[IntLsb-SigW-2:0];

  always_comb begin
    int_inc = round_up(stage2_q.carried.rm, stage2_q.sign_prod, int_part[0], int_guard, int_sticky);
  end

  // Limit the normalizing shift at the minimum exponent
  exp_calc_t shift_limit;

  always_comb begin
    shift_limit = stage2_q.exp_top - exp_calc_t'(1);
    if (shift_limit > exp_calc_t'(MaxAlignShift)) begin
      shift_limit = exp_calc_t'(MaxAlignShift);
    end
  end

  always_comb begin
    stage3_d             = '0;
    stage3_d.carried     = stage2_q.carried;
    stage3_d.sub         = stage2_q.sub;
    stage3_d.exp_top     = stage2_q.exp_top;
    stage3_d.shift_limit = shift_limit[ShiftW-1:0];
    stage3_d.is_unsigned = stage2_q.is_unsigned;
    stage3_d.int_mag     = int_part + DataW'(int_inc);

    if (!stage2_q.sub) begin
      stage3_d.mag  = total[SumW-1:0];
      stage3_d.sign = stage2_q.sign_prod;
    end else if (prod_larger) begin
      stage3_d.mag  = total_inc[SumW-1:0];
      stage3_d.sign = stage2_q.sign_prod;
    end else begin
      stage3_d.mag  = ~total[SumW-1:0];
      stage3_d.sign = stage2_q.sign_add;
    end

    // Start the leading-zero count in groups of eight
    for (int unsigned k = 0; k < ZeroGroups; k++) begin
      logic [ZeroGroupW-1:0] group;
      group = padded_mag(stage3_d.mag) [PaddedW-1-k*ZeroGroupW-:ZeroGroupW];
      stage3_d.group_nonzero[k] = |group;
      stage3_d.group_zeros[k] = count_group_zeros(group);
    end
  end

  // ------------------------------------------------------------------
  // Stage 4: normalize, saturate the integer conversion
  // ------------------------------------------------------------------

  stage4_t stage4_d, stage4_q;

  logic [ShiftW-1:0] lead_zeros, norm_shift;
  logic [SumW-1:0] normalized;
  logic norm_full;
  exp_calc_t exp_norm;

  // Finish the leading-zero count at the first group that holds a one
  always_comb begin
    lead_zeros = ShiftW'(SumW);
    for (int k = ZeroGroups - 1; k >= 0; k--) begin
      if (stage3_q.group_nonzero[k]) begin
        lead_zeros = {ZeroGroupIdxW'(k), stage3_q.group_zeros[k]};
      end
    end
  end

  assign exp_norm   = stage3_q.exp_top - exp_calc_t'(lead_zeros);

  // Stop the shift at the minimum exponent for subnormal results
  assign norm_full  = lead_zeros <= stage3_q.shift_limit;
  assign norm_shift = norm_full ? lead_zeros : stage3_q.shift_limit;
  assign normalized = stage3_q.mag << norm_shift;

  // Saturate and sign the integer conversion
  // Magnitudes of 2^32 and up were resolved in stage 1, so an unsigned result never saturates here.
  logic [DataW-1:0] int_result;

  always_comb begin
    if (stage3_q.is_unsigned) begin
      int_result = stage3_q.sign ? '0 : stage3_q.int_mag;
    end else if (stage3_q.sign) begin
      int_result = stage3_q.int_mag > IntMin ? IntMin : -stage3_q.int_mag;
    end else begin
      int_result = stage3_q.int_mag > IntMax ? IntMax : stage3_q.int_mag;
    end
  end

  always_comb begin
    stage4_d               = '0;
    stage4_d.carried       = stage3_q.carried;
    stage4_d.carried.early = stage3_q.carried.src == SRC_F2I ? int_result : stage3_q.carried.early;
    stage4_d.sig           = normalized[SumW-1-:SigW];
    stage4_d.guard         = normalized[AddendLsb-1];
    for (int unsigned k = 0; k < StickyGroups; k++) begin
      stage4_d.sticky[k] = |normalized[k*StickyGroupW+:StickyGroupW];
    end
    stage4_d.exp      = norm_full ? exp_norm[ExpW-1:0] : '0;
    stage4_d.overflow = exp_norm > exp_calc_t'(ExpMaxFinite);
    stage4_d.zero     = stage3_q.group_nonzero == '0;
    stage4_d.sign     = stage3_q.sign;

    // Give an exact zero sum its sign
    if (stage4_d.zero && stage3_q.sub) begin
      stage4_d.sign = stage3_q.carried.rm == RM_RDN;
    end
  end

  // ------------------------------------------------------------------
  // Stage 5: round and select the result
  // ------------------------------------------------------------------

  logic [DataW-1:0] result_d, result_q, fma_result;
  logic [MagW-1:0] rounded;
  logic rnd_inc, ovf_to_inf;

  always_comb begin
    rnd_inc = round_up(stage4_q.carried.rm, stage4_q.sign, stage4_q.sig[0], stage4_q.guard,
                       |stage4_q.sticky);
  end
  assign rounded = {stage4_q.exp, stage4_q.sig[FracW-1:0]} + MagW'(rnd_inc);

  // Choose infinity or the largest finite value on overflow
  always_comb begin
    unique case (stage4_q.carried.rm)
      RM_RTZ:  ovf_to_inf = 1'b0;
      RM_RDN:  ovf_to_inf = stage4_q.sign;
      RM_RUP:  ovf_to_inf = ~stage4_q.sign;
      default: ovf_to_inf = 1'b1;
    endcase
  end

  always_comb begin
    if (stage4_q.zero) begin
      fma_result = {stage4_q.sign, MagW'(0)};
    end else if (stage4_q.overflow && ovf_to_inf) begin
      fma_result = {stage4_q.sign, ExpMax, FracW'(0)};
    end else if (stage4_q.overflow) begin
      fma_result = {stage4_q.sign, ExpMaxFinite, {FracW{1'b1}}};
    end else begin
      fma_result = {stage4_q.sign, rounded};
    end
  end

  // Merge the packed result, which is zero for every binary32 opcode
  logic [DataW-1:0] half_result, dot_result;

  assign result_d = (stage4_q.carried.src == SRC_FMA ? fma_result : stage4_q.carried.early) |
                    half_result;

  // ------------------------------------------------------------------
  // Packed binary16 and dot-product operations
  // ------------------------------------------------------------------

  ksc_fma_half_ops u_half_ops (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .live_i  (live_i),
      .opcode_i(opcode_i),
      .func_i  (func_i),
      .rm_i    (rm_i),
      .neg_a_i (neg_a_i),
      .neg_c_i (neg_c_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .c_i     (c_i),
      .half_o  (half_result),
      .dot_o   (dot_result)
  );

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  logic [Stages-1:0] live_q;
  logic pred_q;

  // Track lanes that carry an active thread
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[Stages-2:0], live_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_q <= stage1_d;
    stage2_q <= stage2_d;
    stage3_q <= stage3_d;
    stage4_q <= stage4_d;
    result_q <= result_d;
    pred_q   <= stage4_q.carried.pred;
  end

  // Drive zero for idle lanes and merge the dot product from its own last register
  assign live_o   = live_q[Stages-1];
  assign result_o = ({DataW{live_o}} & result_q) | dot_result;
  assign pred_o   = live_o & pred_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(LiveKnown_A, live_q)
  `KSC_ASSERT_IF(OpcodeKnown_A, live_i, !$isunknown({opcode_i, rm_i, func_i, neg_a_i, neg_c_i}))
  `KSC_ASSERT_IF(ResultKnown_A, live_o, !$isunknown({result_o, pred_o}))
  `KSC_ASSERT_IF(PredOnlyCompare_A, live_i && opcode_i != OP_FSETP, ##Stages !pred_o)
  `KSC_ASSERT_IF(ExpTopPositive_A, live_q[2] && stage3_q.carried.src == SRC_FMA,
                 stage3_q.exp_top >= 1)
  `KSC_ASSERT_IF(PackedAlone_A, live_q[Stages-2] && half_result != '0,
                 stage4_q.carried.src == SRC_EARLY && stage4_q.carried.early == '0)
  `KSC_ASSERT_IF(DotAlone_A, live_o && dot_result != '0, result_q == '0)
  `KSC_ASSERT_IF(NoSumCarry_A, live_q[1] && stage2_q.carried.src == SRC_FMA && !stage2_q.sub,
                 !total[SumW])

endmodule
