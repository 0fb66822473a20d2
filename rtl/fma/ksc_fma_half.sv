// Binary16 element datapath

`include "ksc_assert.svh"

module ksc_fma_half
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    localparam int unsigned HalfW = 16
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                live_i,
    input  opcode_e             opcode_i,
    input  logic    [  RmW-1:0] rm_i,
    input  logic                neg_a_i,
    input  logic                neg_c_i,
    input  logic    [HalfW-1:0] a_i,
    input  logic    [HalfW-1:0] b_i,
    input  logic    [HalfW-1:0] c_i,
    input  logic    [DataW-1:0] single_i,
    input  logic    [HalfW-1:0] early_i,
    output logic    [HalfW-1:0] result_o
);

  // Register stages inside the element, the lane holding the last one
  localparam int unsigned Stages = 4;

  // Binary16 fields
  localparam int unsigned ExpW = 5;
  localparam int unsigned FracW = 10;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned MagW = HalfW - 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW-1:0] ExpMaxFinite = ExpMax - 1'b1;
  localparam logic [HalfW-1:0] HalfOne = 16'h3C00;

  // Binary32 source of a conversion
  localparam int unsigned SingleExpW = 8;
  localparam int unsigned SingleFracW = 23;
  localparam int unsigned SingleSigW = SingleFracW + 1;
  localparam int unsigned SingleMagW = DataW - 1;
  localparam logic [SingleExpW-1:0] SingleExpMax = '1;

  // Product width
  localparam int unsigned ProdW = 2 * SigW;

  // Sum field: addend on top, two gap bits, product, three low bits
  localparam int unsigned ProdLsb = 3;
  localparam int unsigned SumW = SigW + 2 + ProdW + ProdLsb;
  localparam int unsigned AddendLsb = SumW - SigW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned MaxAlignShift = SumW;

  // The shifter takes a binary32 significand, so a conversion enters where the addend does
  localparam int unsigned AlignW = SumW + SingleSigW;

  // Sum field with one bit above it, which holds the carry out of a subtraction
  localparam int unsigned WideW = SumW + 1;

  // Carry groups of the stage 3 adder
  localparam int unsigned GroupW = 3;
  localparam int unsigned Groups = WideW / GroupW;

  // Leading-zero groups of the magnitude, padded at the bottom to whole groups
  localparam int unsigned ZeroGroupW = 8;
  localparam int unsigned ZeroGroupCountW = 3;
  localparam int unsigned ZeroGroups = (SumW + ZeroGroupW - 1) / ZeroGroupW;
  localparam int unsigned PaddedW = ZeroGroups * ZeroGroupW;
  localparam int unsigned ZeroGroupIdxW = ShiftW - ZeroGroupCountW;

  // Exponent arithmetic, signed and wide enough for every intermediate
  localparam int unsigned ExpCalcW = 10;
  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  // Biased exponent of sum bit SumW-1 is ea + eb - ProdTopOffset
  localparam exp_calc_t ProdTopOffset = 1;

  // Binary32 bias less binary16 bias
  localparam exp_calc_t BiasDiff = 112;

  // Result source at the last stage
  typedef enum logic {
    SRC_EARLY = 1'b0,
    SRC_FMA   = 1'b1
  } src_e;

  // Placement of the addend against the product
  typedef enum logic [1:0] {
    PLACE_MUL    = 2'd0,
    PLACE_ADD    = 2'd1,
    PLACE_FMA    = 2'd2,
    PLACE_NARROW = 2'd3
  } place_e;

  typedef struct packed {
    logic              addend_top;
    logic [ShiftW-1:0] shift;
  } placement_t;

  // Unpacked binary16 operand
  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [SigW-1:0] sig;
    logic            is_zero;
    logic            is_inf;
    logic            is_nan;
  } unpacked_t;

  // Result source, rounding mode and early result, carried to the last stage
  typedef struct packed {
    src_e             src;
    logic [RmW-1:0]   rm;
    logic [HalfW-1:0] early;
  } carried_t;

  typedef struct packed {
    carried_t              carried;
    logic [SigW-1:0]       sig_a;
    logic [SigW-1:0]       sig_b;
    logic [SingleSigW-1:0] shift_sig;
    place_e                place_sel;
    logic [ExpW-1:0]       exp_a;
    logic [ExpW-1:0]       exp_b;
    logic [ExpW-1:0]       exp_c;
    logic [SingleExpW-1:0] exp_single;
    logic                  prod_zero;
    logic                  sign_prod;
    logic                  sign_add;
    logic                  sub;
  } stage1_t;

  typedef struct packed {
    carried_t         carried;
    logic [WideW-1:0] sum_word;
    logic [WideW-1:0] carry_word;
    exp_calc_t        exp_top;
    logic             sign_prod;
    logic             sign_add;
    logic             sub;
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
  } stage3_t;

  typedef struct packed {
    carried_t        carried;
    logic [SigW-1:0] sig;
    logic            guard;
    logic            sticky;
    logic [ExpW-1:0] exp;
    logic            overflow;
    logic            zero;
    logic            sign;
  } stage4_t;

  // Split a binary16 word
  function automatic unpacked_t unpack_half(input logic [HalfW-1:0] word);
    unpacked_t op;
    op.sign = word[HalfW-1];
    op.exp = (word[MagW-1-:ExpW] == '0) ? ExpW'(1) : word[MagW-1-:ExpW];
    op.sig = {word[MagW-1-:ExpW] != '0, word[FracW-1:0]};
    op.is_zero = word[MagW-1:0] == '0;
    op.is_inf = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] == '0);
    op.is_nan = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] != '0);
    return op;
  endfunction

  // Decide a round-up from the rounding mode
  function automatic logic round_up_half(input logic [RmW-1:0] rm, input logic sign,
                                         input logic lsb, input logic guard, input logic sticky);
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
  function automatic placement_t place_half(input exp_calc_t exp_prod, input exp_calc_t exp_add,
                                            input logic prod_zero);
    placement_t chosen;
    exp_calc_t  diff;
    diff = exp_prod - exp_add;
    if (diff <= 0 || prod_zero) begin
      chosen.addend_top = 1'b1;
      chosen.shift      = '0;
    end else if (diff >= exp_calc_t'(MaxAlignShift)) begin
      chosen.addend_top = 1'b0;
      chosen.shift      = ShiftW'(MaxAlignShift);
    end else begin
      chosen.addend_top = 1'b0;
      chosen.shift      = diff[ShiftW-1:0];
    end
    return chosen;
  endfunction

  // Pad the magnitude to whole leading-zero groups
  function automatic logic [PaddedW-1:0] padded_half(input logic [SumW-1:0] value);
    return {value, (PaddedW - SumW)'(0)};
  endfunction

  // Count leading zeros of a group
  function automatic logic [ZeroGroupCountW-1:0] count_zeros_half(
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
  // Stage 1: decode, specials, minimum and maximum, placement
  // ------------------------------------------------------------------

  stage1_t stage1_d, stage1_q;

  logic is_add, is_mul, is_fma, is_min, is_max, is_narrow, is_h2f;
  logic [HalfW-1:0] mul_b, add_c;
  unpacked_t op_a, op_b, op_c, cmp_b;

  // Decode the operation
  assign is_add = opcode_i == OP_HADD2;
  assign is_mul = opcode_i == OP_HMUL2;
  assign is_fma = opcode_i == OP_HFMA2;
  assign is_min = opcode_i == OP_HMIN2;
  assign is_max = opcode_i == OP_HMAX2;
  assign is_narrow = opcode_i == OP_F2H2;
  assign is_h2f = opcode_i == OP_H2F;

  // Map an add onto a * 1.0 + b
  assign mul_b = is_add ? HalfOne : b_i;
  assign add_c = is_add ? b_i : c_i;

  assign op_a = unpack_half(a_i);
  assign op_b = unpack_half(mul_b);
  assign op_c = unpack_half(add_c);
  assign cmp_b = unpack_half(b_i);

  // Minimum and maximum read only the class and sign of b
  logic unused_fields;
  assign unused_fields = ^{op_b.exp, op_c.is_zero, op_c.exp, cmp_b.sig, cmp_b.is_inf};

  // Order a and b with -0 below +0
  logic mag_lt, order_lt;

  assign mag_lt = a_i[MagW-1:0] < b_i[MagW-1:0];

  always_comb begin
    if (op_a.sign != cmp_b.sign) begin
      order_lt = op_a.sign;
    end else if (op_a.sign) begin
      order_lt = a_i[MagW-1:0] > b_i[MagW-1:0];
    end else begin
      order_lt = mag_lt;
    end
  end

  // Pick the minimum or maximum number
  logic [HalfW-1:0] minmax;

  always_comb begin
    if (op_a.is_nan && cmp_b.is_nan) begin
      minmax = CanonicalNanHalf;
    end else if (op_a.is_nan) begin
      minmax = b_i;
    end else if (cmp_b.is_nan) begin
      minmax = a_i;
    end else if (is_min) begin
      minmax = order_lt ? a_i : b_i;
    end else begin
      minmax = order_lt ? b_i : a_i;
    end
  end

  // Resolve special operands of add, multiply and fused multiply-add
  logic sign_prod, prod_inf, prod_invalid, use_add;
  logic [HalfW-1:0] fma_special;
  logic fma_is_special;

  assign use_add      = is_add | is_fma;
  assign sign_prod    = op_a.sign ^ op_b.sign ^ neg_a_i;
  assign prod_inf     = op_a.is_inf | op_b.is_inf;
  assign prod_invalid = (op_a.is_inf & op_b.is_zero) | (op_a.is_zero & op_b.is_inf);

  always_comb begin
    fma_is_special = 1'b1;
    if (op_a.is_nan || op_b.is_nan || (use_add && op_c.is_nan) || prod_invalid) begin
      fma_special = CanonicalNanHalf;
    end else if (prod_inf && use_add && op_c.is_inf && (sign_prod != (op_c.sign ^ neg_c_i))) begin
      fma_special = CanonicalNanHalf;
    end else if (prod_inf) begin
      fma_special = {sign_prod, ExpMax, FracW'(0)};
    end else if (use_add && op_c.is_inf) begin
      fma_special = {op_c.sign ^ neg_c_i, ExpMax, FracW'(0)};
    end else begin
      fma_is_special = 1'b0;
      fma_special = '0;
    end
  end

  // Unpack the binary32 source of a conversion
  logic single_sign, single_inf, single_nan;
  logic [SingleExpW-1:0] single_exp;
  logic [SingleSigW-1:0] single_sig;
  logic [HalfW-1:0] narrow_special;

  assign single_sign = single_i[DataW-1];
  assign single_exp  = (single_i[SingleMagW-1-:SingleExpW] == '0) ? SingleExpW'(1) :
                       single_i[SingleMagW-1-:SingleExpW];
  assign single_sig = {single_i[SingleMagW-1-:SingleExpW] != '0, single_i[SingleFracW-1:0]};
  assign single_inf  = (single_i[SingleMagW-1-:SingleExpW] == SingleExpMax) &&
                       (single_i[SingleFracW-1:0] == '0);
  assign single_nan  = (single_i[SingleMagW-1-:SingleExpW] == SingleExpMax) &&
                       (single_i[SingleFracW-1:0] != '0);

  assign narrow_special = single_nan ? CanonicalNanHalf : {single_sign, ExpMax, FracW'(0)};

  // Assemble stage 1
  always_comb begin
    stage1_d               = '0;
    stage1_d.carried.rm    = rm_i;
    stage1_d.carried.src   = SRC_EARLY;
    stage1_d.carried.early = '0;
    stage1_d.sign_prod     = sign_prod;
    stage1_d.sign_add      = use_add ? op_c.sign ^ neg_c_i : sign_prod;
    stage1_d.sig_a         = op_a.sig;
    stage1_d.sig_b         = op_b.sig;
    stage1_d.shift_sig     = use_add ? {op_c.sig, (SingleSigW - SigW)'(0)} : '0;
    stage1_d.place_sel     = PLACE_MUL;
    stage1_d.exp_a         = op_a.exp;
    stage1_d.exp_b         = cmp_b.exp;
    stage1_d.exp_c         = unpack_half(c_i).exp;
    stage1_d.exp_single    = single_exp;
    stage1_d.prod_zero     = op_a.is_zero || cmp_b.is_zero;

    if (is_add || is_mul || is_fma) begin
      stage1_d.carried.src   = fma_is_special ? SRC_EARLY : SRC_FMA;
      stage1_d.carried.early = fma_special;
      if (is_add) begin
        stage1_d.place_sel = PLACE_ADD;
        stage1_d.prod_zero = op_a.is_zero;
      end else if (is_fma) begin
        stage1_d.place_sel = PLACE_FMA;
      end
    end else if (is_min || is_max) begin
      stage1_d.carried.early = minmax;
    end else if (is_h2f) begin
      stage1_d.carried.early = early_i;
    end else if (is_narrow) begin
      stage1_d.carried.src   = (single_nan || single_inf) ? SRC_EARLY : SRC_FMA;
      stage1_d.carried.early = narrow_special;
      stage1_d.sig_a         = '0;
      stage1_d.sign_prod     = single_sign;
      stage1_d.sign_add      = single_sign;
      stage1_d.shift_sig     = single_sig;
      stage1_d.place_sel     = PLACE_NARROW;
      stage1_d.prod_zero     = 1'b0;
    end

    stage1_d.sub = stage1_d.sign_prod ^ stage1_d.sign_add;
  end

  // ------------------------------------------------------------------
  // Stage 2: product rows and aligned addend reduced to two words
  // ------------------------------------------------------------------

  stage2_t stage2_d, stage2_q;

  // Pick the exponents of the product and the addend, then place the addend
  // Placing in stage 2 keeps the opcode decode and the exponent arithmetic off the late operand inputs.
  exp_calc_t exp_a, exp_b, exp_prod, exp_add, exp_top;
  placement_t placement;

  assign exp_a = exp_calc_t'(stage1_q.exp_a);
  assign exp_b = exp_calc_t'(stage1_q.exp_b);

  always_comb begin
    unique case (stage1_q.place_sel)
      PLACE_ADD: begin
        exp_prod = exp_a + exp_calc_t'(HalfOne[MagW-1-:ExpW]) - ProdTopOffset;
        exp_add  = exp_b;
      end
      PLACE_FMA: begin
        exp_prod = exp_a + exp_b - ProdTopOffset;
        exp_add  = exp_calc_t'(stage1_q.exp_c);
      end
      PLACE_NARROW: begin
        exp_prod = exp_calc_t'(1);
        exp_add  = exp_calc_t'(stage1_q.exp_single) - BiasDiff;
      end
      default: begin
        exp_prod = exp_a + exp_b - ProdTopOffset;
        exp_add  = exp_calc_t'(1);
      end
    endcase
  end

  // A conversion has no product and is placed against exponent 1, below which it is shifted into the
  // subnormal range
  assign placement = place_half(exp_prod, exp_add, stage1_q.prod_zero);
  assign exp_top   = placement.addend_top ? exp_add : exp_prod;

  // Form the product rows in the sum field, then reduce them to two words
  logic [SigW-1:0][WideW-1:0] rows;
  logic [WideW-1:0] prod_sum, prod_carry;

  for (genvar r = 0; r < SigW; r++) begin : g_row
    assign rows[r] = WideW'(stage1_q.sig_a & {SigW{stage1_q.sig_b[r]}}) << (r + ProdLsb);
  end

  ksc_csa_tree #(
      .Width(WideW),
      .Rows (SigW)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  // Shift the addend or the converted significand right
  logic [AlignW-1:0] aligned;
  logic [  SumW-1:0] add_field;
  logic [ WideW-1:0] add_word;

  assign aligned   = {stage1_q.shift_sig, SumW'(0)} >> placement.shift;

  // Fold the dropped addend bits into the lowest bit
  assign add_field = {aligned[AlignW-1-:SumW-1], aligned[SingleSigW] | (|aligned[SingleSigW-1:0])};

  // Complement the addend of a subtraction, whose missing one the adder adds back
  assign add_word  = stage1_q.sub ? {1'b0, ~add_field} : {1'b0, add_field};

  // Reduce product and addend to two words
  logic [WideW-1:0] sum_word, carry_word;

  assign sum_word = prod_sum ^ prod_carry ^ add_word;
  assign carry_word = ((prod_sum & prod_carry) | (prod_sum & add_word) | (prod_carry & add_word)) << 1;

  always_comb begin
    stage2_d            = '0;
    stage2_d.carried    = stage1_q.carried;
    stage2_d.sum_word   = sum_word;
    stage2_d.carry_word = carry_word;
    stage2_d.exp_top    = exp_top;
    stage2_d.sign_prod  = stage1_q.sign_prod;
    stage2_d.sign_add   = stage1_q.sign_add;
    stage2_d.sub        = stage1_q.sub;
  end

  // ------------------------------------------------------------------
  // Stage 3: add or subtract, start the leading-zero count
  // ------------------------------------------------------------------

  stage3_t stage3_d, stage3_q;

  logic [WideW-1:0] total, total_inc;
  logic [Groups-1:0] group_carry, group_carry_inc;
  logic prod_larger;

  // Split the two words into half sums and carry generates
  logic [WideW-1:0] half_sum, carry_gen;

  assign half_sum  = stage2_q.sum_word ^ stage2_q.carry_word;
  assign carry_gen = stage2_q.sum_word & stage2_q.carry_word;

  // Form the carry generate and propagate of each group
  // Synthesis builds a written sum as a ripple adder, so the carry groups are written out. They are
  // formed here and not in stage 2, which holds the placement.
  logic [Groups-1:0] group_gen, group_prop;

  always_comb begin
    for (int unsigned k = 0; k < Groups; k++) begin
      group_gen[k]  = 1'b0;
      group_prop[k] = 1'b1;
      for (int unsigned j = k * GroupW; j < (k + 1) * GroupW; j++) begin
        group_gen[k]  = carry_gen[j] | (half_sum[j] & group_gen[k]);
        group_prop[k] = group_prop[k] & half_sum[j];
      end
    end
  end

  // Carry into each group through a parallel prefix over the groups
  // Each level reads the level below it, so the groups are updated from the top down.
  logic [Groups-1:0] prefix_gen, prefix_prop;

  always_comb begin
    prefix_gen  = group_gen;
    prefix_prop = group_prop;
    for (int unsigned level = 0; (1 << level) < Groups; level++) begin
      for (int k = Groups - 1; k >= (1 << level); k--) begin
        prefix_gen[k]  = prefix_gen[k] | (prefix_prop[k] & prefix_gen[k-(1<<level)]);
        prefix_prop[k] = prefix_prop[k] & prefix_prop[k-(1<<level)];
      end
    end
  end

  assign group_carry     = {prefix_gen[Groups-2:0], 1'b0};
  assign group_carry_inc = {prefix_gen[Groups-2:0] | prefix_prop[Groups-2:0], 1'b1};

  // The carry out of the top group is read from the sum
  logic unused_prefix;
  assign unused_prefix = ^{prefix_gen[Groups-1], prefix_prop[Groups-1]};

  // Carry within each group to get the sum and the sum plus one that completes a subtraction
  // With the addend complemented, the carry out says the product is larger. Otherwise the inverted sum
  // is already the addend minus the product.
  always_comb begin
    for (int unsigned k = 0; k < Groups; k++) begin
      logic carry, carry_inc;
      carry     = group_carry[k];
      carry_inc = group_carry_inc[k];
      for (int unsigned j = k * GroupW; j < (k + 1) * GroupW; j++) begin
        total[j]     = half_sum[j] ^ carry;
        total_inc[j] = half_sum[j] ^ carry_inc;
        carry        = carry_gen[j] | (half_sum[j] & carry);
        carry_inc    = carry_gen[j] | (half_sum[j] & carry_inc);
      end
    end
  end

  assign prod_larger = total[SumW];

  // The incremented sum is read below the carry bit only
  logic unused_total;
  assign unused_total = total_inc[SumW];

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
      group = padded_half(stage3_d.mag) [PaddedW-1-k*ZeroGroupW-:ZeroGroupW];
      stage3_d.group_nonzero[k] = |group;
      stage3_d.group_zeros[k] = count_zeros_half(group);
    end
  end

  // ------------------------------------------------------------------
  // Stage 4: normalize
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

  always_comb begin
    stage4_d          = '0;
    stage4_d.carried  = stage3_q.carried;
    stage4_d.sig      = normalized[SumW-1-:SigW];
    stage4_d.guard    = normalized[AddendLsb-1];
    stage4_d.sticky   = |normalized[AddendLsb-2:0];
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

  logic [HalfW-1:0] fma_result;
  logic [ MagW-1:0] rounded;
  logic rnd_inc, ovf_to_inf;

  always_comb begin
    rnd_inc = round_up_half(stage4_q.carried.rm, stage4_q.sign, stage4_q.sig[0], stage4_q.guard,
                            stage4_q.sticky);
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

  assign result_o = stage4_q.carried.src == SRC_FMA ? fma_result : stage4_q.carried.early;

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  logic [Stages-1:0] live_q;

  // Track stages that carry an active thread, for the checks below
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
  end

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(LiveKnown_A, live_q)
  `KSC_ASSERT_IF(OpcodeKnown_A, live_i, !$isunknown({opcode_i, rm_i, neg_a_i, neg_c_i}))
  `KSC_ASSERT_IF(ResultKnown_A, live_q[Stages-1], !$isunknown(result_o))
  `KSC_ASSERT_IF(ExpTopPositive_A, live_q[2] && stage3_q.carried.src == SRC_FMA,
                 stage3_q.exp_top >= 1)
  `KSC_ASSERT_IF(NoSumCarry_A, live_q[1] && stage2_q.carried.src == SRC_FMA && !stage2_q.sub,
                 !total[SumW])
  `KSC_ASSERT_IF(NarrowNoSubtract_A, live_i && is_narrow, !stage1_d.sub)

endmodule
