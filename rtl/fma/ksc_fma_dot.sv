// FDOT2 datapath

`include "ksc_assert.svh"

module ksc_fma_dot
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             live_i,
    input  logic [  RmW-1:0] rm_i,
    input  logic             neg_a_i,
    input  logic             neg_c_i,
    input  logic [DataW-1:0] a_i,
    input  logic [DataW-1:0] b_i,
    input  logic [DataW-1:0] c_i,
    output logic [DataW-1:0] result_o
);

  // Register stages
  localparam int unsigned Stages = 5;

  // Binary16 fields
  localparam int unsigned HalfW = 16;
  localparam int unsigned HalfExpW = 5;
  localparam int unsigned HalfFracW = 10;
  localparam int unsigned HalfSigW = HalfFracW + 1;
  localparam int unsigned HalfMagW = HalfW - 1;
  localparam logic [HalfExpW-1:0] HalfExpMax = '1;
  localparam int unsigned HalfProdW = 2 * HalfSigW;

  // Binary32 fields
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned MagW = DataW - 1;
  localparam logic [ExpW-1:0] ExpMax = '1;

  // Sum field, lowest bit first: c below the products, the products from 2^-48 to 2^33 with their
  // sign, two gap bits, c on top, and the sign of the sum
  localparam int unsigned LowW = 26;
  localparam int unsigned ProdFieldW = 82;
  localparam int unsigned GapW = 2;
  localparam int unsigned FieldMagW = LowW + ProdFieldW + GapW + SigW;
  localparam int unsigned FieldW = FieldMagW + 1;
  localparam int unsigned ProdLsb = LowW;

  // Product placement: the lowest product bit moves up by ea + eb - 2
  localparam int unsigned ProdShiftW = 6;
  localparam int unsigned HalfExpSumMin = 2;

  // Alignment shift of c, which at its largest puts all of c below the field
  localparam int unsigned AlignShiftW = 8;
  localparam int unsigned MaxAlignShift = FieldMagW;
  localparam int unsigned AlignW = FieldMagW + SigW;

  // Exponent arithmetic, signed and wide enough for every intermediate
  localparam int unsigned ExpCalcW = 10;
  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  // Weights of the lowest product bit and of field bit 0, as powers of two
  localparam int Bias = 127;
  localparam int ProdLsbWeight = -48;
  localparam int FieldLsbWeight = ProdLsbWeight - int'(LowW);

  // Biased exponent at which the top of c sits at the top of the field (186)
  localparam exp_calc_t CTopExp = exp_calc_t'(Bias + int'(FracW + FieldMagW - SigW) + FieldLsbWeight);

  // Biased exponent at which the lowest bit of c sits at field bit 0
  localparam exp_calc_t CLowExp = CTopExp - exp_calc_t'(FieldMagW - SigW);

  // Carry groups of the stage 3 adder
  localparam int unsigned GroupW = 6;
  localparam int unsigned Groups = (FieldW + GroupW - 1) / GroupW;
  localparam int unsigned AddW = Groups * GroupW;
  localparam int unsigned PrefixLevels = $clog2(Groups);

  // Leading-zero groups of the magnitude, padded at the bottom to whole groups
  localparam int unsigned ZeroGroupW = 8;
  localparam int unsigned ZeroGroupCountW = 3;
  localparam int unsigned ZeroGroups = (FieldMagW + ZeroGroupW - 1) / ZeroGroupW;
  localparam int unsigned PaddedW = ZeroGroups * ZeroGroupW;
  localparam int unsigned LeadW = 8;
  localparam int unsigned ZeroGroupIdxW = LeadW - ZeroGroupCountW;

  // Sticky bits below the guard, kept in groups from stage 4 to stage 5
  localparam int unsigned StickyW = FieldMagW - SigW - 1;
  localparam int unsigned StickyGroupW = 4;
  localparam int unsigned StickyGroups = (StickyW + StickyGroupW - 1) / StickyGroupW;
  localparam int unsigned StickyPadW = StickyGroups * StickyGroupW;

  // Unpacked binary16 element
  typedef struct packed {
    logic                sign;
    logic [HalfExpW-1:0] exp;
    logic [HalfSigW-1:0] sig;
    logic                is_zero;
    logic                is_inf;
    logic                is_nan;
  } half_t;

  // Unpacked binary32 operand
  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [SigW-1:0] sig;
    logic            is_zero;
    logic            is_inf;
    logic            is_nan;
  } single_t;

  typedef struct packed {
    logic [RmW-1:0]             rm;
    logic                       special;
    logic [DataW-1:0]           special_word;
    logic [DataW-1:0]           c_word;
    logic                       c_zero;
    logic                       zeros_agree;
    logic [1:0][HalfProdW-1:0]  prod_sum;
    logic [1:0][HalfProdW-1:0]  prod_carry;
    logic [1:0][ProdShiftW-1:0] prod_shift;
    logic [1:0]                 prod_sign;
    logic                       c_sign;
    logic [SigW-1:0]            c_sig;
    logic [AlignShiftW-1:0]     align_shift;
    logic                       c_sticky;
    exp_calc_t                  exp_top;
  } stage1_t;

  typedef struct packed {
    logic [RmW-1:0]    rm;
    logic              early;
    logic [DataW-1:0]  early_word;
    logic [AddW-1:0]   half_sum;
    logic [AddW-1:0]   carry_gen;
    logic [Groups-1:0] group_gen;
    logic [Groups-1:0] group_prop;
    exp_calc_t         exp_top;
  } stage2_t;

  typedef struct packed {
    logic [RmW-1:0]                             rm;
    logic                                       early;
    logic [DataW-1:0]                           early_word;
    logic [FieldMagW-1:0]                       mag;
    logic [ZeroGroups-1:0]                      group_nonzero;
    logic [ZeroGroups-1:0][ZeroGroupCountW-1:0] group_zeros;
    logic                                       sign;
    exp_calc_t                                  exp_top;
  } stage3_t;

  typedef struct packed {
    logic [RmW-1:0]          rm;
    logic                    early;
    logic [DataW-1:0]        early_word;
    logic [SigW-1:0]         sig;
    logic                    guard;
    logic [StickyGroups-1:0] sticky;
    logic [ExpW-1:0]         exp;
    logic                    zero;
    logic                    sign;
  } stage4_t;

  // Split a binary16 element
  function automatic half_t unpack_half(input logic [HalfW-1:0] word);
    half_t op;
    op.sign = word[HalfW-1];
    op.exp = (word[HalfMagW-1-:HalfExpW] == '0) ? HalfExpW'(1) : word[HalfMagW-1-:HalfExpW];
    op.sig = {word[HalfMagW-1-:HalfExpW] != '0, word[HalfFracW-1:0]};
    op.is_zero = word[HalfMagW-1:0] == '0;
    op.is_inf = (word[HalfMagW-1-:HalfExpW] == HalfExpMax) && (word[HalfFracW-1:0] == '0);
    op.is_nan = (word[HalfMagW-1-:HalfExpW] == HalfExpMax) && (word[HalfFracW-1:0] != '0);
    return op;
  endfunction

  // Split a binary32 word
  function automatic single_t unpack_single(input logic [DataW-1:0] word);
    single_t op;
    op.sign = word[DataW-1];
    op.exp = (word[MagW-1-:ExpW] == '0) ? ExpW'(1) : word[MagW-1-:ExpW];
    op.sig = {word[MagW-1-:ExpW] != '0, word[FracW-1:0]};
    op.is_zero = word[MagW-1:0] == '0;
    op.is_inf = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] == '0);
    op.is_nan = (word[MagW-1-:ExpW] == ExpMax) && (word[FracW-1:0] != '0);
    return op;
  endfunction

  // Decide a round-up from the rounding mode
  function automatic logic increment_needed(input logic [RmW-1:0] rm, input logic sign,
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

  // Pad the magnitude to whole leading-zero groups
  function automatic logic [PaddedW-1:0] pad_to_groups(input logic [FieldMagW-1:0] value);
    return {value, (PaddedW - FieldMagW)'(0)};
  endfunction

  // Count leading zeros of a group
  function automatic logic [ZeroGroupCountW-1:0] group_lead_zeros(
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
  // Stage 1: unpack, specials, partial products, alignment shift of c
  // ------------------------------------------------------------------

  stage1_t stage1_d, stage1_q;

  half_t [1:0] op_a, op_b;
  single_t op_c;

  for (genvar e = 0; e < 2; e++) begin : g_unpack
    assign op_a[e] = unpack_half(a_i[e*HalfW+:HalfW]);
    assign op_b[e] = unpack_half(b_i[e*HalfW+:HalfW]);
  end
  assign op_c = unpack_single(c_i);

  // Sign each product and c
  logic [1:0] prod_sign, prod_zero, prod_inf, prod_invalid;
  logic c_sign;

  for (genvar e = 0; e < 2; e++) begin : g_class
    assign prod_sign[e] = op_a[e].sign ^ op_b[e].sign ^ neg_a_i;
    assign prod_zero[e] = op_a[e].is_zero | op_b[e].is_zero;
    assign prod_inf[e] = op_a[e].is_inf | op_b[e].is_inf;
    assign prod_invalid[e] = (op_a[e].is_inf & op_b[e].is_zero) |
                             (op_a[e].is_zero & op_b[e].is_inf);
  end
  assign c_sign = op_c.sign ^ neg_c_i;

  // Resolve NaNs and infinities
  logic any_nan, inf_pos, inf_neg;
  logic special;
  logic [DataW-1:0] special_word;

  assign any_nan = op_a[0].is_nan | op_a[1].is_nan | op_b[0].is_nan | op_b[1].is_nan | op_c.is_nan;
  assign inf_pos = (prod_inf[0] & ~prod_sign[0]) | (prod_inf[1] & ~prod_sign[1]) |
                   (op_c.is_inf & ~c_sign);
  assign inf_neg = (prod_inf[0] & prod_sign[0]) | (prod_inf[1] & prod_sign[1]) |
                   (op_c.is_inf & c_sign);

  always_comb begin
    special = 1'b1;
    if (any_nan || (prod_invalid != '0) || (inf_pos && inf_neg)) begin
      special_word = CanonicalNan;
    end else if (inf_pos || inf_neg) begin
      special_word = {inf_neg, ExpMax, FracW'(0)};
    end else begin
      special = 1'b0;
      special_word = '0;
    end
  end

  // Reduce the partial products of each element pair to two words
  // Stage 2 adds the two words, which keeps the carry chain off the input path.
  logic [1:0][HalfProdW-1:0] prod_sum, prod_carry;
  logic [1:0][ProdShiftW-1:0] prod_shift;

  for (genvar e = 0; e < 2; e++) begin : g_prod
    logic [HalfSigW-1:0][HalfProdW-1:0] partial;

    for (genvar r = 0; r < HalfSigW; r++) begin : g_partial
      assign partial[r] = HalfProdW'(op_a[e].sig & {HalfSigW{op_b[e].sig[r]}}) << r;
    end

    ksc_csa_tree #(
        .Width(HalfProdW),
        .Rows (HalfSigW)
    ) u_tree (
        .rows_i (partial),
        .sum_o  (prod_sum[e]),
        .carry_o(prod_carry[e])
    );

    assign prod_shift[e] = ProdShiftW'(op_a[e].exp) + ProdShiftW'(op_b[e].exp) -
                           ProdShiftW'(HalfExpSumMin);
  end

  // Find the alignment of c against the field, or put c on top when it lies above the field
  // A c on top leaves the products where they are, below its rounding point, so they act as sticky
  // bits there. Bits of c below the field fold into field bit 0, which lies far enough under the
  // rounding point of any sum whose products are not zero.
  exp_calc_t c_exp, align_diff, exp_top;
  logic [AlignShiftW-1:0] align_shift;

  assign c_exp      = exp_calc_t'(op_c.exp);
  assign align_diff = CTopExp - c_exp;

  always_comb begin
    if (align_diff <= 0) begin
      align_shift = '0;
      exp_top     = c_exp;
    end else begin
      align_shift = (align_diff >= exp_calc_t'(MaxAlignShift)) ? AlignShiftW'(MaxAlignShift) :
                                                                 align_diff[AlignShiftW-1:0];
      exp_top = CTopExp;
    end
  end

  // Collect the bits of c below the field straight from its exponent, in parallel with the shift
  logic [SigW-1:0] c_below;

  for (genvar i = 0; i < SigW; i++) begin : g_below
    assign c_below[i] = op_c.sig[i] && (c_exp < CLowExp - exp_calc_t'(i));
  end


  // Assemble stage 1
  always_comb begin
    stage1_d = '0;
    stage1_d.rm = rm_i;
    stage1_d.special = special;
    stage1_d.special_word = special_word;
    stage1_d.c_word = {c_sign, c_i[MagW-1:0]};
    stage1_d.c_zero = op_c.is_zero;
    stage1_d.zeros_agree  = (prod_zero == 2'b11) && op_c.is_zero &&
                            (prod_sign[0] == prod_sign[1]) && (prod_sign[0] == c_sign);
    stage1_d.prod_sum = prod_sum;
    stage1_d.prod_carry = prod_carry;
    stage1_d.prod_shift = prod_shift;
    stage1_d.prod_sign = prod_sign;
    stage1_d.c_sign = c_sign;
    stage1_d.c_sig = op_c.sig;
    stage1_d.align_shift = align_shift;
    stage1_d.c_sticky = |c_below;
    stage1_d.exp_top = exp_top;
  end

  // ------------------------------------------------------------------
  // Stage 2: finish and place the products, shift c, reduce three terms to two words
  // ------------------------------------------------------------------

  stage2_t stage2_d, stage2_q;

  // Finish each product and place it at the weight of its lowest bit
  logic [1:0][HalfProdW-1:0] prod;
  logic [1:0][FieldW-1:0] placed;

  for (genvar e = 0; e < 2; e++) begin : g_place
    assign prod[e]   = stage1_q.prod_sum[e] + stage1_q.prod_carry[e];
    assign placed[e] = (FieldW'(prod[e]) << ProdLsb) << stage1_q.prod_shift[e];
  end

  // Shift c into the field beside the products
  logic [AlignW-1:0] c_aligned;
  logic [FieldMagW-1:0] c_field;

  assign c_aligned = {stage1_q.c_sig, FieldMagW'(0)} >> stage1_q.align_shift;
  assign c_field   = {c_aligned[AlignW-1-:FieldMagW-1], c_aligned[SigW] | stage1_q.c_sticky};

  // Only the field part of the shifted c is read
  logic unused_aligned;
  assign unused_aligned = ^c_aligned[SigW-1:0];

  // Detect a product sum of exactly zero, which passes c through
  logic prod_sum_zero;

  assign prod_sum_zero = (placed[0] == placed[1]) &&
                         ((stage1_q.prod_sign[0] != stage1_q.prod_sign[1]) || (placed[0] == '0));

  // Complement the negative terms, and add their missing ones less one in a constant row
  // Stage 3 then forms both the sum less one and the sum, and the magnitude of a negative sum is the
  // complement of the first.
  logic [1:0] neg_count;
  logic [FieldW-1:0] const_row;
  logic [3:0][AddW-1:0] rows;

  assign neg_count = 2'(stage1_q.prod_sign[0]) + 2'(stage1_q.prod_sign[1]) + 2'(stage1_q.c_sign);
  assign const_row = (neg_count == '0) ? '1 : FieldW'(neg_count - 2'd1);

  logic [2:0][FieldW-1:0] terms;

  for (genvar e = 0; e < 2; e++) begin : g_row
    assign terms[e] = stage1_q.prod_sign[e] ? ~placed[e] : placed[e];
  end
  assign terms[2] = stage1_q.c_sign ? ~{1'b0, c_field} : {1'b0, c_field};

  for (genvar r = 0; r < 3; r++) begin : g_extend
    assign rows[r] = AddW'(terms[r]);
  end
  assign rows[3] = AddW'(const_row);

  logic [AddW-1:0] sum_word, carry_word;

  ksc_csa_tree #(
      .Width(AddW),
      .Rows (4)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (sum_word),
      .carry_o(carry_word)
  );

  // Form the carry generate and propagate of each group
  logic [Groups-1:0] group_gen, group_prop;

  always_comb begin
    for (int unsigned k = 0; k < Groups; k++) begin
      group_gen[k]  = 1'b0;
      group_prop[k] = 1'b1;
      for (int unsigned j = k * GroupW; j < (k + 1) * GroupW; j++) begin
        group_gen[k] = (sum_word[j] & carry_word[j]) |
                       ((sum_word[j] ^ carry_word[j]) & group_gen[k]);
        group_prop[k] = group_prop[k] & (sum_word[j] ^ carry_word[j]);
      end
    end
  end

  // Pick the early result: a special, c itself, or a zero
  logic [DataW-1:0] early_word;

  always_comb begin
    if (stage1_q.special) begin
      early_word = stage1_q.special_word;
    end else if (!stage1_q.c_zero) begin
      early_word = stage1_q.c_word;
    end else if (stage1_q.zeros_agree) begin
      early_word = {stage1_q.c_sign, MagW'(0)};
    end else begin
      early_word = {stage1_q.rm == RM_RDN, MagW'(0)};
    end
  end

  always_comb begin
    stage2_d            = '0;
    stage2_d.rm         = stage1_q.rm;
    stage2_d.early      = stage1_q.special | prod_sum_zero;
    stage2_d.early_word = early_word;
    stage2_d.half_sum   = sum_word ^ carry_word;
    stage2_d.carry_gen  = sum_word & carry_word;
    stage2_d.group_gen  = group_gen;
    stage2_d.group_prop = group_prop;
    stage2_d.exp_top    = stage1_q.exp_top;
  end

  // ------------------------------------------------------------------
  // Stage 3: add, take the magnitude, start the leading-zero count
  // ------------------------------------------------------------------

  stage3_t stage3_d, stage3_q;

  // Carry across the groups in a parallel prefix
  logic [Groups-1:0] prefix_gen, prefix_prop, group_carry, group_carry_inc;

  always_comb begin
    prefix_gen  = stage2_q.group_gen;
    prefix_prop = stage2_q.group_prop;
    for (int unsigned level = 0; level < PrefixLevels; level++) begin
      for (int k = Groups - 1; k >= int'(1 << level); k--) begin
        prefix_gen[k]  = prefix_gen[k] | (prefix_prop[k] & prefix_gen[k-(1<<level)]);
        prefix_prop[k] = prefix_prop[k] & prefix_prop[k-(1<<level)];
      end
    end
    group_carry[0]     = 1'b0;
    group_carry_inc[0] = 1'b1;
    for (int unsigned k = 1; k < Groups; k++) begin
      group_carry[k]     = prefix_gen[k-1];
      group_carry_inc[k] = prefix_gen[k-1] | prefix_prop[k-1];
    end
  end

  // Carry within each group, for the sum less one and for the sum
  logic [AddW-1:0] total, total_inc;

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

  // Bits above the field only collect carries
  logic unused_total;
  assign unused_total = ^{total[AddW-1:FieldW], total_inc[AddW-1:FieldW], total[FieldW-1]};

  always_comb begin
    stage3_d            = '0;
    stage3_d.rm         = stage2_q.rm;
    stage3_d.early      = stage2_q.early;
    stage3_d.early_word = stage2_q.early_word;
    stage3_d.exp_top    = stage2_q.exp_top;
    stage3_d.sign       = total_inc[FieldW-1];
    stage3_d.mag        = total_inc[FieldW-1] ? ~total[FieldMagW-1:0] : total_inc[FieldMagW-1:0];

    // Start the leading-zero count in groups of eight
    for (int unsigned k = 0; k < ZeroGroups; k++) begin
      logic [ZeroGroupW-1:0] group;
      group = pad_to_groups(stage3_d.mag) [PaddedW-1-k*ZeroGroupW-:ZeroGroupW];
      stage3_d.group_nonzero[k] = |group;
      stage3_d.group_zeros[k] = group_lead_zeros(group);
    end
  end

  // ------------------------------------------------------------------
  // Stage 4: normalize
  // ------------------------------------------------------------------

  stage4_t stage4_d, stage4_q;

  logic [LeadW-1:0] lead_zeros;
  logic [FieldMagW-1:0] normalized;
  exp_calc_t exp_norm;

  // Finish the leading-zero count at the first group that holds a one
  always_comb begin
    lead_zeros = LeadW'(FieldMagW);
    for (int k = ZeroGroups - 1; k >= 0; k--) begin
      if (stage3_q.group_nonzero[k]) begin
        lead_zeros = {ZeroGroupIdxW'(k), stage3_q.group_zeros[k]};
      end
    end
  end

  // Shift the leading one to the top
  // A sum whose products are not zero is at least 2^-49, so it never needs the subnormal range.
  assign exp_norm   = stage3_q.exp_top - exp_calc_t'(lead_zeros);
  assign normalized = stage3_q.mag << lead_zeros;

  logic [StickyPadW-1:0] sticky_bits;
  assign sticky_bits = StickyPadW'(normalized[StickyW-1:0]);

  always_comb begin
    stage4_d            = '0;
    stage4_d.rm         = stage3_q.rm;
    stage4_d.early      = stage3_q.early;
    stage4_d.early_word = stage3_q.early_word;
    stage4_d.sig        = normalized[FieldMagW-1-:SigW];
    stage4_d.guard      = normalized[StickyW];
    for (int unsigned k = 0; k < StickyGroups; k++) begin
      stage4_d.sticky[k] = |sticky_bits[k*StickyGroupW+:StickyGroupW];
    end
    stage4_d.exp  = exp_norm[ExpW-1:0];
    stage4_d.zero = stage3_q.group_nonzero == '0;
    stage4_d.sign = stage3_q.sign;

    // Give an exact zero sum its sign
    if (stage4_d.zero) begin
      stage4_d.sign = stage3_q.rm == RM_RDN;
    end
  end

  // ------------------------------------------------------------------
  // Stage 5: round and select the result
  // ------------------------------------------------------------------

  logic [DataW-1:0] result_d, result_q;
  logic [MagW-1:0] rounded;
  logic rnd_inc;

  // Round the magnitude, which carries into infinity on overflow
  // The exact sum never reaches 2^128, so RTZ and the modes that round toward zero keep the largest
  // finite value, as the overflow rules ask.
  always_comb begin
    rnd_inc = increment_needed(stage4_q.rm, stage4_q.sign, stage4_q.sig[0], stage4_q.guard,
                               |stage4_q.sticky);
  end
  assign rounded = {stage4_q.exp, stage4_q.sig[FracW-1:0]} + MagW'(rnd_inc);

  always_comb begin
    if (stage4_q.early) begin
      result_d = stage4_q.early_word;
    end else if (stage4_q.zero) begin
      result_d = {stage4_q.sign, MagW'(0)};
    end else begin
      result_d = {stage4_q.sign, rounded};
    end
  end

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  logic [Stages-1:0] live_q;

  // Track stages that hold an FDOT2 of an active thread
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
  end

  assign result_o = result_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(LiveKnown_A, live_q)
  `KSC_ASSERT_IF(InputKnown_A, live_i, !$isunknown({rm_i, neg_a_i, neg_c_i, a_i, b_i, c_i}))
  `KSC_ASSERT_IF(RmLegal_A, live_i, rm_i <= RM_RMM)
  `KSC_ASSERT_IF(ResultKnown_A, live_q[Stages-1], !$isunknown(result_o))
  `KSC_ASSERT_IF(
      ProdShiftRange_A, live_q[0] && !stage1_q.special,
      stage1_q.prod_shift[0] <= ProdShiftW'(ProdFieldW - 2 - HalfProdW) && stage1_q.prod_shift[1] <= ProdShiftW'(ProdFieldW - 2 - HalfProdW))
  `KSC_ASSERT_IF(ExpInRange_A, live_q[2] && !stage3_q.early && stage3_q.group_nonzero != '0,
                 exp_norm >= 1 && exp_norm < exp_calc_t'(ExpMax))
  `KSC_ASSERT_IF(NoSubnormalSum_A, live_q[3] && !stage4_q.early && !stage4_q.zero,
                 stage4_q.exp != '0 && stage4_q.sig[SigW-1])

  // Corners of the field
  `KSC_COVER(CAboveField_C, live_q[0] && !stage1_q.special && stage1_q.exp_top > CTopExp)
  `KSC_COVER(CFoldedBelowField_C, live_q[0] && !stage1_q.special && stage1_q.c_sticky)
  `KSC_COVER(CPassedThrough_C, live_q[0] && !stage1_q.special && prod_sum_zero && !stage1_q.c_zero)
  `KSC_COVER(ExactZeroSum_C, live_q[3] && !stage4_q.early && stage4_q.zero)
  `KSC_COVER(RoundedToInfinity_C,
             live_q[3] && !stage4_q.early && !stage4_q.zero && rounded[MagW-1-:ExpW] == ExpMax)

endmodule
