// Instruction set edge cases

// Binary32 arithmetic from IEEE 754 and the FP32 rules of the instruction set, on exact wide values
class ksc_isa_fp;
  localparam int WideW = 768;
  localparam int WideLsb = -400;
  localparam word_t QuietNan = 32'h7FC0_0000;

  typedef bit [WideW-1:0] wide_t;

  // Operand class, magnitude scaled by 2^-WideLsb
  typedef enum {
    FP_ZERO,
    FP_FINITE,
    FP_INF,
    FP_NAN
  } fp_class_e;

  typedef struct {
    bit        sign;
    fp_class_e cls;
    bit [23:0] mant;
    int        exp;
  } fp_value_t;

  static function fp_value_t split(word_t x);
    fp_value_t v;
    int biased = int'(x[30:23]);
    v.sign = x[31];
    v.mant = '0;
    v.exp  = 0;
    if (biased == 255) v.cls = x[22:0] != 0 ? FP_NAN : FP_INF;
    else if (biased == 0 && x[22:0] == 0) v.cls = FP_ZERO;
    else begin
      v.cls  = FP_FINITE;
      v.mant = biased == 0 ? {1'b0, x[22:0]} : {1'b1, x[22:0]};
      v.exp  = biased == 0 ? -149 : biased - 150;
    end
    return v;
  endfunction

  static function wide_t scale(bit [63:0] mant, int exp);
    return wide_t'(mant) << (exp - WideLsb);
  endfunction

  static function bit is_nan(word_t x);
    return x[30:23] == 8'hFF && x[22:0] != 0;
  endfunction

  static function word_t overflow(bit sign, int rm);
    case (rm)
      RM_RTZ:  return {sign, 31'h7F7F_FFFF};
      RM_RDN:  return sign ? 32'hFF80_0000 : 32'h7F7F_FFFF;
      RM_RUP:  return sign ? 32'hFF7F_FFFF : 32'h7F80_0000;
      default: return {sign, 31'h7F80_0000};
    endcase
  endfunction

  // Decide the increment of a truncated magnitude
  static function bit round_up(int rm, bit sign, bit lsb, wide_t rem, wide_t half);
    case (rm)
      RM_RNE:  return rem > half || (rem == half && lsb);
      RM_RTZ:  return 0;
      RM_RDN:  return sign && rem != 0;
      RM_RUP:  return !sign && rem != 0;
      default: return rem >= half;
    endcase
  endfunction

  // Round sign * m * 2^WideLsb, m nonzero, to binary32
  static function word_t round(bit sign, wide_t m, int rm);
    int    top = -1;
    int    lsb_exp;
    int    cut;
    int    biased;
    wide_t sig;
    wide_t rem;
    wide_t half;
    for (int i = WideW - 1; i >= 0; i--) begin
      if (m[i]) begin
        top = i;
        break;
      end
    end
    if (top < 0) return {sign, 31'h0};
    lsb_exp = top + WideLsb;
    lsb_exp = (lsb_exp < -126 ? -126 : lsb_exp) - 23;
    cut = lsb_exp - WideLsb;
    sig = m >> cut;
    rem = m & ((wide_t'(1) << cut) - 1);
    half = wide_t'(1) << (cut - 1);
    if (round_up(rm, sign, sig[0], rem, half)) sig += 1;
    if (sig[24]) begin
      sig >>= 1;
      lsb_exp++;
    end
    if (!sig[23]) return {sign, 8'h00, sig[22:0]};
    biased = lsb_exp + 150;
    if (biased >= 255) return overflow(sign, rm);
    return {sign, biased[7:0], sig[22:0]};
  endfunction

  // Add two signed terms, each zero, finite or infinite
  static function word_t add_terms(bit s1, fp_class_e c1, wide_t m1, bit s2, fp_class_e c2,
                                   wide_t m2, int rm);
    if (c1 == FP_INF && c2 == FP_INF) return s1 == s2 ? {s1, 31'h7F80_0000} : QuietNan;
    if (c1 == FP_INF) return {s1, 31'h7F80_0000};
    if (c2 == FP_INF) return {s2, 31'h7F80_0000};
    if (s1 == s2) begin
      if (m1 == 0 && m2 == 0) return {s1, 31'h0};
      return round(s1, m1 + m2, rm);
    end
    if (m1 > m2) return round(s1, m1 - m2, rm);
    if (m2 > m1) return round(s2, m2 - m1, rm);
    return rm == RM_RDN ? 32'h8000_0000 : 32'h0000_0000;
  endfunction

  static function word_t fadd(word_t a, word_t b, bit neg_a, bit neg_b, int rm);
    fp_value_t va = split(a);
    fp_value_t vb = split(b);
    if (va.cls == FP_NAN || vb.cls == FP_NAN) return QuietNan;
    return add_terms(
        va.sign ^ neg_a,
        va.cls,
        scale(
            va.mant, va.exp
        ),
        vb.sign ^ neg_b,
        vb.cls,
        scale(
            vb.mant, vb.exp
        ),
        rm
    );
  endfunction

  static function word_t ffma(word_t a, word_t b, word_t c, bit neg_p, bit neg_c, int rm);
    fp_value_t va = split(a);
    fp_value_t vb = split(b);
    fp_value_t vc = split(c);
    fp_class_e cp;
    bit        sp = va.sign ^ vb.sign ^ neg_p;
    if (va.cls == FP_NAN || vb.cls == FP_NAN || vc.cls == FP_NAN) return QuietNan;
    if ((va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF))
      return QuietNan;
    if (va.cls == FP_INF || vb.cls == FP_INF) cp = FP_INF;
    else if (va.cls == FP_ZERO || vb.cls == FP_ZERO) cp = FP_ZERO;
    else cp = FP_FINITE;
    return add_terms(
        sp,
        cp,
        scale(
            64'(va.mant) * 64'(vb.mant), va.exp + vb.exp
        ),
        vc.sign ^ neg_c,
        vc.cls,
        scale(
            vc.mant, vc.exp
        ),
        rm
    );
  endfunction

  static function word_t fmul(word_t a, word_t b, bit neg, int rm);
    fp_value_t va = split(a);
    fp_value_t vb = split(b);
    bit        sp = va.sign ^ vb.sign ^ neg;
    if (va.cls == FP_NAN || vb.cls == FP_NAN) return QuietNan;
    if ((va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF))
      return QuietNan;
    if (va.cls == FP_INF || vb.cls == FP_INF) return {sp, 31'h7F80_0000};
    if (va.cls == FP_ZERO || vb.cls == FP_ZERO) return {sp, 31'h0};
    return round(sp, scale(64'(va.mant) * 64'(vb.mant), va.exp + vb.exp), rm);
  endfunction

  // Give -1, 0 or 1 for two values that are not NaN, with zeros equal
  static function int order(word_t a, word_t b);
    fp_value_t va = split(a);
    fp_value_t vb = split(b);
    wide_t     ma = va.cls == FP_INF ? '1 : scale(va.mant, va.exp);
    wide_t     mb = vb.cls == FP_INF ? '1 : scale(vb.mant, vb.exp);
    if (va.cls == FP_ZERO && vb.cls == FP_ZERO) return 0;
    if (va.cls == FP_ZERO) return vb.sign ? 1 : -1;
    if (vb.cls == FP_ZERO) return va.sign ? -1 : 1;
    if (va.sign != vb.sign) return va.sign ? -1 : 1;
    if (ma == mb) return 0;
    return ((ma < mb) ^ va.sign) ? -1 : 1;
  endfunction

  static function word_t minmax(word_t a, word_t b, bit want_max);
    int rank;
    if (is_nan(a) && is_nan(b)) return QuietNan;
    if (is_nan(a)) return b;
    if (is_nan(b)) return a;
    rank = order(a, b);

    // Place -0 below +0
    if (rank == 0) rank = a[31] == b[31] ? 0 : (a[31] ? -1 : 1);
    if (want_max) return rank >= 0 ? a : b;
    return rank <= 0 ? a : b;
  endfunction

  static function bit compare(word_t a, word_t b, int cond);
    bit unordered = is_nan(a) || is_nan(b);
    int rank;
    if (cond == 6) return !unordered;
    if (cond == 7) return unordered;
    if (unordered) return cond == 1;
    rank = order(a, b);
    case (cond)
      0: return rank == 0;
      1: return rank != 0;
      2: return rank < 0;
      3: return rank <= 0;
      4: return rank > 0;
      default: return rank >= 0;
    endcase
  endfunction

  static function word_t f2i(word_t a, bit is_unsigned, int rm);
    fp_value_t v = split(a);
    word_t     high = is_unsigned ? 32'hFFFF_FFFF : 32'h7FFF_FFFF;
    word_t     low = is_unsigned ? 32'h0000_0000 : 32'h8000_0000;
    wide_t     m;
    wide_t     whole;
    longint    value;
    if (v.cls == FP_NAN) return high;
    if (v.cls == FP_INF) return v.sign ? low : high;
    if (v.cls == FP_ZERO) return 0;
    m = scale(v.mant, v.exp);
    whole = m >> (-WideLsb);
    if (round_up(
            rm, v.sign, whole[0], m & ((wide_t'(1) << (-WideLsb)) - 1), wide_t'(1) << (-WideLsb - 1)
        ))
      whole += 1;
    if (whole > wide_t'(64'h1_0000_0000)) return v.sign ? low : high;
    value = v.sign ? -longint'(whole[40:0]) : longint'(whole[40:0]);
    if (is_unsigned) begin
      if (value < 0) return low;
      if (value > 64'hFFFF_FFFF) return high;
      return word_t'(value);
    end
    if (value < -64'sd2147483648) return low;
    if (value > 64'sd2147483647) return high;
    return word_t'(value);
  endfunction

  static function word_t i2f(word_t a, bit is_unsigned, int rm);
    bit        sign = !is_unsigned && a[31];
    bit [63:0] magnitude = sign ? 64'h1_0000_0000 - 64'(a) : 64'(a);
    if (magnitude == 0) return 32'h0;
    return round(sign, scale(magnitude, 0), rm);
  endfunction
endclass

// Binary16 elements, FDOT2 and IDP4 from the packed FP16 rules of the instruction set
class ksc_isa_half extends ksc_isa_fp;
  localparam bit [15:0] QuietNanHalf = 16'h7E00;

  typedef bit [15:0] half_t;

  static function fp_value_t split16(half_t x);
    fp_value_t v;
    int biased = int'(x[14:10]);
    v.sign = x[15];
    v.mant = '0;
    v.exp  = 0;
    if (biased == 31) v.cls = x[9:0] != 0 ? FP_NAN : FP_INF;
    else if (biased == 0 && x[9:0] == 0) v.cls = FP_ZERO;
    else begin
      v.cls  = FP_FINITE;
      v.mant = biased == 0 ? {14'h0, x[9:0]} : {13'h0, 1'b1, x[9:0]};
      v.exp  = biased == 0 ? -24 : biased - 25;
    end
    return v;
  endfunction

  static function bit is_nan16(half_t x);
    return x[14:10] == 5'h1F && x[9:0] != 0;
  endfunction

  static function half_t overflow16(bit sign, int rm);
    case (rm)
      RM_RTZ:  return {sign, 15'h7BFF};
      RM_RDN:  return sign ? 16'hFC00 : 16'h7BFF;
      RM_RUP:  return sign ? 16'hFBFF : 16'h7C00;
      default: return {sign, 15'h7C00};
    endcase
  endfunction

  // Round sign * m * 2^WideLsb to binary16
  static function half_t round16(bit sign, wide_t m, int rm);
    int    top = -1;
    int    lsb_exp;
    int    cut;
    int    biased;
    wide_t sig;
    wide_t rem;
    wide_t half;
    for (int i = WideW - 1; i >= 0; i--) begin
      if (m[i]) begin
        top = i;
        break;
      end
    end
    if (top < 0) return {sign, 15'h0};
    lsb_exp = top + WideLsb;
    lsb_exp = (lsb_exp < -14 ? -14 : lsb_exp) - 10;
    cut = lsb_exp - WideLsb;
    sig = m >> cut;
    rem = m & ((wide_t'(1) << cut) - 1);
    half = wide_t'(1) << (cut - 1);
    if (round_up(rm, sign, sig[0], rem, half)) sig += 1;
    if (sig[11]) begin
      sig >>= 1;
      lsb_exp++;
    end
    if (!sig[10]) return {sign, 5'h00, sig[9:0]};
    biased = lsb_exp + 25;
    if (biased >= 31) return overflow16(sign, rm);
    return {sign, biased[4:0], sig[9:0]};
  endfunction

  // Add two signed terms, each zero, finite or infinite, into binary16
  static function half_t add16(bit s1, fp_class_e c1, wide_t m1, bit s2, fp_class_e c2, wide_t m2,
                               int rm);
    if (c1 == FP_INF && c2 == FP_INF) return s1 == s2 ? {s1, 15'h7C00} : QuietNanHalf;
    if (c1 == FP_INF) return {s1, 15'h7C00};
    if (c2 == FP_INF) return {s2, 15'h7C00};
    if (s1 == s2) begin
      if (m1 == 0 && m2 == 0) return {s1, 15'h0};
      return round16(s1, m1 + m2, rm);
    end
    if (m1 > m2) return round16(s1, m1 - m2, rm);
    if (m2 > m1) return round16(s2, m2 - m1, rm);
    return rm == RM_RDN ? 16'h8000 : 16'h0000;
  endfunction

  static function half_t hadd(half_t a, half_t b, bit neg_a, bit neg_b, int rm);
    fp_value_t va = split16(a);
    fp_value_t vb = split16(b);
    if (va.cls == FP_NAN || vb.cls == FP_NAN) return QuietNanHalf;
    return add16(va.sign ^ neg_a, va.cls, scale(va.mant, va.exp), vb.sign ^ neg_b, vb.cls, scale(
                 vb.mant, vb.exp), rm);
  endfunction

  static function half_t hmul(half_t a, half_t b, bit neg, int rm);
    fp_value_t va = split16(a);
    fp_value_t vb = split16(b);
    bit        sp = va.sign ^ vb.sign ^ neg;
    if (va.cls == FP_NAN || vb.cls == FP_NAN) return QuietNanHalf;
    if ((va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF))
      return QuietNanHalf;
    if (va.cls == FP_INF || vb.cls == FP_INF) return {sp, 15'h7C00};
    if (va.cls == FP_ZERO || vb.cls == FP_ZERO) return {sp, 15'h0};
    return round16(sp, scale(64'(va.mant) * 64'(vb.mant), va.exp + vb.exp), rm);
  endfunction

  static function half_t hfma(half_t a, half_t b, half_t c, bit neg_p, bit neg_c, int rm);
    fp_value_t va = split16(a);
    fp_value_t vb = split16(b);
    fp_value_t vc = split16(c);
    fp_class_e cp;
    bit        sp = va.sign ^ vb.sign ^ neg_p;
    if (va.cls == FP_NAN || vb.cls == FP_NAN || vc.cls == FP_NAN) return QuietNanHalf;
    if ((va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF))
      return QuietNanHalf;
    if (va.cls == FP_INF || vb.cls == FP_INF) cp = FP_INF;
    else if (va.cls == FP_ZERO || vb.cls == FP_ZERO) cp = FP_ZERO;
    else cp = FP_FINITE;
    return add16(sp, cp, scale(64'(va.mant) * 64'(vb.mant), va.exp + vb.exp), vc.sign ^ neg_c,
                 vc.cls, scale(vc.mant, vc.exp), rm);
  endfunction

  // Give -1, 0 or 1 for two elements that are not NaN, with zeros equal
  static function int order16(half_t a, half_t b);
    fp_value_t va = split16(a);
    fp_value_t vb = split16(b);
    wide_t     ma = va.cls == FP_INF ? '1 : scale(va.mant, va.exp);
    wide_t     mb = vb.cls == FP_INF ? '1 : scale(vb.mant, vb.exp);
    if (va.cls == FP_ZERO && vb.cls == FP_ZERO) return 0;
    if (va.cls == FP_ZERO) return vb.sign ? 1 : -1;
    if (vb.cls == FP_ZERO) return va.sign ? -1 : 1;
    if (va.sign != vb.sign) return va.sign ? -1 : 1;
    if (ma == mb) return 0;
    return ((ma < mb) ^ va.sign) ? -1 : 1;
  endfunction

  static function half_t hminmax(half_t a, half_t b, bit want_max);
    int rank;
    if (is_nan16(a) && is_nan16(b)) return QuietNanHalf;
    if (is_nan16(a)) return b;
    if (is_nan16(b)) return a;
    rank = order16(a, b);

    // Place -0 below +0
    if (rank == 0) rank = a[15] == b[15] ? 0 : (a[15] ? -1 : 1);
    if (want_max) return rank >= 0 ? a : b;
    return rank <= 0 ? a : b;
  endfunction

  static function half_t f2h(word_t a, int rm);
    fp_value_t v = split(a);
    if (v.cls == FP_NAN) return QuietNanHalf;
    if (v.cls == FP_INF) return {v.sign, 15'h7C00};
    if (v.cls == FP_ZERO) return {v.sign, 15'h0};
    return round16(v.sign, scale(v.mant, v.exp), rm);
  endfunction

  static function word_t h2f(half_t a);
    fp_value_t v = split16(a);
    if (v.cls == FP_NAN) return QuietNan;
    if (v.cls == FP_INF) return {v.sign, 31'h7F80_0000};
    if (v.cls == FP_ZERO) return {v.sign, 31'h0};
    return round(v.sign, scale(v.mant, v.exp), RM_RNE);
  endfunction

  // Add a signed magnitude into a running signed sum
  static function void accumulate(inout bit sign, inout wide_t mag, input bit term_sign,
                                  input wide_t term);
    if (sign == term_sign) mag += term;
    else if (term > mag) begin
      sign = term_sign;
      mag  = term - mag;
    end else mag -= term;
  endfunction

  // The first matching row of the dot-product table, then the exact sum rounded once
  static function word_t fdot2(word_t a, word_t b, word_t c, bit neg_p, bit neg_c, int rm);
    fp_value_t va[2];
    fp_value_t vb[2];
    fp_value_t vc = split(c);
    bit        term_sign[3];
    fp_class_e term_cls[3];
    wide_t     term[3];
    bit        any_pos_inf = 0;
    bit        any_neg_inf = 0;
    bit        sum_sign;
    wide_t     sum;
    for (int e = 0; e < 2; e++) begin
      va[e] = split16(a[16*e+:16]);
      vb[e] = split16(b[16*e+:16]);
    end

    // NaN operands and infinity times zero
    if (va[0].cls == FP_NAN || va[1].cls == FP_NAN || vb[0].cls == FP_NAN ||
        vb[1].cls == FP_NAN || vc.cls == FP_NAN)
      return QuietNan;
    for (int e = 0; e < 2; e++) begin
      if ((va[e].cls == FP_INF && vb[e].cls == FP_ZERO) ||
          (va[e].cls == FP_ZERO && vb[e].cls == FP_INF))
        return QuietNan;
    end

    // Signed terms p0, p1 and c'
    for (int e = 0; e < 2; e++) begin
      term_sign[e] = va[e].sign ^ vb[e].sign ^ neg_p;
      if (va[e].cls == FP_INF || vb[e].cls == FP_INF) term_cls[e] = FP_INF;
      else if (va[e].cls == FP_ZERO || vb[e].cls == FP_ZERO) term_cls[e] = FP_ZERO;
      else term_cls[e] = FP_FINITE;
      term[e] = term_cls[e] == FP_FINITE ?
          scale(64'(va[e].mant) * 64'(vb[e].mant), va[e].exp + vb[e].exp) : '0;
    end
    term_sign[2] = vc.sign ^ neg_c;
    term_cls[2]  = vc.cls;
    term[2]      = vc.cls == FP_FINITE ? scale(vc.mant, vc.exp) : '0;

    // Infinities
    for (int t = 0; t < 3; t++) begin
      if (term_cls[t] == FP_INF) begin
        if (term_sign[t]) any_neg_inf = 1;
        else any_pos_inf = 1;
      end
    end
    if (any_pos_inf && any_neg_inf) return QuietNan;
    if (any_pos_inf) return 32'h7F80_0000;
    if (any_neg_inf) return 32'hFF80_0000;

    // Products that cancel pass c' through
    sum_sign = term_sign[0];
    sum = term[0];
    accumulate(sum_sign, sum, term_sign[1], term[1]);
    if (sum == 0 && term_cls[2] != FP_ZERO) return {term_sign[2], c[30:0]};

    // Zero sums
    if (term_cls[0] == FP_ZERO && term_cls[1] == FP_ZERO && term_cls[2] == FP_ZERO &&
        term_sign[0] == term_sign[1] && term_sign[1] == term_sign[2])
      return {term_sign[0], 31'h0};
    accumulate(sum_sign, sum, term_sign[2], term[2]);
    if (sum == 0) return rm == RM_RDN ? 32'h8000_0000 : 32'h0000_0000;
    return round(sum_sign, sum, rm);
  endfunction

  static function word_t idp4(word_t a, word_t b, word_t c, bit a_unsigned, bit b_unsigned);
    word_t sum = c;
    for (int i = 0; i < 4; i++) begin
      int x = a_unsigned ? int'(a[8*i+:8]) : int'($signed(a[8*i+:8]));
      int y = b_unsigned ? int'(b[8*i+:8]) : int'($signed(b[8*i+:8]));
      sum += word_t'(x * y);
    end
    return sum;
  endfunction
endclass

// One thread's state, and the effect of one instruction on it as the instruction set gives it
class ksc_isa_spec;
  word_t regs[64];
  bit    preds[4];
  int    lane;
  int    slot;
  int    part;
  int    cta;
  word_t arg;
  int    launch_id;

  static function bit allows_imm(bit [5:0] op);
    return op inside {[6'h01 : 6'h04], [6'h06 : 6'h0E]};
  endfunction

  function bit int_compare(word_t a, word_t b, int cond, bit is_signed);
    bit less = is_signed ? $signed(a) < $signed(b) : a < b;
    case (cond)
      0: return a == b;
      1: return a != b;
      2: return less;
      3: return less || a == b;
      4: return !less && a != b;
      default: return !less;
    endcase
  endfunction

  // Execute one legal instruction on this thread
  function void execute(inst_word_t inst);
    bit    [ 5:0] op = inst[63:58];
    bit    [ 5:0] rd = inst[53:48];
    bit    [ 5:0] ra = inst[47:42];
    bit    [ 5:0] rb = inst[41:36];
    bit    [ 2:0] func = inst[34:32];
    word_t        imm = inst[31:0];
    bit    [ 5:0] rc = inst[31:26];
    int           rm = int'(inst[25:23]);
    bit           neg_a = inst[22];
    bit           neg_c = inst[21];
    word_t        a = regs[ra];
    word_t        b = inst[35] && allows_imm(op) ? imm : regs[rb];
    word_t        c = regs[rc];
    bit    [63:0] wide;
    bit           pa;
    bit           pb;

    // Apply the guard
    if (inst[57] && !(preds[inst[55:54]] ^ inst[56])) return;

    case (op)
      6'h01: regs[rd] = a + b;
      6'h02: regs[rd] = a - b;
      6'h03: regs[rd] = a * b;
      6'h04: begin
        wide = func[0] ? {32'h0, a} * {32'h0, b} :
            64'($signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b}));
        regs[rd] = wide[63:32];
      end
      6'h05: regs[rd] = a * b + c;
      6'h06:
      case (func[1:0])
        2'd0: regs[rd] = a & b;
        2'd1: regs[rd] = a | b;
        2'd2: regs[rd] = a ^ b;
        default: regs[rd] = a & ~b;
      endcase
      6'h07: regs[rd] = a << b[4:0];
      6'h08: regs[rd] = func[0] ? word_t'($signed(a) >>> b[4:0]) : a >> b[4:0];
      6'h09: regs[rd] = (func[0] ? a < b : $signed(a) < $signed(b)) ? a : b;
      6'h0A: regs[rd] = (func[0] ? a > b : $signed(a) > $signed(b)) ? a : b;
      6'h0B: regs[rd] = (preds[func[1:0]] ^ func[2]) ? a : b;
      6'h0C: regs[rd] = b;
      6'h0D: preds[rd[1:0]] = int_compare(a, b, func, 1);
      6'h0E: preds[rd[1:0]] = int_compare(a, b, func, 0);
      6'h0F:
      case (func)
        3'd0: regs[rd] = word_t'(lane);
        3'd1: regs[rd] = word_t'(slot);
        3'd2: regs[rd] = word_t'(cta);
        3'd3: regs[rd] = arg;
        3'd4: regs[rd] = word_t'(part);
        default: regs[rd] = word_t'(launch_id);
      endcase
      6'h10: begin
        pa = preds[ra[1:0]] ^ neg_a;
        pb = preds[rb[1:0]] ^ neg_c;
        case (func)
          3'd0: preds[rd[1:0]] = pa & pb;
          3'd1: preds[rd[1:0]] = pa | pb;
          default: preds[rd[1:0]] = pa ^ pb;
        endcase
      end
      6'h20: regs[rd] = ksc_isa_fp::fadd(a, b, neg_a, neg_c, rm);
      6'h21: regs[rd] = ksc_isa_fp::fmul(a, b, neg_a, rm);
      6'h22: regs[rd] = ksc_isa_fp::ffma(a, b, c, neg_a, neg_c, rm);
      6'h23: regs[rd] = ksc_isa_fp::minmax(a, b, 0);
      6'h24: regs[rd] = ksc_isa_fp::minmax(a, b, 1);
      6'h25: preds[rd[1:0]] = ksc_isa_fp::compare(a, b, func);
      6'h26: regs[rd] = ksc_isa_fp::f2i(a, func[0], rm);
      6'h27: regs[rd] = ksc_isa_fp::i2f(a, func[0], rm);
      6'h11: regs[rd] = ksc_isa_half::idp4(a, b, c, func[0], func[1]);
      6'h28: begin
        regs[rd][15:0]  = ksc_isa_half::hadd(a[15:0], b[15:0], neg_a, neg_c, rm);
        regs[rd][31:16] = ksc_isa_half::hadd(a[31:16], b[31:16], neg_a, neg_c, rm);
      end
      6'h29: begin
        regs[rd][15:0]  = ksc_isa_half::hmul(a[15:0], b[15:0], neg_a, rm);
        regs[rd][31:16] = ksc_isa_half::hmul(a[31:16], b[31:16], neg_a, rm);
      end
      6'h2A: begin
        regs[rd][15:0]  = ksc_isa_half::hfma(a[15:0], b[15:0], c[15:0], neg_a, neg_c, rm);
        regs[rd][31:16] = ksc_isa_half::hfma(a[31:16], b[31:16], c[31:16], neg_a, neg_c, rm);
      end
      6'h2B, 6'h2C: begin
        regs[rd][15:0]  = ksc_isa_half::hminmax(a[15:0], b[15:0], op == 6'h2C);
        regs[rd][31:16] = ksc_isa_half::hminmax(a[31:16], b[31:16], op == 6'h2C);
      end
      6'h2D: regs[rd] = {ksc_isa_half::f2h(b, rm), ksc_isa_half::f2h(a, rm)};
      6'h2E: regs[rd] = ksc_isa_half::h2f(func[0] ? a[31:16] : a[15:0]);
      6'h2F: regs[rd] = ksc_isa_half::fdot2(a, b, c, neg_a, neg_c, rm);
      default: ;
    endcase
  endfunction
endclass

// Every instruction on chosen operands, traps, memory forms and divergence rules, each checked
// against a value worked out from the instruction set
class ksc_isa_edges_test extends ksc_corner_test;
  localparam word_t TableA = 32'h0000;
  localparam word_t TableB = 32'h0080;
  localparam word_t TableC = 32'h0100;
  localparam word_t RowBase = 32'h1000;
  localparam word_t RowStep = 32'h80;
  localparam word_t Untouched = 32'h5EED_0000;
  localparam word_t Before = 32'h600D_0000;
  localparam word_t After = 32'hBAD0_0000;
  localparam word_t DataBase = 32'h3000_0000;
  localparam int OperandA = 4;
  localparam int OperandB = 5;
  localparam int OperandC = 6;
  localparam int Result = 7;
  localparam int PredBits = 8;
  localparam int AluRegs = 16;

  // One result row of the operation kernel
  typedef struct {
    string      name;
    inst_word_t inst;
    bit         reads_preds;
    bit         writes_pred;
    bit         preset;
  } row_t;

  // One word that a kernel must leave in memory
  typedef struct {
    bit    shared;
    int    part;
    word_t addr;
    word_t want;
    string what;
  } word_check_t;

  // One launch and the completion the instruction set gives it
  typedef struct {
    ksc_launch_item item;
    trap_cause_e    cause;
    word_t          pc;
    bit             open;
    string          what;
  } done_check_t;

  // Operands of one operation kernel
  typedef struct {
    ksc_launch_item item;
    string          what;
    word_t          a[WarpSize];
    word_t          b[WarpSize];
    word_t          c[WarpSize];
  } vector_set_t;

  row_t           rows                   [$];
  word_check_t    words                  [$];
  done_check_t    dones                  [$];
  vector_set_t    sets                   [$];
  done_t          seen_done[int];
  ksc_launch_item queued                 [$];
  int             kernel_count;
  int unsigned    word_checks;
  int unsigned    rtl_wrong;
  int unsigned    model_wrong;
  int unsigned    done_checked;
  int unsigned    rtl_by_group[string];
  int unsigned    model_by_group[string];
  string          mode;

  function new(ksc_env env, string name);
    super.new(name, env);
    mode = name;
    env.memory.latency_max = 40;
  endfunction

  virtual task configure();
    env.enable(0);
    env.enable(1);
  endtask

  // Note every completion at the port
  task watch_done();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1)
        seen_done[env.vif.done.launch_id] = env.vif.done;
    end
  endtask

  // Put one word into the memory of the core and of the model
  function void preload(bit shared, int part, word_t addr, word_t data);
    env.mem.write(shared, part, addr, data);
    env.model_mem.write(shared, part, addr, data);
  endfunction

  function ksc_kernel new_kernel(string name);
    ksc_kernel k = new(name, 32'h0C00_0000 + 32'h0001_0000 * kernel_count);
    return k;
  endfunction

  function word_t data_base(int index);
    return DataBase + 32'h0001_0000 * index;
  endfunction

  // Launch a kernel on its own data slice
  function ksc_launch_item place_launch(ksc_kernel k, int part, int regs, mask_t mask = '1);
    ksc_launch_item item = env.make_launch(k, part, regs, mask, data_base(kernel_count));
    item.launch.cta = kernel_count % 6;
    kernel_count++;
    rsb.launched_by_part[part]++;
    queued.push_back(item);
    return item;
  endfunction

  // Lane, lane pointer into the slice and the slice base
  function void prologue(ksc_kernel k);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 1, 2)));
    void'(k.add(ksc_asm::s2r(3, SR_ARG)));
    void'(k.add(ksc_asm::iadd(2, 2, 3)));
  endfunction

  function void expect_word(bit shared, int part, word_t addr, word_t want, string what);
    word_check_t w;
    w.shared = shared;
    w.part   = part;
    w.addr   = addr;
    w.want   = want;
    w.what   = what;
    words.push_back(w);
  endfunction

  function void expect_done(ksc_launch_item item, trap_cause_e cause, word_t pc, string what,
                            bit open = 0);
    done_check_t d;
    d.item = item;
    d.cause = cause;
    d.pc = pc;
    d.open = open;
    d.what = what;
    dones.push_back(d);
  endfunction

  // Build the rows of the operation kernel
  function void add_row(string name, inst_word_t inst, bit reads_preds = 0, bit writes_pred = 0,
                        bit preset = 0);
    row_t r;
    r.name = name;
    r.inst = inst;
    r.reads_preds = reads_preds;
    r.writes_pred = writes_pred;
    r.preset = preset;
    rows.push_back(r);
  endfunction

  function inst_word_t op3(opcode_e op, int func = 0, word_t low = 0);
    return ksc_asm::encode(op, Result, OperandA, OperandB, 0, func, low);
  endfunction

  function inst_word_t opi(opcode_e op, word_t imm, int func = 0);
    return ksc_asm::encode(op, Result, OperandA, 0, 1, func, imm);
  endfunction

  function void build_rows();
    string rm_names[5] = '{"rne", "rtz", "rdn", "rup", "rmm"};
    inst_word_t word;

    // Integer operations on two registers
    add_row("iadd", op3(OP_IADD));
    add_row("isub", op3(OP_ISUB));
    add_row("imul", op3(OP_IMUL));
    add_row("imulhi.s", op3(OP_IMULHI, 0));
    add_row("imulhi.u", op3(OP_IMULHI, 1));
    add_row("imad", ksc_asm::imad(Result, OperandA, OperandB, OperandC));
    for (int f = 0; f < 4; f++) add_row($sformatf("lop.%0d", f), op3(OP_LOP, f));
    add_row("shl", op3(OP_SHL));
    add_row("shr.l", op3(OP_SHR, 0));
    add_row("shr.a", op3(OP_SHR, 1));
    add_row("imin.s", op3(OP_IMIN, 0));
    add_row("imin.u", op3(OP_IMIN, 1));
    add_row("imax.s", op3(OP_IMAX, 0));
    add_row("imax.u", op3(OP_IMAX, 1));
    add_row("mov.r", op3(OP_MOV));

    // Immediate forms, which take all 32 bits of imm as they stand
    add_row("iadd.i 7fffffff", opi(OP_IADD, 32'h7FFF_FFFF));
    add_row("isub.i 80000000", opi(OP_ISUB, 32'h8000_0000));
    add_row("imul.i ffffffff", opi(OP_IMUL, 32'hFFFF_FFFF));
    add_row("imulhi.s.i 80000000", opi(OP_IMULHI, 32'h8000_0000, 0));
    add_row("imulhi.u.i ffffffff", opi(OP_IMULHI, 32'hFFFF_FFFF, 1));
    add_row("lop.andn.i 0f0f0f0f", opi(OP_LOP, 32'h0F0F_0F0F, 3));
    add_row("shl.i 33", opi(OP_SHL, 33));
    add_row("shr.a.i 63", opi(OP_SHR, 63, 1));
    add_row("shr.l.i ffffffe0", opi(OP_SHR, 32'hFFFF_FFE0, 0));
    add_row("imin.s.i 80000001", opi(OP_IMIN, 32'h8000_0001, 0));
    add_row("imax.u.i 7fffffff", opi(OP_IMAX, 32'h7FFF_FFFF, 1));
    add_row("mov.i", opi(OP_MOV, 32'hFEDC_BA98));

    // Unused fields: func 7 on IADD, a low word of ones but rc, guard_neg without guard_en
    word = op3(OP_IADD, 7, 32'h0FFF_FFFF);
    word[56] = 1;
    word[55:54] = 3;
    add_row("iadd unused fields", word);

    // Compares, observed through a guarded move
    for (int f = 0; f < 6; f++) begin
      add_row($sformatf("isetp.%0d", f), ksc_asm::encode(OP_ISETP, 62, OperandA, OperandB, 0, f), 1,
              1);
    end
    for (int f = 0; f < 6; f++) begin
      add_row($sformatf("isetpu.%0d", f), ksc_asm::encode(OP_ISETPU, 61, OperandA, OperandB, 0, f),
              1, 1);
    end
    add_row("isetp.lt.i ffffffff", ksc_asm::encode(OP_ISETP, 2, OperandA, 0, 1, 2, '1), 1, 1);
    add_row("isetpu.lt.i ffffffff", ksc_asm::encode(OP_ISETPU, 1, OperandA, 0, 1, 2, '1), 1, 1);
    for (int f = 0; f < 8; f++) begin
      add_row($sformatf("fsetp.%0d", f), ksc_asm::encode(
              OP_FSETP, 63, OperandA, OperandB, 0, f, ksc_asm::rform(0, 3, 1, 1)), 1, 1);
    end

    // Selects and predicate logic on P0 to P3 set from a, b, c and the lane
    for (int f = 0; f < 8; f++) add_row($sformatf("sel.%0d", f), op3(OP_SEL, f), 1);
    add_row("sel.5.i", opi(OP_SEL, 32'h0BAD_F00D, 5), 1);
    for (int f = 0; f < 3; f++) begin
      for (int n = 0; n < 4; n++) begin
        add_row($sformatf("psetp.%0d neg %0d%0d", f, n[1], n[0]), ksc_asm::encode(
                OP_PSETP, 60, 9, 14, 0, f, ksc_asm::rform(0, 0, n[1], n[0])), 1, 1);
      end
    end

    // Guards, over a preset result
    add_row("@p0 iadd", ksc_asm::guard(op3(OP_IADD), 0), 1, 0, 1);
    add_row("@!p3 imul", ksc_asm::guard(op3(OP_IMUL), 3, 1), 1, 0, 1);
    add_row("@p1 fadd", ksc_asm::guard(op3(OP_FADD), 1), 1, 0, 1);
    add_row("@!p3 isetp.eq p0", ksc_asm::guard(
            ksc_asm::encode(OP_ISETP, 0, OperandA, OperandB), 3, 1), 1, 1);

    add_row("@!p3 fsetp.7 p0", ksc_asm::guard(
            ksc_asm::encode(OP_FSETP, 0, OperandA, OperandB, 0, 7), 3, 1), 1, 1);
    add_row("@p2 psetp.2 p1", ksc_asm::guard(ksc_asm::encode(OP_PSETP, 1, 0, 3, 0, 2), 2), 1, 1);
    add_row("@p2 f2i.s", ksc_asm::guard(ksc_asm::f2i(Result, OperandA, 0), 2), 1, 0, 1);
    add_row("@!p0 s2r lane", ksc_asm::guard(ksc_asm::s2r(Result, SR_LANE), 0, 1), 1, 0, 1);

    // Special registers
    for (int s = 0; s < 6; s++) begin
      add_row($sformatf("s2r.%0d", s), ksc_asm::encode(OP_S2R, Result, 0, 0, 0, s));
    end

    // FP32 operations in every rounding mode
    for (int rm = 0; rm < 5; rm++) begin
      for (int n = 0; n < 4; n++) begin
        add_row($sformatf("fadd.%s neg %0d%0d", rm_names[rm], n[1], n[0]), op3(
                OP_FADD, 0, ksc_asm::rform(0, rm, n[1], n[0])));
      end
      for (int n = 0; n < 2; n++) begin
        add_row($sformatf("fmul.%s neg %0d", rm_names[rm], n), op3(
                OP_FMUL, 0, ksc_asm::rform(0, rm, n)));
      end
      for (int n = 0; n < 4; n++) begin
        add_row($sformatf("ffma.%s neg %0d%0d", rm_names[rm], n[1], n[0]), ksc_asm::ffma(
                Result, OperandA, OperandB, OperandC, rm_e'(rm), n[1], n[0]));
      end
      for (int u = 0; u < 2; u++) begin
        add_row($sformatf("f2i.%s.%s", u ? "u" : "s", rm_names[rm]), ksc_asm::f2i(
                Result, OperandA, u, rm_e'(rm)));
        add_row($sformatf("i2f.%s.%s", u ? "u" : "s", rm_names[rm]), ksc_asm::i2f(
                Result, OperandA, u, rm_e'(rm)));
      end
    end
    add_row("fmin", op3(OP_FMIN));
    add_row("fmax", op3(OP_FMAX));
    add_row("fmin unused fields", ksc_asm::encode(
            OP_FMIN, Result, OperandA, OperandB, 1, 7, ksc_asm::rform(3, 2, 1, 1)));
    add_row("fmax unused fields", ksc_asm::encode(
            OP_FMAX, Result, OperandA, OperandB, 1, 7, ksc_asm::rform(3, 2, 1, 1)));
    add_row("fadd b_imm ignored", ksc_asm::encode(
            OP_FADD, Result, OperandA, OperandB, 1, 0, ksc_asm::rform(0, RM_RNE)));

    // Packed binary16 and dot products in every rounding mode
    for (int rm = 0; rm < 5; rm++) begin
      for (int n = 0; n < 4; n++) begin
        add_row($sformatf("hadd2.%s neg %0d%0d", rm_names[rm], n[1], n[0]), ksc_asm::hadd2(
                Result, OperandA, OperandB, rm_e'(rm), n[1], n[0]));
        add_row($sformatf("hfma2.%s neg %0d%0d", rm_names[rm], n[1], n[0]), ksc_asm::hfma2(
                Result, OperandA, OperandB, OperandC, rm_e'(rm), n[1], n[0]));
        add_row($sformatf("fdot2.%s neg %0d%0d", rm_names[rm], n[1], n[0]), ksc_asm::fdot2(
                Result, OperandA, OperandB, OperandC, rm_e'(rm), n[1], n[0]));
      end
      for (int n = 0; n < 2; n++) begin
        add_row($sformatf("hmul2.%s neg %0d", rm_names[rm], n), ksc_asm::hmul2(
                Result, OperandA, OperandB, rm_e'(rm), n));
      end
      add_row($sformatf("f2h2.%s", rm_names[rm]), ksc_asm::f2h2(
              Result, OperandA, OperandB, rm_e'(rm)));
    end
    add_row("hmin2", ksc_asm::hminmax2(0, Result, OperandA, OperandB));
    add_row("hmax2", ksc_asm::hminmax2(1, Result, OperandA, OperandB));
    add_row("h2f.0", ksc_asm::h2f(Result, OperandA, 0));
    add_row("h2f.1", ksc_asm::h2f(Result, OperandA, 1));
    for (int f = 0; f < 4; f++) begin
      add_row($sformatf("idp4.%0d", f), ksc_asm::idp4(
              Result, OperandA, OperandB, OperandC, f[0], f[1]));
    end

    // Fields that the packed opcodes ignore, and guards over a preset result
    add_row("hmin2 unused fields", ksc_asm::encode(
            OP_HMIN2, Result, OperandA, OperandB, 1, 7, ksc_asm::rform(3, 7, 1, 1)));
    add_row("hmax2 unused fields", ksc_asm::encode(
            OP_HMAX2, Result, OperandA, OperandB, 1, 6, ksc_asm::rform(3, 5, 1, 1)));
    add_row("h2f.1 unused fields", ksc_asm::encode(
            OP_H2F, Result, OperandA, OperandB, 1, 1, ksc_asm::rform(3, 6, 1, 1)));
    add_row("idp4.2 unused fields", ksc_asm::encode(
            OP_IDP4, Result, OperandA, OperandB, 0, 2, ksc_asm::rform(OperandC, 7, 1, 1)));
    add_row("hadd2 b_imm ignored", ksc_asm::encode(
            OP_HADD2, Result, OperandA, OperandB, 1, 7, ksc_asm::rform(0, RM_RUP)));
    add_row("f2h2 b_imm ignored", ksc_asm::encode(
            OP_F2H2, Result, OperandA, OperandB, 1, 3, ksc_asm::rform(0, RM_RMM, 1, 1)));
    add_row("fdot2 b_imm ignored", ksc_asm::encode(
            OP_FDOT2, Result, OperandA, OperandB, 1, 5, ksc_asm::rform(OperandC, RM_RDN)));
    add_row("@p1 hfma2", ksc_asm::guard(ksc_asm::hfma2(Result, OperandA, OperandB, OperandC), 1), 1,
            0, 1);
    add_row("@!p2 idp4.1", ksc_asm::guard(ksc_asm::idp4(
            Result, OperandA, OperandB, OperandC, 1, 0), 2, 1), 1, 0, 1);
    add_row("@p3 fdot2", ksc_asm::guard(ksc_asm::fdot2(Result, OperandA, OperandB, OperandC), 3), 1,
            0, 1);
  endfunction

  // Set P0 to P3 from bit 0 of a, b, c and the lane
  function void load_preds(ksc_kernel k);
    for (int p = 0; p < 4; p++) void'(k.add(ksc_asm::isetpi(p, PredBits + p, 0, CMP_NE, 1)));
  endfunction

  function ksc_kernel operation_kernel(string name);
    ksc_kernel k = new_kernel(name);
    prologue(k);
    void'(k.add(ksc_asm::ldg(OperandA, 2, TableA)));
    void'(k.add(ksc_asm::ldg(OperandB, 2, TableB)));
    void'(k.add(ksc_asm::ldg(OperandC, 2, TableC)));
    void'(k.add(ksc_asm::ri(OP_LOP, PredBits, OperandA, 1, LOP_AND)));
    void'(k.add(ksc_asm::ri(OP_LOP, PredBits + 1, OperandB, 1, LOP_AND)));
    void'(k.add(ksc_asm::ri(OP_LOP, PredBits + 2, OperandC, 1, LOP_AND)));
    void'(k.add(ksc_asm::ri(OP_LOP, PredBits + 3, 1, 1, LOP_AND)));
    foreach (rows[r]) begin
      if (rows[r].reads_preds || rows[r].writes_pred) load_preds(k);
      if (rows[r].preset) void'(k.add(ksc_asm::mov(Result, Untouched + r)));
      void'(k.add(rows[r].inst));

      // Observe a predicate result as 0 or 1
      if (rows[r].writes_pred) begin
        void'(k.add(ksc_asm::mov(Result, 0)));
        void'(k.add(ksc_asm::guard(ksc_asm::mov(Result, 1), rows[r].inst[49:48])));
      end
      void'(k.add(ksc_asm::stg(2, RowBase + RowStep * r, Result)));
    end
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Launch the operation kernel on one set of operands
  function void operation_set(string what, word_t a[WarpSize], word_t b[WarpSize],
                              word_t c[WarpSize], mask_t mask = '1);
    vector_set_t set;
    ksc_kernel   k = operation_kernel($sformatf("ops_%s", what));
    set.item = place_launch(k, 0, AluRegs, mask);
    set.what = what;
    set.a = a;
    set.b = b;
    set.c = c;
    for (int l = 0; l < WarpSize; l++) begin
      word_t base = set.item.launch.arg + 4 * l;
      preload(0, 0, base + TableA, a[l]);
      preload(0, 0, base + TableB, b[l]);
      preload(0, 0, base + TableC, c[l]);
      if (!mask[l]) foreach (rows[r]) preload(0, 0, base + RowBase + RowStep * r, Untouched);
    end
    sets.push_back(set);
    expect_done(set.item, TRAP_NONE, 0, $sformatf("operation set %s", what));
  endfunction

  // Give the expected rows of one set from the completion, which names the slot
  function void expect_set(vector_set_t set);
    done_t d;
    int    id = set.item.launch.launch_id;
    if (!seen_done.exists(id)) begin
      env.sb.fail($sformatf("operation set %s: launch %0d gave no completion", set.what, id));
      return;
    end
    d = seen_done[id];
    for (int l = 0; l < WarpSize; l++) begin
      ksc_isa_spec thread = new();
      word_t       base = set.item.launch.arg + 4 * l + RowBase;
      foreach (thread.regs[r]) thread.regs[r] = '0;
      thread.lane = l;
      thread.slot = d.slot;
      thread.part = set.item.launch.part;
      thread.cta = set.item.launch.cta;
      thread.arg = set.item.launch.arg;
      thread.launch_id = id;
      thread.regs[OperandA] = set.a[l];
      thread.regs[OperandB] = set.b[l];
      thread.regs[OperandC] = set.c[l];
      for (int p = 0; p < 4; p++) begin
        thread.regs[PredBits+p] = p == 3 ? l % 2 : thread.regs[OperandA+p] & 1;
      end
      foreach (rows[r]) begin
        word_t want;
        if (!set.item.launch.mask[l]) begin
          expect_word(0, 0, base + RowStep * r, Untouched, $sformatf(
                      "%s lane %0d outside the launch mask, row %s", set.what, l, rows[r].name));
          continue;
        end
        for (int p = 0; p < 4; p++) thread.preds[p] = thread.regs[PredBits+p] != 0;
        if (rows[r].preset) thread.regs[Result] = Untouched + r;
        thread.execute(rows[r].inst);
        if (rows[r].writes_pred) want = word_t'(thread.preds[rows[r].inst[49:48]]);
        else want = thread.regs[Result];
        expect_word(0, 0, base + RowStep * r, want, $sformatf(
                    "%s lane %0d %s a=%08h b=%08h c=%08h",
                    set.what,
                    l,
                    rows[r].name,
                    set.a[l],
                    set.b[l],
                    set.c[l]
                    ));
      end
    end
  endfunction

  // Operand sets: integer edges, FP32 specials, rounding, conversions and seeded values
  function void operation_sets();
    word_t ints[$] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'hFFFF_FFFF,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFE,
        32'h1234_5678,
        32'hDEAD_BEEF,
        32'h0000_FFFF,
        32'hFFFF_0000,
        32'h0000_0005,
        32'hFFFF_FFFB,
        32'h4000_0000,
        32'h0100_0001,
        32'h0100_0003,
        32'h0200_0006,
        32'hFEFF_FFFF,
        32'h00FF_FFFF,
        32'h7FFF_FFC0,
        32'h7FFF_FF80,
        32'h8000_0040,
        32'hFFFF_FF81,
        32'h0000_0020,
        32'h0000_001F,
        32'h0000_0021,
        32'h0000_003F,
        32'h0000_0100,
        32'hFFFF_FFE1,
        32'hAAAA_AAAA,
        32'h5555_5555,
        32'h8765_4321
    };
    word_t specials[$] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'hFFC1_2345,
        32'h0000_0001,
        32'h807F_FFFF,
        32'h0080_0000,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        32'h3F80_0000,
        32'hBF80_0000,
        32'h3F00_0000,
        32'h3FC0_0000,
        32'h4F00_0000,
        32'hCF00_0000,
        32'h4F80_0000,
        32'h4040_0000,
        32'h0040_0000,
        32'h8000_0001,
        32'h0080_0001,
        32'h3F80_0001
    };
    word_t convert[$] = '{
        32'h3F00_0000,
        32'h3FC0_0000,
        32'h4020_0000,
        32'hBF00_0000,
        32'hBFC0_0000,
        32'hC020_0000,
        32'h3EFF_FFFF,
        32'hBF33_3333,
        32'h4EFF_FFFF,
        32'h4F00_0000,
        32'hCF00_0000,
        32'hCF00_0001,
        32'h4F7F_FFFF,
        32'h4F80_0000,
        32'hBF80_0000,
        32'h8000_0000,
        32'h7FC0_0000,
        32'hFFC0_0001,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h0000_0001,
        32'h8000_0001,
        32'h501502F9,
        32'hD01502F9,
        32'h4060_0000,
        32'hC060_0000,
        32'h4B00_0001,
        32'h42F6_E979,
        32'h3F7F_FFFF,
        32'hBF7F_FFFF,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF
    };
    word_t pairs[$] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0000,
        32'h8000_0000,
        32'h7F80_0001,
        32'h3F80_0000,
        32'h4000_0000,
        32'h3F80_0000,
        32'h7F80_0001,
        32'h8000_0000,
        32'h7FC0_0000,
        32'hFFC1_2345,
        32'h3F80_0000,
        32'hFF80_0000,
        32'h7F80_0000,
        32'h7F80_0000,
        32'h7F80_0000,
        32'h0000_0000,
        32'h3F80_0000,
        32'h0000_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h3FC0_0000,
        32'hBFC0_0000,
        32'h0000_0000,
        32'h4000_0000,
        32'h4040_0000,
        32'hC0C0_0000,
        32'hC000_0000,
        32'h4040_0000,
        32'h40C0_0000,
        32'h7F7F_FFFF,
        32'h7F7F_FFFF,
        32'hFF80_0000,
        32'hFF7F_FFFF,
        32'h7F7F_FFFF,
        32'h7F80_0000,
        32'h0000_0001,
        32'h8000_0001,
        32'h0000_0000,
        32'h0080_0000,
        32'h807F_FFFF,
        32'h0000_0000,
        32'h0080_0000,
        32'h3F00_0000,
        32'h0000_0000,
        32'h0000_0003,
        32'h3F00_0000,
        32'h0000_0000,
        32'h0000_0001,
        32'h3F00_0000,
        32'h8000_0000,
        32'h8000_0001,
        32'h3F00_0000,
        32'h0000_0000,
        32'h3F80_0000,
        32'h3380_0000,
        32'h0000_0000,
        32'h3F80_0000,
        32'h3380_0001,
        32'h0000_0000,
        32'hBF80_0000,
        32'hB380_0000,
        32'h0000_0000,
        32'h4EFF_FFFF,
        32'h0000_0000,
        32'h0000_0000,
        32'hCF00_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h4F00_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'hBF00_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h0000_0000,
        32'h4040_0000,
        32'h3EAA_AAAB,
        32'hBF80_0000,
        32'h7F7F_FFFF,
        32'h7F7F_FFFF,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        32'hFF7F_FFFF,
        32'h0000_0000,
        32'h7F7F_FFFF,
        32'h3400_0000,
        32'h3F80_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h8000_0000
    };
    word_t a[WarpSize];
    word_t b[WarpSize];
    word_t c[WarpSize];
    int count = specials.size();

    // Integer edges against shift amounts, signs and carries
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = ints[l];
      b[l] = ints[(l*7+3)%WarpSize];
      c[l] = ints[(l*13+5)%WarpSize];
    end
    operation_set("int_edges", a, b, c);
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = ints[(l*5+1)%WarpSize];
      b[l] = ints[l^1];
      c[l] = ints[(l*3)%WarpSize];
    end
    operation_set("int_pairs", a, b, c, 32'hA5A5_F00F);

    // FP32 specials in two pairings
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = specials[l%count];
      b[l] = specials[(l*7+3)%count];
      c[l] = specials[(l*11+5)%count];
    end
    operation_set("fp_specials_a", a, b, c);
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = specials[(l*5+2)%count];
      b[l] = specials[(l*13+1)%count];
      c[l] = specials[(l*3+4)%count];
    end
    operation_set("fp_specials_b", a, b, c);

    // Ties and carries of sums, products next to overflow and underflow, and exact cancellation
    for (int l = 0; l < WarpSize; l++) begin
      case (l % 8)
        0: begin
          a[l] = 32'h4B80_0000 + 2 * l;
          b[l] = l % 16 < 8 ? 32'h3F80_0000 : 32'hBF80_0000;
          c[l] = 32'h3F00_0000;
        end
        1: begin
          a[l] = 32'h7F7F_FFFF;
          b[l] = 32'h3F80_0001 + l;
          c[l] = 32'hFF7F_FFFF;
        end
        2: begin
          a[l] = 32'h0080_0001 + l;
          b[l] = 32'h3F00_0000;
          c[l] = 32'h8000_0001;
        end
        3: begin
          a[l] = 32'h4000_0000;
          b[l] = 32'h4040_0000;
          c[l] = 32'hC0C0_0000;
        end
        4: begin
          a[l] = 32'h3F80_0001;
          b[l] = 32'h3F7F_FFFF;
          c[l] = 32'hBF80_0000;
        end
        5: begin
          a[l] = 32'h0000_0001 + l;
          b[l] = 32'h3F00_0000;
          c[l] = 32'h0000_0003;
        end
        6: begin
          a[l] = 32'h8000_0000;
          b[l] = 32'h8000_0000;
          c[l] = 32'h8000_0000;
        end
        default: begin
          a[l] = 32'h3400_0000;
          b[l] = 32'hB400_0000;
          c[l] = 32'h3F80_0000;
        end
      endcase
    end
    operation_set("fp_rounding", a, b, c);

    // Hand-picked pairs: signed zeros, NaN kinds, exact zeros, subnormal ties, overflow
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = pairs[3*l];
      b[l] = pairs[3*l+1];
      c[l] = pairs[3*l+2];
    end
    operation_set("fp_pairs", a, b, c);

    // Conversions next to the integer range and halfway values
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = convert[l];
      b[l] = convert[(l*9+4)%WarpSize];
      c[l] = convert[(l*5+7)%WarpSize];
    end
    operation_set("fp_convert", a, b, c);

    // Seeded values around 1.0, and around the subnormal and overflow edges
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = $urandom();
      b[l] = $urandom();
      c[l] = $urandom();
      a[l][30:23] = 8'd120 + 8'($urandom_range(0, 14));
      b[l][30:23] = 8'd120 + 8'($urandom_range(0, 14));
      c[l][30:23] = 8'd115 + 8'($urandom_range(0, 24));
    end
    operation_set("fp_seeded_near_one", a, b, c);
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = $urandom();
      b[l] = $urandom();
      c[l] = $urandom();
      a[l][30:23] = l % 2 ? 8'($urandom_range(0, 3)) : 8'($urandom_range(250, 254));
      b[l][30:23] = 8'($urandom_range(60, 67));
      c[l][30:23] = l % 2 ? 8'($urandom_range(0, 2)) : 8'($urandom_range(252, 254));
    end
    operation_set("fp_seeded_edges", a, b, c);
    half_sets();
  endfunction

  // A random binary16 element with its biased exponent in a range
  function bit [15:0] random_half(int exp_low, int exp_high);
    bit [15:0] h = 16'($urandom());
    h[14:10] = 5'($urandom_range(exp_low, exp_high));
    return h;
  endfunction

  // Operand sets of the packed binary16, FDOT2 and IDP4 rows
  function void half_sets();
    bit [15:0] halves[$] = '{
        16'h0000,
        16'h8000,
        16'h7C00,
        16'hFC00,
        16'h7E00,
        16'h7C01,
        16'hFE55,
        16'h0001,
        16'h8001,
        16'h03FF,
        16'h83FF,
        16'h0400,
        16'h7BFF,
        16'hFBFF,
        16'h3C00,
        16'hBC00,
        16'h3800,
        16'h3E00,
        16'h3C01,
        16'h0200,
        16'h4000,
        16'hC000,
        16'h7800,
        16'h1000,
        16'h5BFF,
        16'h0003,
        16'h8400,
        16'h3BFF
    };
    word_t convert[$] = '{
        32'h3F80_0000,
        32'h477F_E000,
        32'h477F_F000,
        32'h477F_EFFF,
        32'hC77F_F000,
        32'h3300_0000,
        32'hB300_0000,
        32'h3300_0001,
        32'h3380_0000,
        32'h387F_C000,
        32'h3880_0000,
        32'h387F_E000,
        32'h3F80_1000,
        32'h3F80_3000,
        32'h3F80_1001,
        32'hBF80_1000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'hFF80_0001,
        32'h0000_0001,
        32'h8000_0001,
        32'h7F7F_FFFF,
        32'h0000_0000,
        32'h8000_0000,
        32'h4B00_0000,
        32'h3EAA_AAAB,
        32'h3DCC_CCCD,
        32'hC2F6_E979,
        32'h3280_0000,
        32'h387F_E001,
        32'hB87F_E000
    };
    word_t dots[$] = '{
        32'h3C00_3C00, 32'hBC00_3C00, 32'h0000_0001,
        32'h0000_0001, 32'h0000_0001, 32'h2180_0000,
        32'h3C00_3C01, 32'hBC02_3C01, 32'h2B80_0000,
        32'h7BFF_7BFF, 32'h7BFF_7BFF, 32'h0000_0000,
        32'h8000_8000, 32'h3C00_3C00, 32'h8000_0000,
        32'h3C00_7E00, 32'h3C00_3C00, 32'h3F80_0000,
        32'h3C00_3C00, 32'h3C00_7C01, 32'h0000_0000,
        32'h3C00_3C00, 32'h3C00_3C00, 32'h7F80_0001,
        32'h3C00_7C00, 32'h3C00_0000, 32'h0000_0000,
        32'h7C00_7C00, 32'h3C00_BC00, 32'h0000_0000,
        32'h0000_7C00, 32'h0000_3C00, 32'hFF80_0000,
        32'h7C00_7C00, 32'h3C00_3C00, 32'h7F80_0000,
        32'h0000_FC00, 32'h0000_3C00, 32'h3F80_0000,
        32'h3C00_3C00, 32'h3C00_3C00, 32'hFF80_0000,
        32'h3C00_3C00, 32'hBC00_3C00, 32'h8000_0003,
        32'h4000_3C00, 32'hBC00_4000, 32'h0080_0000,
        32'h0000_0000, 32'h0000_0000, 32'h0000_0000,
        32'h8000_0000, 32'h3C00_3C00, 32'h0000_0000,
        32'h0000_0000, 32'h3C00_3C00, 32'h8000_0000,
        32'h3C00_3C00, 32'hBC00_3C00, 32'h0000_0000,
        32'h7BFF_7BFF, 32'h7BFF_7BFF, 32'h7F7F_FFFF,
        32'hFBFF_FBFF, 32'h7BFF_7BFF, 32'hFF7F_FFFF,
        32'h0000_3C00, 32'h0000_3C00, 32'h4B80_0000,
        32'h0001_3C00, 32'h3C00_3C00, 32'h4B80_0000,
        32'h0000_6C00, 32'h0000_EC00, 32'h4B80_0000,
        32'h3C01_6C00, 32'h0001_6C00, 32'hCB80_0000,
        32'h0000_0001, 32'h0000_0001, 32'h8000_0001,
        32'h0001_0001, 32'h8001_0001, 32'h0000_0000,
        32'h83FF_03FF, 32'h3C00_3C00, 32'h0000_0000,
        32'h3555_3555, 32'h3555_3555, 32'hBF00_0000,
        32'hFBFF_FBFF, 32'h7BFF_7BFF, 32'h0000_0000,
        32'hFBFF_7BFF, 32'h7BFF_7BFF, 32'h3F80_0000
    };
    word_t idp4[$] = '{
        32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0000,
        32'h8080_8080, 32'h8080_8080, 32'h0000_0000,
        32'h8080_8080, 32'h7F7F_7F7F, 32'h0000_0000,
        32'h7F7F_7F7F, 32'h7F7F_7F7F, 32'h7FFF_FFFF,
        32'hFFFF_FFFF, 32'h8080_8080, 32'h8000_0000,
        32'h01FF_807F, 32'h7F80_FF01, 32'h1234_5678,
        32'h0000_0000, 32'hFFFF_FFFF, 32'hDEAD_BEEF,
        32'hFF00_FF00, 32'h00FF_00FF, 32'h0000_0001,
        32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
        32'h8181_8181, 32'hFEFE_FEFE, 32'h0000_0000,
        32'h80FF_7F01, 32'h80FF_7F01, 32'hFFFF_FFFF
    };
    word_t a[WarpSize];
    word_t b[WarpSize];
    word_t c[WarpSize];
    int count = halves.size();
    int dot_rows = dots.size() / 3;
    int idp4_rows = idp4.size() / 3;

    // Binary16 specials in every element, in two pairings
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = {halves[(l*5+3)%count], halves[l%count]};
      b[l] = {halves[(l*11+7)%count], halves[(l*7+3)%count]};
      c[l] = {halves[(l*13+1)%count], halves[(l*3+5)%count]};
    end
    operation_set("half_specials_a", a, b, c);
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = {halves[(l*9+2)%count], halves[(l*3+1)%count]};
      b[l] = {halves[(l*5+11)%count], halves[(l*13+6)%count]};
      c[l] = {halves[(l*17+4)%count], halves[(l*19+9)%count]};
    end
    operation_set("half_specials_b", a, b, c);

    // Ties per rounding mode, overflow, subnormal products and exact cancellation
    for (int l = 0; l < WarpSize; l++) begin
      case (l % 8)
        0: begin
          a[l] = {16'h3C01, 16'h3C00};
          b[l] = {16'h1000, 16'h1000};
          c[l] = {16'h9000, 16'h1000};
        end
        1: begin
          a[l] = {16'hFBFF, 16'h7BFF};
          b[l] = {16'hCC00, 16'h4C00};
          c[l] = {16'h4A00, 16'h7BFF};
        end
        2: begin
          a[l] = {16'h0001, 16'h0003};
          b[l] = {16'h3800, 16'h3800};
          c[l] = {16'h0001, 16'h8001};
        end
        3: begin
          a[l] = {16'hBC00, 16'h3C00};
          b[l] = {16'h3C00, 16'hBC00};
          c[l] = l % 16 < 8 ? {16'h8000, 16'h0000} : {16'h3C00, 16'h3C00};
        end
        4: begin
          a[l] = {16'h8400, 16'h0400};
          b[l] = l % 16 < 8 ? {16'h3800, 16'h3BFF} : {16'h0401, 16'h83FF};
          c[l] = l % 16 < 8 ? {16'h0000, 16'h8000} : {16'h8001, 16'h0001};
        end
        5: begin
          a[l] = {random_half(13, 17), random_half(13, 17)};
          b[l] = {random_half(13, 17), random_half(13, 17)};
          c[l] = {random_half(8, 18), random_half(8, 18)};
        end
        6: begin
          a[l] = {random_half(0, 30), random_half(0, 30)};
          b[l] = {random_half(0, 30), random_half(0, 30)};
          c[l] = {random_half(0, 30), random_half(0, 30)};
        end
        default: begin
          a[l] = {16'h3C00 + 16'(l), 16'h3555};
          b[l] = {16'h3C00 + 16'(3 * l), 16'h3555};
          c[l] = {random_half(0, 6), random_half(27, 30)};
        end
      endcase
    end
    operation_set("half_rounding", a, b, c);

    // Binary32 values next to the binary16 limits and ties, for F2H2
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = convert[l];
      b[l] = convert[(l*9+4)%WarpSize];
      c[l] = convert[(l*5+7)%WarpSize];
    end
    operation_set("half_convert", a, b, c);

    // The worked FDOT2 vectors, the FDOT2 specials, cancellation and overflow of the sum
    for (int l = 0; l < WarpSize; l++) begin
      if (l < dot_rows) begin
        a[l] = dots[3*l];
        b[l] = dots[3*l+1];
        c[l] = dots[3*l+2];
      end else begin
        a[l] = {random_half(1, 30), random_half(1, 30)};
        b[l] = {random_half(1, 30), random_half(1, 30)};
        c[l] = $urandom();
        c[l][30:23] = 8'($urandom_range(80, 160));
      end
    end
    operation_set("fdot2_cases", a, b, c);

    // Products that cancel exactly or to a few units, beside a small or subnormal c
    for (int l = 0; l < WarpSize; l++) begin
      bit [15:0] x = random_half(1, 29);
      bit [15:0] y = random_half(1, 29);
      bit [15:0] y_near = l % 4 == 1 ? y + 16'd1 : l % 4 == 2 ? y - 16'd1 : y;
      a[l] = l % 8 < 4 ? {x, x} : {y, x};
      b[l] = l % 8 < 4 ? {y_near ^ 16'h8000, y} : {x ^ 16'h8000, y};
      c[l] = $urandom();
      c[l][30:23] = l % 3 == 0 ? 8'h00 : 8'($urandom_range(1, 100));
    end
    operation_set("fdot2_cancel", a, b, c);

    // IDP4 signedness and wrap, then seeded bytes
    for (int l = 0; l < WarpSize; l++) begin
      if (l < idp4_rows) begin
        a[l] = idp4[3*l];
        b[l] = idp4[3*l+1];
        c[l] = idp4[3*l+2];
      end else begin
        a[l] = $urandom();
        b[l] = $urandom();
        c[l] = $urandom();
      end
    end
    operation_set("idp4_cases", a, b, c);
  endfunction

  // Check the instruction-set arithmetic of this test on values worked out by hand from the text
  function void spec_self_check();
    int checks = 0;
    int wrong = 0;
    word_t want[$];
    word_t seen[$];
    string what[$];

    // FDOT2 worked vectors in every mode
    for (int rm = 0; rm < 5; rm++) begin
      what.push_back("fdot2 vector 1");
      seen.push_back(ksc_isa_half::fdot2(32'h3C00_3C00, 32'hBC00_3C00, 32'h0000_0001, 0, 0, rm));
      want.push_back(32'h0000_0001);
      what.push_back("fdot2 vector 2");
      seen.push_back(ksc_isa_half::fdot2(32'h0000_0001, 32'h0000_0001, 32'h2180_0000, 0, 0, rm));
      want.push_back(32'h2780_0800);
      what.push_back("fdot2 vector 3");
      seen.push_back(ksc_isa_half::fdot2(32'h3C00_3C01, 32'hBC02_3C01, 32'h2B80_0000, 0, 0, rm));
      want.push_back(32'h3580_0008);
      what.push_back("fdot2 vector 4");
      seen.push_back(ksc_isa_half::fdot2(32'h7BFF_7BFF, 32'h7BFF_7BFF, 32'h0000_0000, 0, 0, rm));
      want.push_back(32'h4FFF_C004);
      what.push_back("fdot2 vector 5");
      seen.push_back(ksc_isa_half::fdot2(32'h8000_8000, 32'h3C00_3C00, 32'h8000_0000, 0, 0, rm));
      want.push_back(32'h8000_0000);
    end

    // Binary16 ties, overflow, subnormals and cancellation
    what.push_back("hadd 1 + 2^-11 rne");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C00, 16'h1000, 0, 0, RM_RNE)));
    want.push_back(32'h3C00);
    what.push_back("hadd 1 + 2^-11 rmm");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C00, 16'h1000, 0, 0, RM_RMM)));
    want.push_back(32'h3C01);
    what.push_back("hadd 1 + 2^-11 rup");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C00, 16'h1000, 0, 0, RM_RUP)));
    want.push_back(32'h3C01);
    what.push_back("hadd 1+2^-10 + 2^-11 rne");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C01, 16'h1000, 0, 0, RM_RNE)));
    want.push_back(32'h3C02);
    what.push_back("hadd -1 - 2^-11 rdn");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'hBC00, 16'h9000, 0, 0, RM_RDN)));
    want.push_back(32'hBC01);
    what.push_back("hadd 65504 + 16 rne");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h7BFF, 16'h4C00, 0, 0, RM_RNE)));
    want.push_back(32'h7C00);
    what.push_back("hadd 65504 + 16 rtz");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h7BFF, 16'h4C00, 0, 0, RM_RTZ)));
    want.push_back(32'h7BFF);
    what.push_back("hadd -65504 - 16 rup");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'hFBFF, 16'hCC00, 0, 0, RM_RUP)));
    want.push_back(32'hFBFF);
    what.push_back("hadd 65504 + 12 rne");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h7BFF, 16'h4A00, 0, 0, RM_RNE)));
    want.push_back(32'h7BFF);
    what.push_back("hadd 1 - 1 rne");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C00, 16'hBC00, 0, 0, RM_RNE)));
    want.push_back(32'h0000);
    what.push_back("hadd 1 - 1 rdn");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h3C00, 16'h3C00, 0, 1, RM_RDN)));
    want.push_back(32'h8000);
    what.push_back("hadd -0 + -0");
    seen.push_back(word_t'(ksc_isa_half::hadd(16'h8000, 16'h0000, 0, 1, RM_RNE)));
    want.push_back(32'h8000);
    what.push_back("hmul 2^-24 * 0.5 rne");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0001, 16'h3800, 0, RM_RNE)));
    want.push_back(32'h0000);
    what.push_back("hmul 2^-24 * 0.5 rmm");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0001, 16'h3800, 0, RM_RMM)));
    want.push_back(32'h0001);
    what.push_back("hmul -2^-24 * 0.5 rdn");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0001, 16'h3800, 1, RM_RDN)));
    want.push_back(32'h8001);
    what.push_back("hmul 3 * 2^-24 * 0.5 rne");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0003, 16'h3800, 0, RM_RNE)));
    want.push_back(32'h0002);
    what.push_back("hmul 3 * 2^-24 * 0.5 rtz");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0003, 16'h3800, 0, RM_RTZ)));
    want.push_back(32'h0001);
    what.push_back("hmul inf * 0");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h7C00, 16'h8000, 0, RM_RNE)));
    want.push_back(32'h7E00);
    what.push_back("hmul 2^-14 * (1 - 2^-11) rne");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0400, 16'h3BFF, 0, RM_RNE)));
    want.push_back(32'h0400);
    what.push_back("hmul 2^-14 * (1 - 2^-11) rtz");
    seen.push_back(word_t'(ksc_isa_half::hmul(16'h0400, 16'h3BFF, 0, RM_RTZ)));
    want.push_back(32'h03FF);
    what.push_back("hfma 1 * -1 + 0 rne");
    seen.push_back(word_t'(ksc_isa_half::hfma(16'h3C00, 16'hBC00, 16'h0000, 0, 0, RM_RNE)));
    want.push_back(32'hBC00);
    what.push_back("hfma 2 * 2 - 4 rdn");
    seen.push_back(word_t'(ksc_isa_half::hfma(16'h4000, 16'h4000, 16'h4400, 0, 1, RM_RDN)));
    want.push_back(32'h8000);
    what.push_back("hfma -(1 * 2^-11) + 1 rup");
    seen.push_back(word_t'(ksc_isa_half::hfma(16'h3C00, 16'h1000, 16'h3C00, 1, 0, RM_RUP)));
    want.push_back(32'h3BFF);
    what.push_back("hfma -(1 * 2^-12) + 1 rne");
    seen.push_back(word_t'(ksc_isa_half::hfma(16'h3C00, 16'h0C00, 16'h3C00, 1, 0, RM_RNE)));
    want.push_back(32'h3C00);
    what.push_back("hfma -(1 * 2^-12) + 1 rtz");
    seen.push_back(word_t'(ksc_isa_half::hfma(16'h3C00, 16'h0C00, 16'h3C00, 1, 0, RM_RTZ)));
    want.push_back(32'h3BFF);
    what.push_back("hmin snan, 1");
    seen.push_back(word_t'(ksc_isa_half::hminmax(16'h7C01, 16'h3C00, 0)));
    want.push_back(32'h3C00);
    what.push_back("hmax nan, nan");
    seen.push_back(word_t'(ksc_isa_half::hminmax(16'hFE55, 16'h7C01, 1)));
    want.push_back(32'h7E00);
    what.push_back("hmin -0, +0");
    seen.push_back(word_t'(ksc_isa_half::hminmax(16'h0000, 16'h8000, 0)));
    want.push_back(32'h8000);
    what.push_back("hmax -0, +0");
    seen.push_back(word_t'(ksc_isa_half::hminmax(16'h8000, 16'h0000, 1)));
    want.push_back(32'h0000);
    what.push_back("hmax -inf, -65504");
    seen.push_back(word_t'(ksc_isa_half::hminmax(16'hFC00, 16'hFBFF, 1)));
    want.push_back(32'hFBFF);

    // Conversions
    what.push_back("f2h 65504");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h477F_E000, RM_RNE)));
    want.push_back(32'h7BFF);
    what.push_back("f2h 65520 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h477F_F000, RM_RNE)));
    want.push_back(32'h7C00);
    what.push_back("f2h 65520 rtz");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h477F_F000, RM_RTZ)));
    want.push_back(32'h7BFF);
    what.push_back("f2h -65520 rup");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'hC77F_F000, RM_RUP)));
    want.push_back(32'hFBFF);
    what.push_back("f2h 2^-25 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h3300_0000, RM_RNE)));
    want.push_back(32'h0000);
    what.push_back("f2h 2^-25 rmm");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h3300_0000, RM_RMM)));
    want.push_back(32'h0001);
    what.push_back("f2h above 2^-25 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h3300_0001, RM_RNE)));
    want.push_back(32'h0001);
    what.push_back("f2h -2^-149 rdn");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h8000_0001, RM_RDN)));
    want.push_back(32'h8001);
    what.push_back("f2h -2^-149 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h8000_0001, RM_RNE)));
    want.push_back(32'h8000);
    what.push_back("f2h 1 + 2^-11 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h3F80_1000, RM_RNE)));
    want.push_back(32'h3C00);
    what.push_back("f2h 1 + 3 * 2^-11 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h3F80_3000, RM_RNE)));
    want.push_back(32'h3C02);
    what.push_back("f2h tie below 2^-14 rne");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'h387F_E000, RM_RNE)));
    want.push_back(32'h0400);
    what.push_back("f2h nan");
    seen.push_back(word_t'(ksc_isa_half::f2h(32'hFF80_0001, RM_RNE)));
    want.push_back(32'h7E00);
    what.push_back("h2f 2^-24");
    seen.push_back(ksc_isa_half::h2f(16'h0001));
    want.push_back(32'h3380_0000);
    what.push_back("h2f largest subnormal");
    seen.push_back(ksc_isa_half::h2f(16'h03FF));
    want.push_back(32'h387F_C000);
    what.push_back("h2f 65504");
    seen.push_back(ksc_isa_half::h2f(16'h7BFF));
    want.push_back(32'h477F_E000);
    what.push_back("h2f -inf");
    seen.push_back(ksc_isa_half::h2f(16'hFC00));
    want.push_back(32'hFF80_0000);
    what.push_back("h2f -0");
    seen.push_back(ksc_isa_half::h2f(16'h8000));
    want.push_back(32'h8000_0000);
    what.push_back("h2f nan");
    seen.push_back(ksc_isa_half::h2f(16'h7E01));
    want.push_back(32'h7FC0_0000);

    // FDOT2 specials and zero rules
    what.push_back("fdot2 inf * 0");
    seen.push_back(ksc_isa_half::fdot2(32'h3C00_7C00, 32'h3C00_0000, 32'h0, 0, 0, RM_RNE));
    want.push_back(32'h7FC0_0000);
    what.push_back("fdot2 opposite infinities");
    seen.push_back(ksc_isa_half::fdot2(32'h7C00_7C00, 32'h3C00_BC00, 32'h0, 0, 0, RM_RNE));
    want.push_back(32'h7FC0_0000);
    what.push_back("fdot2 infinity against c");
    seen.push_back(ksc_isa_half::fdot2(32'h0000_7C00, 32'h0000_3C00, 32'h7F80_0000, 1, 1, RM_RNE));
    want.push_back(32'hFF80_0000);
    what.push_back("fdot2 cancel, subnormal c");
    seen.push_back(ksc_isa_half::fdot2(32'h3C00_3C00, 32'hBC00_3C00, 32'h0000_0003, 0, 1, RM_RUP));
    want.push_back(32'h8000_0003);
    what.push_back("fdot2 cancel, c zero rdn");
    seen.push_back(ksc_isa_half::fdot2(32'h3C00_3C00, 32'hBC00_3C00, 32'h0000_0000, 0, 0, RM_RDN));
    want.push_back(32'h8000_0000);
    what.push_back("fdot2 c cancels the products rne");
    seen.push_back(ksc_isa_half::fdot2(32'h0000_6C00, 32'h0000_EC00, 32'h4B80_0000, 0, 0, RM_RNE));
    want.push_back(32'h0000_0000);
    what.push_back("fdot2 2^24 + 2^-24 - 2^24");
    seen.push_back(ksc_isa_half::fdot2(32'h3C00_6C00, 32'h0001_6C00, 32'hCB80_0000, 0, 0, RM_RNE));
    want.push_back(32'h3380_0000);
    what.push_back("fdot2 2^24 + 1 rne");
    seen.push_back(ksc_isa_half::fdot2(32'h0000_3C00, 32'h0000_3C00, 32'h4B80_0000, 0, 0, RM_RNE));
    want.push_back(32'h4B80_0000);
    what.push_back("fdot2 2^24 + 1 rmm");
    seen.push_back(ksc_isa_half::fdot2(32'h0000_3C00, 32'h0000_3C00, 32'h4B80_0000, 0, 0, RM_RMM));
    want.push_back(32'h4B80_0001);
    what.push_back("fdot2 2^24 + 1 + 2^-24 rne");
    seen.push_back(ksc_isa_half::fdot2(32'h0001_3C00, 32'h3C00_3C00, 32'h4B80_0000, 0, 0, RM_RNE));
    want.push_back(32'h4B80_0001);
    what.push_back("fdot2 overflow rup");
    seen.push_back(ksc_isa_half::fdot2(32'h7BFF_7BFF, 32'h7BFF_7BFF, 32'h7F7F_FFFF, 0, 0, RM_RUP));
    want.push_back(32'h7F80_0000);
    what.push_back("fdot2 overflow rne");
    seen.push_back(ksc_isa_half::fdot2(32'h7BFF_7BFF, 32'h7BFF_7BFF, 32'h7F7F_FFFF, 0, 0, RM_RNE));
    want.push_back(32'h7F7F_FFFF);
    what.push_back("fdot2 negative overflow rdn");
    seen.push_back(ksc_isa_half::fdot2(32'hFBFF_FBFF, 32'h7BFF_7BFF, 32'hFF7F_FFFF, 0, 0, RM_RDN));
    want.push_back(32'hFF80_0000);

    // IDP4 signedness and wrap
    what.push_back("idp4 -1 bytes signed");
    seen.push_back(ksc_isa_half::idp4(32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, 0, 0));
    want.push_back(32'h0000_0004);
    what.push_back("idp4 a unsigned");
    seen.push_back(ksc_isa_half::idp4(32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, 1, 0));
    want.push_back(32'hFFFF_FC04);
    what.push_back("idp4 b unsigned");
    seen.push_back(ksc_isa_half::idp4(32'h0101_0101, 32'hFFFF_FFFF, 0, 0, 1));
    want.push_back(32'h0000_03FC);
    what.push_back("idp4 both unsigned");
    seen.push_back(ksc_isa_half::idp4(32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, 1, 1));
    want.push_back(32'h0003_F804);
    what.push_back("idp4 wrap");
    seen.push_back(ksc_isa_half::idp4(32'h7F7F_7F7F, 32'h7F7F_7F7F, 32'h7FFF_FFFF, 0, 0));
    want.push_back(32'h8000_FC03);

    foreach (want[i]) begin
      checks++;
      if (seen[i] != want[i]) begin
        wrong++;
        $display("[test] SPEC SELF %s: worked value %08h, arithmetic of this test %08h", what[i],
                 want[i], seen[i]);
      end
    end
    $display("[test] %s: %0d of %0d worked packed FP16 values agree with the test's arithmetic", name,
             checks - wrong, checks);
    if (checks == 0 || wrong > 0)
      env.sb.fail($sformatf("%0d worked values differ from the test's arithmetic", wrong));
  endfunction

  // A small kernel around one instruction: a store before it, the instruction, a store after it
  function void single(string what, inst_word_t inst, int regs, trap_cause_e cause, bit open = 0,
                       bit check_after = 1);
    ksc_kernel k = new_kernel(what);
    ksc_launch_item item;
    int at;
    prologue(k);
    void'(k.add(ksc_asm::ri(OP_ISETP, 3, 1, 0, CMP_LT)));
    void'(k.add(ksc_asm::mov(3, Before)));
    void'(k.add(ksc_asm::stg(2, RowBase, 3)));
    at = k.add(inst);
    if (inst[63:58] == OP_BRA) k.patch(at, k.here());
    void'(k.add(ksc_asm::mov(3, After)));
    void'(k.add(ksc_asm::stg(2, RowBase + RowStep, 3)));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, regs);
    for (int l = 0; l < WarpSize; l++) begin
      preload(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, Untouched);
      expect_word(0, 0, item.launch.arg + RowBase + 4 * l, Before, $sformatf(
                  "%s lane %0d store ahead of the instruction", what, l));
      if (cause == TRAP_NONE)
        expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, After, $sformatf(
                    "%s lane %0d store after the instruction", what, l));
      else if (check_after)
        expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, Untouched, $sformatf(
                    "%s lane %0d store after the trap", what, l));
    end
    expect_done(item, cause, k.base + 8 * at, what, open);
  endfunction

  // Register ranges, illegal encodings and fields that are ignored
  function void decode_cases();
    int illegal_ops[$];
    opcode_e readers[$] = '{
        OP_IADD,
        OP_ISUB,
        OP_IMUL,
        OP_IMULHI,
        OP_LOP,
        OP_SHL,
        OP_SHR,
        OP_IMIN,
        OP_IMAX,
        OP_SEL,
        OP_ISETP,
        OP_ISETPU,
        OP_FADD,
        OP_FMUL,
        OP_FMIN,
        OP_FMAX,
        OP_FSETP,
        OP_STG,
        OP_STS,
        OP_IDP4,
        OP_HADD2,
        OP_HMUL2,
        OP_HFMA2,
        OP_HMIN2,
        OP_HMAX2,
        OP_F2H2,
        OP_FDOT2
    };
    opcode_e writers[$] = '{
        OP_IADD,
        OP_IMULHI,
        OP_IMAD,
        OP_LOP,
        OP_SEL,
        OP_MOV,
        OP_FADD,
        OP_FFMA,
        OP_FMAX,
        OP_F2I,
        OP_I2F,
        OP_LDS,
        OP_IDP4,
        OP_HMUL2,
        OP_HFMA2,
        OP_HMAX2,
        OP_H2F,
        OP_FDOT2
    };
    for (int n = 0; n < ksc_asm::FreeOpcodes; n++) illegal_ops.push_back(ksc_asm::free_opcode(n));

    // ra and rb at the count of 8 on every opcode that reads both, rd on writers
    foreach (readers[i]) begin
      single($sformatf("range %s ra", readers[i].name()), ksc_asm::encode(readers[i], 4, 8, 1), 8,
             TRAP_REG_RANGE);
      single($sformatf("range %s rb", readers[i].name()), ksc_asm::encode(readers[i], 4, 1, 8), 8,
             TRAP_REG_RANGE);
    end
    foreach (writers[i]) begin
      word_t low = writers[i] == OP_LDS ? 32'h0 : ksc_asm::rform(1);
      single($sformatf("range %s rd", writers[i].name()), ksc_asm::encode(
             writers[i], 8, 2, 1, 0, 0, low), 8, TRAP_REG_RANGE);
    end
    single("range i2f ra", ksc_asm::i2f(4, 8, 0), 8, TRAP_REG_RANGE);
    single("range ldg ra", ksc_asm::ldg(4, 8, 0), 8, TRAP_REG_RANGE);
    single("range imad ra", ksc_asm::imad(4, 8, 1, 1), 8, TRAP_REG_RANGE);

    // Register numbers at and above the count of 8, read and written
    single("range iadd rd", ksc_asm::iadd(8, 1, 1), 8, TRAP_REG_RANGE);
    single("range iadd ra", ksc_asm::iadd(4, 8, 1), 8, TRAP_REG_RANGE);
    single("range iadd rb", ksc_asm::iadd(4, 1, 63), 8, TRAP_REG_RANGE);
    single("range iadd.i rb unread", ksc_asm::encode(OP_IADD, 4, 1, 63, 1, 0, 5), 8, TRAP_NONE);
    single("range imad rc", ksc_asm::imad(4, 1, 1, 8), 8, TRAP_REG_RANGE);
    single("range ffma rc", ksc_asm::ffma(4, 1, 1, 63), 8, TRAP_REG_RANGE);
    single("range fadd rc unread", ksc_asm::encode(OP_FADD, 4, 1, 1, 0, 0, ksc_asm::rform(63)), 8,
           TRAP_NONE);
    single("range fsetp rb b_imm ignored", ksc_asm::encode(OP_FSETP, 0, 1, 8, 1, 0), 8,
           TRAP_REG_RANGE);
    single("range mov ra unread", ksc_asm::encode(OP_MOV, 4, 63, 1, 0, 0), 8, TRAP_NONE);
    single("range mov rb", ksc_asm::movr(4, 8), 8, TRAP_REG_RANGE);
    single("range mov.i rb unread", ksc_asm::encode(OP_MOV, 4, 63, 63, 1, 0, 7), 8, TRAP_NONE);
    single("range sel rb", ksc_asm::rr(OP_SEL, 4, 1, 9, 0), 8, TRAP_REG_RANGE);
    single("range isetp rd is a predicate", ksc_asm::encode(OP_ISETP, 63, 1, 1), 8, TRAP_NONE);
    single("range psetp fields are predicates", ksc_asm::encode(OP_PSETP, 63, 62, 61, 0, 1), 8,
           TRAP_NONE);
    single("range s2r rd", ksc_asm::s2r(8, SR_LANE), 8, TRAP_REG_RANGE);
    single("range s2r ra unread", ksc_asm::encode(OP_S2R, 4, 63, 63, 0, 0), 8, TRAP_NONE);
    single("range f2i rb unread", ksc_asm::encode(OP_F2I, 4, 1, 63, 0, 0), 8, TRAP_NONE);
    single("range ldg rd", ksc_asm::ldg(8, 2, RowBase), 8, TRAP_REG_RANGE);
    single("range ldg rb unread", ksc_asm::encode(OP_LDG, 4, 2, 63, 0, 0, RowBase), 8, TRAP_NONE);
    single("range stg rb", ksc_asm::stg(2, RowBase + 2 * RowStep, 8), 8, TRAP_REG_RANGE);
    single("range sts ra", ksc_asm::sts(40, 0, 1), 8, TRAP_REG_RANGE);
    single("range bra fields unread", ksc_asm::encode(OP_BRA, 63, 63, 63, 1, 7, 0), 8, TRAP_NONE,
           0);
    single("range count 64", ksc_asm::iadd(63, 1, 1), 64, TRAP_NONE);
    single("range count 13 r12", ksc_asm::iadd(12, 1, 1), 13, TRAP_NONE);
    single("range count 13 r13", ksc_asm::iadd(13, 1, 1), 13, TRAP_REG_RANGE);
    single("range count 5 r5", ksc_asm::iadd(4, 5, 1), 5, TRAP_REG_RANGE);
    single("range count 57 r57", ksc_asm::ffma(4, 1, 1, 57), 57, TRAP_REG_RANGE);
    single("range guarded off", ksc_asm::guard(ksc_asm::iadd(4, 1, 9), 3), 8, TRAP_REG_RANGE);

    // Opcodes outside the table
    foreach (illegal_ops[i]) begin
      single($sformatf("illegal opcode %02h", illegal_ops[i]), ksc_asm::encode(
             opcode_e'(illegal_ops[i]), 4, 1, 1), 8, TRAP_ILLEGAL);
    end

    // func values outside the listed set
    single("illegal imulhi func 2", ksc_asm::rr(OP_IMULHI, 4, 1, 1, 2), 8, TRAP_ILLEGAL);
    single("illegal lop func 4", ksc_asm::rr(OP_LOP, 4, 1, 1, 4), 8, TRAP_ILLEGAL);
    single("illegal shl func 1", ksc_asm::rr(OP_SHL, 4, 1, 1, 1), 8, TRAP_ILLEGAL);
    single("illegal shr func 2", ksc_asm::rr(OP_SHR, 4, 1, 1, 2), 8, TRAP_ILLEGAL);
    single("illegal imin func 2", ksc_asm::rr(OP_IMIN, 4, 1, 1, 2), 8, TRAP_ILLEGAL);
    single("illegal imax func 7", ksc_asm::rr(OP_IMAX, 4, 1, 1, 7), 8, TRAP_ILLEGAL);
    single("illegal isetp func 6", ksc_asm::rr(OP_ISETP, 0, 1, 1, 6), 8, TRAP_ILLEGAL);
    single("illegal isetpu func 7", ksc_asm::rr(OP_ISETPU, 0, 1, 1, 7), 8, TRAP_ILLEGAL);
    single("illegal s2r func 6", ksc_asm::encode(OP_S2R, 4, 0, 0, 0, 6), 8, TRAP_ILLEGAL);
    single("illegal psetp func 3", ksc_asm::encode(OP_PSETP, 0, 1, 2, 0, 3), 8, TRAP_ILLEGAL);
    single("illegal f2i func 2", ksc_asm::encode(OP_F2I, 4, 1, 0, 0, 2), 8, TRAP_ILLEGAL);
    single("illegal i2f func 7", ksc_asm::encode(OP_I2F, 4, 1, 0, 0, 7), 8, TRAP_ILLEGAL);
    single("illegal imad b_imm", ksc_asm::encode(OP_IMAD, 4, 1, 1, 1), 8, TRAP_ILLEGAL);
    single("illegal guarded off", ksc_asm::guard(ksc_asm::rr(OP_LOP, 4, 1, 1, 5), 3), 8,
           TRAP_ILLEGAL);

    // Rounding modes 5 to 7 on every rounding opcode
    for (int rm = 5; rm < 8; rm++) begin
      single($sformatf("illegal fadd rm %0d", rm), ksc_asm::encode(
             OP_FADD, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal fmul rm %0d", rm), ksc_asm::encode(
             OP_FMUL, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal ffma rm %0d", rm), ksc_asm::encode(
             OP_FFMA, 4, 1, 1, 0, 0, ksc_asm::rform(1, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal f2i rm %0d", rm), ksc_asm::encode(
             OP_F2I, 4, 1, 0, 0, 1, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal i2f rm %0d", rm), ksc_asm::encode(
             OP_I2F, 4, 1, 0, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
    end

    // Packed FP16 and dot-product fields outside the listed set
    for (int rm = 5; rm < 8; rm++) begin
      single($sformatf("illegal hadd2 rm %0d", rm), ksc_asm::encode(
             OP_HADD2, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal hmul2 rm %0d", rm), ksc_asm::encode(
             OP_HMUL2, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal hfma2 rm %0d", rm), ksc_asm::encode(
             OP_HFMA2, 4, 1, 1, 0, 0, ksc_asm::rform(1, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal f2h2 rm %0d", rm), ksc_asm::encode(
             OP_F2H2, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("illegal fdot2 rm %0d", rm), ksc_asm::encode(
             OP_FDOT2, 4, 1, 1, 0, 0, ksc_asm::rform(1, rm)), 8, TRAP_ILLEGAL);
      single($sformatf("legal hmin2 rm %0d", rm), ksc_asm::encode(
             OP_HMIN2, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_NONE);
      single($sformatf("legal hmax2 rm %0d", rm), ksc_asm::encode(
             OP_HMAX2, 4, 1, 1, 0, 0, ksc_asm::rform(0, rm)), 8, TRAP_NONE);
      single($sformatf("legal h2f rm %0d", rm), ksc_asm::encode(
             OP_H2F, 4, 1, 0, 0, 1, ksc_asm::rform(0, rm)), 8, TRAP_NONE);
      single($sformatf("legal idp4 rm %0d", rm), ksc_asm::encode(
             OP_IDP4, 4, 1, 1, 0, 3, ksc_asm::rform(1, rm)), 8, TRAP_NONE);
    end
    for (int f = 2; f < 8; f++) begin
      single($sformatf("illegal h2f func %0d", f), ksc_asm::encode(OP_H2F, 4, 1, 0, 0, f), 8,
             TRAP_ILLEGAL);
    end
    for (int f = 4; f < 8; f++) begin
      single($sformatf("illegal idp4 func %0d", f), ksc_asm::encode(
             OP_IDP4, 4, 1, 1, 0, f, ksc_asm::rform(1)), 8, TRAP_ILLEGAL);
    end
    single("illegal idp4 b_imm", ksc_asm::encode(OP_IDP4, 4, 1, 1, 1, 0, ksc_asm::rform(1)), 8,
           TRAP_ILLEGAL);
    single("illegal idp4 b_imm func 3", ksc_asm::encode(OP_IDP4, 4, 1, 1, 1, 3, ksc_asm::rform(1)),
           8, TRAP_ILLEGAL);
    single("illegal guarded off fdot2 rm 6", ksc_asm::guard(ksc_asm::encode(
           OP_FDOT2, 4, 1, 1, 0, 0, ksc_asm::rform(1, 6)), 3), 8, TRAP_ILLEGAL);
    single("illegal hfma2 rm 5 with rc out of range", ksc_asm::encode(
           OP_HFMA2, 4, 1, 1, 0, 0, ksc_asm::rform(40, 5)), 8, TRAP_ILLEGAL);
    single("illegal idp4 b_imm with rd out of range", ksc_asm::encode(
           OP_IDP4, 9, 1, 1, 1, 0, ksc_asm::rform(1)), 8, TRAP_ILLEGAL);
    single("legal hadd2 b_imm func 7", ksc_asm::encode(
           OP_HADD2, 4, 1, 1, 1, 7, ksc_asm::rform(0, RM_RMM, 1, 1)), 8, TRAP_NONE);
    single("legal fdot2 b_imm func 7", ksc_asm::encode(
           OP_FDOT2, 4, 1, 1, 1, 7, ksc_asm::rform(1, RM_RUP, 1, 1)), 8, TRAP_NONE);
    single("legal f2h2 func 5", ksc_asm::encode(OP_F2H2, 4, 1, 1, 0, 5, ksc_asm::rform(0, RM_RDN)),
           8, TRAP_NONE);

    // Every packed opcode with its guard false on every thread
    single("guarded off idp4", ksc_asm::guard(ksc_asm::idp4(4, 1, 1, 1, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off hadd2", ksc_asm::guard(ksc_asm::hadd2(4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off hmul2", ksc_asm::guard(ksc_asm::hmul2(4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off hfma2", ksc_asm::guard(ksc_asm::hfma2(4, 1, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off hmin2", ksc_asm::guard(ksc_asm::hminmax2(0, 4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off hmax2", ksc_asm::guard(ksc_asm::hminmax2(1, 4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off f2h2", ksc_asm::guard(ksc_asm::f2h2(4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off h2f", ksc_asm::guard(ksc_asm::h2f(4, 1, 1), 3), 8, TRAP_NONE);
    single("guarded off fdot2", ksc_asm::guard(ksc_asm::fdot2(4, 1, 1, 1), 3), 8, TRAP_NONE);

    // Sources of the packed opcodes: rc only where read, rb also under b_imm, ra alone on H2F
    single("range hfma2 rc", ksc_asm::hfma2(4, 1, 1, 8), 8, TRAP_REG_RANGE);
    single("range fdot2 rc", ksc_asm::fdot2(4, 1, 1, 63), 8, TRAP_REG_RANGE);
    single("range idp4 rc", ksc_asm::idp4(4, 1, 1, 8), 8, TRAP_REG_RANGE);
    single("range hadd2 rc unread", ksc_asm::encode(OP_HADD2, 4, 1, 1, 0, 0, ksc_asm::rform(63)), 8,
           TRAP_NONE);
    single("range hmin2 rc unread", ksc_asm::encode(OP_HMIN2, 4, 1, 1, 0, 0, ksc_asm::rform(63)), 8,
           TRAP_NONE);
    single("range f2h2 rc unread", ksc_asm::encode(OP_F2H2, 4, 1, 1, 0, 0, ksc_asm::rform(63)), 8,
           TRAP_NONE);
    single("range hmul2 rb b_imm ignored", ksc_asm::encode(OP_HMUL2, 4, 1, 8, 1, 0), 8,
           TRAP_REG_RANGE);
    single("range h2f ra", ksc_asm::h2f(4, 8, 0), 8, TRAP_REG_RANGE);
    single("range h2f rb rc unread", ksc_asm::encode(OP_H2F, 4, 1, 63, 0, 1, ksc_asm::rform(63)), 8,
           TRAP_NONE);
    single("range hadd2 rd", ksc_asm::hadd2(8, 1, 1), 8, TRAP_REG_RANGE);
    single("range f2h2 rd", ksc_asm::f2h2(63, 1, 1), 8, TRAP_REG_RANGE);

    // Legal encodings with odd fields
    single("legal fsetp func 7", ksc_asm::encode(OP_FSETP, 0, 1, 1, 0, 7), 8, TRAP_NONE);
    single("legal nop fields", ksc_asm::encode(OP_NOP, 63, 63, 63, 1, 7, '1), 8, TRAP_NONE);
    single("legal sel func 7", ksc_asm::rr(OP_SEL, 4, 1, 1, 7), 8, TRAP_NONE);
    single("legal imad func 7", ksc_asm::encode(OP_IMAD, 4, 1, 1, 0, 7, ksc_asm::rform(1)), 8,
           TRAP_NONE);
    single("legal s2r b_imm", ksc_asm::encode(OP_S2R, 4, 0, 0, 1, 5, '1), 8, TRAP_NONE);

    // Open point: a trapping pair of an illegal field and a register out of range
    single("open imad b_imm with rc out of range", ksc_asm::encode(
           OP_IMAD, 4, 1, 1, 1, 0, ksc_asm::rform(40)), 8, TRAP_ILLEGAL, 1);
  endfunction

  // Address forming, alignment, store collisions and the shared spaces
  function void memory_cases();
    ksc_kernel k;
    ksc_launch_item item;
    int at;
    word_t base;

    // a + imm wraps modulo 2^32
    k = new_kernel("mem_wrap");
    prologue(k);
    void'(k.add(ksc_asm::iaddi(4, 2, 32'h9000_0000)));
    void'(k.add(ksc_asm::iaddi(5, 1, 32'h0000_0700)));
    void'(k.add(ksc_asm::stg(4, 32'h7000_0000 + RowBase, 5)));
    void'(k.add(ksc_asm::ldg(6, 4, 32'h7000_0000 + RowBase)));
    void'(k.add(ksc_asm::iaddi(6, 6, 1)));
    void'(k.add(ksc_asm::stg(2, RowBase + RowStep, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    for (int l = 0; l < WarpSize; l++) begin
      expect_word(0, 0, item.launch.arg + RowBase + 4 * l, 32'h700 + l, $sformatf(
                  "mem_wrap lane %0d store at a + imm modulo 2^32", l));
      expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, 32'h701 + l, $sformatf(
                  "mem_wrap lane %0d load at a + imm modulo 2^32", l));
    end
    expect_done(item, TRAP_NONE, 0, "mem_wrap");

    // A guarded load writes only its threads, and b_imm leaves the offset of LDG as it is
    k = new_kernel("mem_guarded_load");
    prologue(k);
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(1, 5, 0, CMP_EQ)));
    void'(k.add(ksc_asm::mov(6, Untouched)));
    void'(k.add(ksc_asm::guard(ksc_asm::ldg(6, 2, RowBase), 1)));
    void'(k.add(ksc_asm::stg(2, RowBase + RowStep, 6)));
    void'(k.add(ksc_asm::encode(OP_LDG, 7, 2, 0, 1, 7, RowBase)));
    void'(k.add(ksc_asm::stg(2, RowBase + 2 * RowStep, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    for (int l = 0; l < WarpSize; l++) begin
      preload(0, 0, item.launch.arg + RowBase + 4 * l, 32'h1111_0000 + l);
      expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l,
                  l % 2 == 0 ? 32'h1111_0000 + l : Untouched, $sformatf(
                  "mem_guarded_load lane %0d guarded load", l));
      expect_word(0, 0, item.launch.arg + RowBase + 2 * RowStep + 4 * l, 32'h1111_0000 + l,
                  $sformatf("mem_guarded_load lane %0d LDG with b_imm set", l));
    end
    expect_done(item, TRAP_NONE, 0, "mem_guarded_load");

    // Store collisions: every thread, the even threads, and a launch mask without lane 31
    for (int n = 0; n < 3; n++) begin
      mask_t mask = n == 2 ? 32'h3FFF_FFFF : '1;
      int top = n == 0 ? 31 : (n == 1 ? 30 : 29);
      k = new_kernel($sformatf("mem_collide_%0d", n));
      prologue(k);
      void'(k.add(ksc_asm::ri(OP_IMUL, 4, 1, 3)));
      void'(k.add(ksc_asm::iaddi(4, 4, 7)));
      void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
      void'(k.add(ksc_asm::isetpi(1, 5, 0, CMP_EQ)));
      void'(k.add(
          n == 1 ? ksc_asm::guard(ksc_asm::stg(3, RowBase, 4), 1) : ksc_asm::stg(3, RowBase, 4)
      ));
      void'(k.add(ksc_asm::ldg(6, 3, RowBase)));
      void'(k.add(ksc_asm::stg(2, RowBase + RowStep, 6)));
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8, mask);
      expect_word(0, 0, item.launch.arg + RowBase, 3 * top + 7, $sformatf(
                  "mem_collide_%0d one word from all threads, lane %0d wins", n, top));
      for (int l = 0; l < WarpSize; l++) begin
        if (mask[l])
          expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, 3 * top + 7, $sformatf(
                      "mem_collide_%0d lane %0d load after the colliding store", n, l));
      end
      expect_done(item, TRAP_NONE, 0, $sformatf("mem_collide_%0d", n));
    end

    // Misaligned: one thread of a load, the top thread of a store, a guarded-off thread, shared
    for (int n = 0; n < 5; n++) begin
      k = new_kernel($sformatf("mem_align_%0d", n));
      prologue(k);
      void'(k.add(ksc_asm::isetpi(1, 1, 5, CMP_EQ)));
      void'(k.add(ksc_asm::iaddi(4, 2, 0)));
      void'(k.add(
          ksc_asm::guard(
              ksc_asm::iaddi(4, 2, n == 1 ? 32'h0000_0002 : 32'h0000_0001), n == 1 ? 2 : 1)
      ));
      if (n == 1) begin
        void'(k.add(ksc_asm::isetpi(2, 1, 31, CMP_EQ)));
        void'(k.add(ksc_asm::guard(ksc_asm::iaddi(4, 2, 32'h0000_0002), 2)));
      end
      void'(k.add(ksc_asm::mov(5, Before)));
      case (n)
        0: at = k.add(ksc_asm::ldg(6, 4, RowBase));
        1: at = k.add(ksc_asm::stg(4, RowBase, 5));
        2: at = k.add(ksc_asm::guard(ksc_asm::stg(4, RowBase, 5), 1, 1));
        3: at = k.add(ksc_asm::lds(6, 4, 32'h100));
        default: at = k.add(ksc_asm::stg(4, RowBase + 2, 5));
      endcase
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      for (int l = 0; l < WarpSize; l++) begin
        preload(0, 0, item.launch.arg + RowBase + 4 * l, Untouched);
        if (n == 1 || n == 4)
          expect_word(0, 0, item.launch.arg + RowBase + 4 * l, Untouched, $sformatf(
                      "mem_align_%0d lane %0d word of a misaligned store", n, l));
        if (n == 2)
          expect_word(0, 0, item.launch.arg + RowBase + 4 * l, l == 5 ? Untouched : Before,
                      $sformatf(
                      "mem_align_2 lane %0d store with the misaligned thread guarded off", l));
      end
      expect_done(item, n == 2 ? TRAP_NONE : TRAP_MISALIGNED, k.base + 8 * at, $sformatf(
                  "mem_align_%0d", n));
    end

    // The oldest of two traps is reported: a misaligned access ahead of a decode trap
    for (int n = 0; n < 3; n++) begin
      k = new_kernel($sformatf("mem_oldest_trap_%0d", n));
      prologue(k);
      void'(k.add(ksc_asm::mov(5, Before)));
      at = k.add(n == 2 ? ksc_asm::stg(2, RowBase + 1, 5) : ksc_asm::ldg(6, 2, RowBase + 3));
      case (n)
        0: void'(k.add(ksc_asm::encode(opcode_e'(6'h3E), 4, 1, 1)));
        1: void'(k.add(ksc_asm::iadd(40, 1, 1)));
        default: void'(k.add(ksc_asm::ldg(6, 2, RowBase + 2)));
      endcase
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_done(item, TRAP_MISALIGNED, k.base + 8 * at, $sformatf("mem_oldest_trap_%0d", n));
    end

    // A load ahead of a store to its word sees the old value
    k = new_kernel("mem_load_then_store");
    prologue(k);
    void'(k.add(ksc_asm::ldg(6, 2, RowBase)));
    void'(k.add(ksc_asm::mov(5, After)));
    void'(k.add(ksc_asm::stg(2, RowBase, 5)));
    void'(k.add(ksc_asm::stg(2, RowBase + RowStep, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    for (int l = 0; l < WarpSize; l++) begin
      preload(0, 0, item.launch.arg + RowBase + 4 * l, 32'h2222_0000 + l);
      expect_word(0, 0, item.launch.arg + RowBase + 4 * l, After, $sformatf(
                  "mem_load_then_store lane %0d word after the store", l));
      expect_word(0, 0, item.launch.arg + RowBase + RowStep + 4 * l, 32'h2222_0000 + l, $sformatf(
                  "mem_load_then_store lane %0d load ahead of the store", l));
    end
    expect_done(item, TRAP_NONE, 0, "mem_load_then_store");

    // The same shared address in two partitions names two words
    base = 32'h0000_4000;
    for (int p = 0; p < 2; p++) begin
      k = new_kernel($sformatf("mem_shared_part%0d", p));
      prologue(k);
      void'(k.add(ksc_asm::shli(4, 1, 2)));
      void'(k.add(ksc_asm::s2r(5, SR_PARTITION)));
      void'(k.add(ksc_asm::shli(5, 5, 8)));
      void'(k.add(ksc_asm::iadd(5, 5, 1)));
      void'(k.add(ksc_asm::sts(4, base, 5)));
      for (int n = 0; n < 8; n++) void'(k.add(ksc_asm::nop()));
      void'(k.add(ksc_asm::lds(6, 4, base)));
      void'(k.add(ksc_asm::stg(2, RowBase, 6)));
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, p, 8);
      for (int l = 0; l < WarpSize; l++) begin
        expect_word(1, p, base + 4 * l, (p << 8) + l, $sformatf(
                    "mem_shared partition %0d lane %0d shared word", p, l));
        expect_word(0, 0, item.launch.arg + RowBase + 4 * l, (p << 8) + l, $sformatf(
                    "mem_shared partition %0d lane %0d load of its own word", p, l));
      end
      expect_done(item, TRAP_NONE, 0, $sformatf("mem_shared_part%0d", p));
    end
  endfunction

  // Store the lane plus a tag from every thread that reaches a point
  function void mark(ksc_kernel k, int row, word_t tag);
    void'(k.add(ksc_asm::iaddi(4, 1, tag)));
    void'(k.add(ksc_asm::stg(2, RowBase + RowStep * row, 4)));
  endfunction

  // Expect the tag in the lanes of a mask, and the preload elsewhere
  function void expect_marks(ksc_launch_item item, int row, mask_t lanes, word_t tag, string what);
    for (int l = 0; l < WarpSize; l++) begin
      preload(0, 0, item.launch.arg + RowBase + RowStep * row + 4 * l, Untouched);
      expect_word(0, 0, item.launch.arg + RowBase + RowStep * row + 4 * l,
                  lanes[l] ? tag + l : Untouched, $sformatf("%s lane %0d row %0d", what, l, row));
    end
  endfunction

  // Branch, SSY, SYNC and EXIT rules
  function void divergence_cases();
    ksc_kernel k;
    ksc_launch_item item;
    int at;
    int join_ssy;
    int branch;
    int skip;
    mask_t even = 32'h5555_5555;

    // A guard that is false everywhere is ignored by SSY and SYNC
    k = new_kernel("div_guard_ssy_sync");
    prologue(k);
    void'(k.add(ksc_asm::isetpi(0, 1, 0, CMP_LT)));
    join_ssy = k.add(ksc_asm::guard(ksc_asm::ssy(0), 0));
    void'(k.add(ksc_asm::guard(ksc_asm::sync(), 0)));
    mark(k, 0, 32'h100);
    k.patch(join_ssy, k.here());
    mark(k, 1, 32'h200);
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, '0, 32'h100, "div_guard_ssy_sync skipped by the pop");
    expect_marks(item, 1, '1, 32'h200, "div_guard_ssy_sync at the reconvergence point");
    expect_done(item, TRAP_NONE, 0, "div_guard_ssy_sync");

    // A uniform branch inside a divergent path jumps without a push
    k = new_kernel("div_uniform_inside");
    prologue(k);
    join_ssy = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    mark(k, 0, 32'h300);
    skip = k.add(ksc_asm::bra(0));
    mark(k, 1, 32'h400);
    k.patch(branch, k.here());
    mark(k, 2, 32'h500);
    void'(k.add(ksc_asm::sync()));
    k.patch(skip, k.here());
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    mark(k, 3, 32'h600);
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, ~even, 32'h300, "div_uniform_inside odd path");
    expect_marks(item, 1, '0, 32'h400, "div_uniform_inside skipped by the uniform branch");
    expect_marks(item, 2, even, 32'h500, "div_uniform_inside even path");
    expect_marks(item, 3, '1, 32'h600, "div_uniform_inside after reconvergence");
    expect_done(item, TRAP_NONE, 0, "div_uniform_inside");

    // EXIT of the whole active mask pops to the other path; EXIT and BRA with nobody continue
    k = new_kernel("div_exit_pop");
    prologue(k);
    void'(k.add(ksc_asm::isetpi(3, 1, 0, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 3)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 3));
    mark(k, 0, 32'h700);
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
    skip = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    mark(k, 1, 32'h800);
    void'(k.add(ksc_asm::exit_warp()));
    k.patch(skip, k.here());
    mark(k, 2, 32'h900);
    void'(k.add(ksc_asm::exit_warp()));
    k.patch(branch, k.here());
    mark(k, 3, 32'hA00);
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, '1, 32'h700, "div_exit_pop after an EXIT and a BRA of no thread");
    expect_marks(item, 1, ~even, 32'h800, "div_exit_pop odd path after the even threads exit");
    expect_marks(item, 2, even, 32'h900, "div_exit_pop even path");
    expect_marks(item, 3, '0, 32'hA00, "div_exit_pop target of a BRA of no thread");
    expect_done(item, TRAP_NONE, 0, "div_exit_pop");

    // A partial EXIT at the top level leaves the other threads running
    k = new_kernel("div_exit_partial");
    prologue(k);
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 0)));
    mark(k, 0, 32'hE00);
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, ~even, 32'hE00, "div_exit_partial threads left after the EXIT");
    expect_done(item, TRAP_NONE, 0, "div_exit_partial");

    // An entry whose threads have all exited is popped in turn
    k = new_kernel("div_pop_in_turn");
    prologue(k);
    join_ssy = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    skip   = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::exit_warp()));
    k.patch(skip, k.here());
    mark(k, 0, 32'hF00);
    void'(k.add(ksc_asm::exit_warp()));
    k.patch(branch, k.here());
    void'(k.add(ksc_asm::sync()));
    k.patch(join_ssy, k.here());
    mark(k, 1, 32'hF80);
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, '0, 32'hF00, "div_pop_in_turn target of the exited entry");
    expect_marks(item, 1, even, 32'hF80, "div_pop_in_turn reconvergence of the even threads");
    expect_done(item, TRAP_NONE, 0, "div_pop_in_turn");

    // An empty active mask with an empty stack and threads left traps with stack underflow
    k = new_kernel("div_lost_threads");
    prologue(k);
    void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
    void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
    branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0));
    mark(k, 0, 32'hB00);
    at = k.add(ksc_asm::exit_warp());
    k.patch(branch, k.here());
    void'(k.add(ksc_asm::sync()));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, ~even, 32'hB00, "div_lost_threads odd threads after the pop");
    expect_done(item, TRAP_STACK_UNF, k.base + 8 * at, "div_lost_threads");

    // SYNC on an empty stack
    k = new_kernel("div_sync_empty");
    prologue(k);
    mark(k, 0, 32'hC00);
    at = k.add(ksc_asm::sync());
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    expect_marks(item, 0, '1, 32'hC00, "div_sync_empty before the pop");
    expect_done(item, TRAP_STACK_UNF, k.base + 8 * at, "div_sync_empty");

    // Sixteen entries fit; the seventeenth SSY and a divergent BRA at depth 16 overflow, and a
    // branch that all active threads take (launch mask 0000ffff) or none takes pushes nothing
    for (int n = 0; n < 5; n++) begin
      mask_t mask = n == 3 ? 32'h0000_FFFF : '1;
      k = new_kernel($sformatf("div_depth_%0d", n));
      prologue(k);
      void'(k.add(ksc_asm::ri(OP_LOP, 5, 1, 1, LOP_AND)));
      void'(k.add(ksc_asm::isetpi(0, 5, 0, CMP_EQ)));
      for (int d = 0; d < 16; d++) void'(k.add(ksc_asm::ssy(k.here() + 8)));
      at = -1;
      if (n == 1) at = k.add(ksc_asm::ssy(k.here() + 8));
      if (n == 2) at = k.add(ksc_asm::guard(ksc_asm::bra(k.here() + 8), 0));
      if (n == 3) begin
        void'(k.add(ksc_asm::isetpi(1, 1, 16, CMP_LT)));
        void'(k.add(ksc_asm::guard(ksc_asm::bra(k.here() + 24), 1)));
        mark(k, 1, 32'hD80);
      end
      if (n == 4) begin
        void'(k.add(ksc_asm::isetpi(1, 1, 0, CMP_LT)));
        void'(k.add(ksc_asm::guard(ksc_asm::bra(k.here() + 8), 1)));
      end
      mark(k, 0, 32'hD00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8, mask);
      if (n == 0 || n >= 3)
        expect_marks(item, 0, mask, 32'hD00, $sformatf("div_depth_%0d after sixteen entries", n));
      if (n == 3) expect_marks(item, 1, '0, 32'hD80, "div_depth_3 skipped by the uniform branch");
      expect_done(item, n == 1 || n == 2 ? TRAP_STACK_OVF : TRAP_NONE, at < 0 ? 0 : k.base + 8 * at,
                  $sformatf("div_depth_%0d", n));
    end

  endfunction

  // A store over two lines, the second answering with an error, takes effect on the first
  function void mem_error_cases();
    ksc_kernel k;
    ksc_launch_item item;
    int at;
    k = new_kernel("mem_error_half");
    prologue(k);
    void'(k.add(ksc_asm::shli(4, 1, 3)));
    void'(k.add(ksc_asm::iadd(4, 4, 3)));
    void'(k.add(ksc_asm::iaddi(5, 1, 32'h0000_0C00)));
    at = k.add(ksc_asm::stg(4, RowBase, 5));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 0, 8);
    env.mem.mark_bad(0, 0, item.launch.arg + RowBase + 32'h80);
    env.model_mem.mark_bad(0, 0, item.launch.arg + RowBase + 32'h80);
    for (int l = 0; l < 16; l++) begin
      preload(0, 0, item.launch.arg + RowBase + 8 * l, Untouched);
      expect_word(0, 0, item.launch.arg + RowBase + 8 * l, 32'hC00 + l, $sformatf(
                  "mem_error_half lane %0d store to the line without error", l));
    end
    expect_done(item, TRAP_MEM_ERR, k.base + 8 * at, "mem_error_half");
  endfunction

  // Branch and SSY targets and start PCs with low bits set, which are ignored
  function void open_cases();
    ksc_kernel k;
    ksc_launch_item item;
    int branch;
    int at;
    string what;

    // Branch to a NOP four bytes below its target
    k = new_kernel("open_bra_unaligned");
    prologue(k);
    branch = k.add(ksc_asm::bra(0));
    void'(k.add(ksc_asm::exit_warp()));
    void'(k.add(ksc_asm::nop()));
    void'(k.add(ksc_asm::exit_warp()));
    k.patch(branch, k.base + 8 * 6 + 4);
    item = place_launch(k, 0, 8);
    expect_done(item, TRAP_NONE, 0, "open_bra_unaligned");

    for (int low = 1; low < 8; low++) begin
      // Take a uniform branch
      what = $sformatf("open_bra_uniform_%0d", low);
      k = new_kernel(what);
      prologue(k);
      branch = k.add(ksc_asm::bra(0));
      mark(k, 1, 32'hE80);
      void'(k.add(ksc_asm::exit_warp()));
      k.patch(branch, k.here() + low);
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_marks(item, 0, '1, 32'hE00, {what, " at the target"});
      expect_marks(item, 1, '0, 32'hE80, {what, " after the branch"});
      expect_done(item, TRAP_NONE, 0, what);

      // Skip a branch whose guard is false everywhere
      what = $sformatf("open_bra_not_taken_%0d", low);
      k = new_kernel(what);
      prologue(k);
      void'(k.add(ksc_asm::isetpi(1, 1, 0, CMP_LT)));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
      mark(k, 1, 32'hE80);
      void'(k.add(ksc_asm::exit_warp()));
      k.patch(branch, k.here() + low);
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_marks(item, 0, '0, 32'hE00, {what, " at the target"});
      expect_marks(item, 1, '1, 32'hE80, {what, " after the branch"});
      expect_done(item, TRAP_NONE, 0, what);

      // Split the warp, the low half at the target
      what = $sformatf("open_bra_divergent_%0d", low);
      k = new_kernel(what);
      prologue(k);
      void'(k.add(ksc_asm::isetpi(1, 1, 16, CMP_LT)));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
      mark(k, 1, 32'hE80);
      void'(k.add(ksc_asm::exit_warp()));
      k.patch(branch, k.here() + low);
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_marks(item, 0, 32'h0000_FFFF, 32'hE00, {what, " at the target"});
      expect_marks(item, 1, 32'hFFFF_0000, 32'hE80, {what, " after the branch"});
      expect_done(item, TRAP_NONE, 0, what);

      // Reconverge a split warp at an SSY target
      what = $sformatf("open_ssy_divergent_%0d", low);
      k = new_kernel(what);
      prologue(k);
      void'(k.add(ksc_asm::isetpi(1, 1, 16, CMP_LT)));
      at = k.add(ksc_asm::ssy(0));
      branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
      mark(k, 1, 32'hE80);
      void'(k.add(ksc_asm::sync()));
      k.patch(branch, k.here());
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::sync()));
      k.patch(at, k.here() + low);
      mark(k, 2, 32'hF00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_marks(item, 0, 32'h0000_FFFF, 32'hE00, {what, " taken path"});
      expect_marks(item, 1, 32'hFFFF_0000, 32'hE80, {what, " other path"});
      expect_marks(item, 2, '1, 32'hF00, {what, " at the reconvergence point"});
      expect_done(item, TRAP_NONE, 0, what);

      // Pop a uniform SSY entry
      what = $sformatf("open_ssy_uniform_%0d", low);
      k = new_kernel(what);
      prologue(k);
      at = k.add(ksc_asm::ssy(0));
      void'(k.add(ksc_asm::sync()));
      mark(k, 1, 32'hE80);
      void'(k.add(ksc_asm::exit_warp()));
      k.patch(at, k.here() + low);
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      expect_marks(item, 0, '1, 32'hE00, {what, " at the reconvergence point"});
      expect_marks(item, 1, '0, 32'hE80, {what, " after the SYNC"});
      expect_done(item, TRAP_NONE, 0, what);

      // Trap at the target of a uniform branch, a split branch and an SSY
      for (int n = 0; n < 4; n++) begin
        what = $sformatf("open_trap_%0d_%0d", n, low);
        k = new_kernel(what);
        prologue(k);
        void'(k.add(ksc_asm::isetpi(1, 1, 16, CMP_LT)));
        case (n)
          0, 1: branch = k.add(ksc_asm::bra(0));
          2: branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 1));
          default: begin
            branch = k.add(ksc_asm::ssy(0));
            void'(k.add(ksc_asm::sync()));
          end
        endcase
        void'(k.add(ksc_asm::exit_warp()));
        k.patch(branch, k.here() + low);
        if (n == 1) at = k.add(ksc_asm::ldg(5, 2, 1));
        else at = k.add(ksc_asm::encode(opcode_e'(6'h1E), 4, 1, 1));
        void'(k.add(ksc_asm::exit_warp()));
        item = place_launch(k, 0, 8);
        expect_done(item, n == 1 ? TRAP_MISALIGNED : TRAP_ILLEGAL, k.base + 8 * at, what);
      end

      // Start a warp four bytes into its first instruction
      what = $sformatf("open_start_%0d", low);
      k = new_kernel(what);
      prologue(k);
      mark(k, 0, 32'hE00);
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      item.launch.pc = k.base + low;
      expect_marks(item, 0, '1, 32'hE00, {what, " after the start"});
      expect_done(item, TRAP_NONE, 0, what);

      what = $sformatf("open_start_trap_%0d", low);
      k = new_kernel(what);
      at = k.add(ksc_asm::encode(opcode_e'(6'h1E), 4, 1, 1));
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 8);
      item.launch.pc = k.base + low;
      expect_done(item, TRAP_ILLEGAL, k.base + 8 * at, what);
    end
  endfunction

  // Registers and predicates are zero at the start, even in a slot that ran a warp before. A BAR
  // whose guard is false still waits for the other warp of its CTA, which uses CTA 7 of partition 1
  // alone.
  function void start_state_cases();
    ksc_kernel k;
    ksc_launch_item item;
    ksc_launch_item waiter;
    word_t flag;

    for (int n = 0; n < 10; n++) begin
      k = new_kernel($sformatf("start_state_%0d", n));
      void'(k.add(ksc_asm::s2r(1, SR_LANE)));
      void'(k.add(ksc_asm::shli(2, 1, 2)));
      void'(k.add(ksc_asm::s2r(3, SR_ARG)));
      void'(k.add(ksc_asm::iadd(2, 2, 3)));
      for (int r = 0; r < 64; r++) begin
        if (!(r inside {[1 : 3]})) void'(k.add(ksc_asm::stg(2, RowBase + RowStep * r, r)));
      end
      for (int p = 0; p < 4; p++) begin
        void'(k.add(ksc_asm::mov(3, 0)));
        void'(k.add(ksc_asm::guard(ksc_asm::mov(3, 1), p)));
        void'(k.add(ksc_asm::stg(2, RowBase + RowStep * (64 + p), 3)));
      end
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 0, 64);
      for (int l = 0; l < WarpSize; l++) begin
        for (int r = 0; r < 68; r++) begin
          if (!(r inside {[1 : 3]}))
            expect_word(0, 0, item.launch.arg + RowBase + RowStep * r + 4 * l, 0, $sformatf(
                        "start_state_%0d lane %0d %s%0d at the start",
                        n,
                        l,
                        r >= 64 ? "P" : "R",
                        r >= 64 ? r - 64 : r
                        ));
        end
      end
    end

    // The waiter loads the flag after its false-guarded BAR; the writer stores it late, then waits
    flag = data_base(kernel_count) + 32'h0000_8000;
    preload(0, 0, flag, Untouched);
    k = new_kernel("bar_guard_waiter");
    prologue(k);
    void'(k.add(ksc_asm::isetpi(0, 1, 0, CMP_LT)));
    void'(k.add(ksc_asm::mov(4, flag)));
    void'(k.add(ksc_asm::guard(ksc_asm::bar(), 0)));
    void'(k.add(ksc_asm::ldg(5, 4, 0)));
    void'(k.add(ksc_asm::stg(2, RowBase, 5)));
    void'(k.add(ksc_asm::exit_warp()));
    waiter = place_launch(k, 1, 8);
    waiter.launch.cta = 7;
    waiter.launch.cta_warps = 2;
    k = new_kernel("bar_guard_writer");
    prologue(k);
    void'(k.add(ksc_asm::mov(4, flag)));
    void'(k.add(ksc_asm::mov(5, 0)));
    for (int n = 0; n < 150; n++) void'(k.add(ksc_asm::ri(OP_IMUL, 5, 5, 3)));
    void'(k.add(ksc_asm::iaddi(6, 5, 32'h0000_0F1A)));
    void'(k.add(ksc_asm::isetpi(1, 1, 31, CMP_EQ)));
    void'(k.add(ksc_asm::guard(ksc_asm::stg(4, 0, 6), 1)));
    void'(k.add(ksc_asm::bar()));
    void'(k.add(ksc_asm::exit_warp()));
    item = place_launch(k, 1, 8);
    item.launch.cta = 7;
    item.launch.cta_warps = 2;
    expect_word(0, 0, flag, 32'h0000_0F1A, "bar_guard flag from the writer");
    for (int l = 0; l < WarpSize; l++) begin
      expect_word(0, 0, waiter.launch.arg + RowBase + 4 * l, 32'h0000_0F1A, $sformatf(
                  "bar_guard_waiter lane %0d load after a BAR with a false guard", l));
    end
    expect_done(waiter, TRAP_NONE, 0, "bar_guard_waiter");
    expect_done(item, TRAP_NONE, 0, "bar_guard_writer");

    // A CTA of three on CTA 6 of partition 1: one warp traps, one exits, one passes its BAR
    for (int n = 0; n < 3; n++) begin
      int at;
      k = new_kernel($sformatf("bar_members_%0d", n));
      prologue(k);
      case (n)
        0: at = k.add(ksc_asm::encode(opcode_e'(6'h1E), 4, 1, 1));
        1: at = k.add(ksc_asm::exit_warp());
        default: begin
          void'(k.add(ksc_asm::bar()));
          mark(k, 0, 32'h0B00);
        end
      endcase
      void'(k.add(ksc_asm::exit_warp()));
      item = place_launch(k, 1, 8);
      item.launch.cta = 6;
      item.launch.cta_warps = 3;
      if (n == 2) expect_marks(item, 0, '1, 32'h0B00, "bar_members_2 after the BAR");
      expect_done(item, n == 0 ? TRAP_ILLEGAL : TRAP_NONE, n == 0 ? k.base + 8 * at : 0, $sformatf(
                  "bar_members_%0d", n));
    end
  endfunction

  // Rounding modes 5 to 7 on FMIN, FMAX and FSETP, which do not round, so the field is ignored
  function void rm_unused_cases();
    word_t a[WarpSize];
    word_t b[WarpSize];
    word_t c[WarpSize];
    word_t values[$] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'h3F80_0000,
        32'hBF80_0000
    };
    for (int rm = 5; rm < 8; rm++) begin
      add_row($sformatf("fmin rm %0d", rm), op3(OP_FMIN, 0, ksc_asm::rform(0, rm)));
      add_row($sformatf("fmax rm %0d", rm), op3(OP_FMAX, 0, ksc_asm::rform(0, rm)));
      for (int f = 0; f < 8; f++) begin
        add_row($sformatf("fsetp.%0d rm %0d", f, rm), ksc_asm::encode(
                OP_FSETP, 63, OperandA, OperandB, 0, f, ksc_asm::rform(0, rm)), 1, 1);
      end
    end
    for (int l = 0; l < WarpSize; l++) begin
      a[l] = values[l%8];
      b[l] = values[l/4];
      c[l] = '0;
    end
    operation_set("rm_unused", a, b, c);
  endfunction

  virtual task stimulus();
    if (mode == "isa_open_branch") begin
      open_cases();
    end else if (mode == "isa_rm_unused") begin
      rm_unused_cases();
    end else if (mode == "isa_mem_error_split") begin
      mem_error_cases();
    end else begin
      spec_self_check();
      build_rows();
      $display("[test] %s: %0d result rows in each operation kernel", name, rows.size());
      operation_sets();
      foreach (sets[s]) begin
        $display("[test] %s: operation set %s, %s", name, sets[s].what, sets[s].item.describe());
      end
      decode_cases();
      memory_cases();
      divergence_cases();
      start_state_cases();
    end
    foreach (queued[i]) env.launch(queued[i]);
    $display("[test] %s: %0d launches queued", name, queued.size());
  endtask

  // Give a check's description without its lane number and operands
  function string group_of(string what);
    string text = what;
    for (int i = 0; i + 5 <= text.len(); i++) begin
      if (text.substr(i, i + 4) == "lane ") begin
        int j = i + 5;
        while (j < text.len() && text[j] >= "0" && text[j] <= "9") j++;
        text = {text.substr(0, i - 1), "lane N", text.substr(j, text.len() - 1)};
        break;
      end
    end
    for (int i = 0; i + 3 <= text.len(); i++) begin
      if (text.substr(i, i + 2) == " a=") return text.substr(0, i - 1);
    end
    return text;
  endfunction

  // Compare one word of the core's memory and of the model's memory with the instruction set
  function void check_word(word_check_t w);
    word_t got = env.mem.read(w.shared, w.part, w.addr);
    word_t model = env.model_mem.read(w.shared, w.part, w.addr);
    word_checks++;
    if (got != w.want) rtl_by_group[group_of(w.what)]++;
    if (model != w.want) model_by_group[group_of(w.what)]++;
    if (got != w.want) begin
      rtl_wrong++;
      if (rtl_wrong <= 40)
        $display(
            "[test] SPEC RTL %s: expected %08h, RTL %08h, model %08h", w.what, w.want, got, model
        );
    end
    if (model != w.want) begin
      model_wrong++;
      if (model_wrong <= 40)
        $display(
            "[test] SPEC MODEL %s: expected %08h, model %08h, RTL %08h", w.what, w.want, model, got
        );
    end
  endfunction

  // Compare a completion and the model's outcome with the instruction set
  function void check_done(done_check_t c);
    int            id = c.item.launch.launch_id;
    ksc_warp_model m = rsb.records.exists(id) ? rsb.records[id].model : null;
    done_t         d;
    string         rtl_text;
    string         model_text;
    bit            rtl_ok;
    bit            model_ok;
    if (!seen_done.exists(id)) begin
      env.sb.fail($sformatf("%s: launch %0d gave no completion", c.what, id));
      return;
    end
    d = seen_done[id];
    rtl_text = d.status == DONE_TRAP ? $sformatf("TRAP %s at %08h", d.cause.name(), d.pc) :
        d.status.name();
    model_text = m == null ? "no retire" : m.trapped ? $sformatf(
        "TRAP %s at %08h", m.trap_cause.name(), m.trap_pc) : m.finished ? "DONE_OK" : "unfinished";
    if (c.cause == TRAP_NONE) begin
      rtl_ok   = d.status == DONE_OK;
      model_ok = m != null && m.finished && !m.trapped;
    end else begin
      rtl_ok   = d.status == DONE_TRAP && d.cause == c.cause && d.pc == c.pc;
      model_ok = m != null && m.trapped && m.trap_cause == c.cause && m.trap_pc == c.pc;
    end
    if (c.open) begin
      $display("[test] OPEN %s: RTL %s, model %s", c.what, rtl_text, model_text);
      return;
    end
    done_checked++;
    if (!rtl_ok) rtl_by_group[c.what]++;
    if (!model_ok) model_by_group[c.what]++;
    if (!rtl_ok) begin
      rtl_wrong++;
      $display("[test] SPEC RTL %s: expected %s, RTL %s, model %s", c.what,
               c.cause == TRAP_NONE ? "DONE_OK" : $sformatf("TRAP %s at %08h", c.cause.name(), c.pc
                                                               ), rtl_text, model_text);
    end
    if (!model_ok) begin
      model_wrong++;
      $display("[test] SPEC MODEL %s: expected %s, model %s, RTL %s", c.what,
               c.cause == TRAP_NONE ? "DONE_OK" : $sformatf("TRAP %s at %08h", c.cause.name(), c.pc
                                                               ), model_text, rtl_text);
    end
  endfunction

  virtual task run();
    string verdict;
    fork
      watch_done();
    join_none
    super.run();
    foreach (sets[s]) expect_set(sets[s]);
    foreach (words[w]) check_word(words[w]);
    foreach (dones[d]) check_done(dones[d]);
    foreach (rtl_by_group[g])
      $display("[test] %s: %0d RTL results differ from the instruction set", g, rtl_by_group[g]);
    foreach (model_by_group[g])
      $display(
          "[test] %s: %0d model results differ from the instruction set", g, model_by_group[g]
      );
    verdict = rtl_wrong == 0 && model_wrong == 0 ? "MATCH" : "MISMATCH";
    $display("ISA_EDGES test=%s words=%0d completions=%0d rtl_wrong=%0d model_wrong=%0d result=%s",
             name, word_checks, done_checked, rtl_wrong, model_wrong, verdict);
    if (word_checks == 0 || done_checked == 0)
      env.sb.fail("no instruction-set check ran");
    if (rtl_wrong > 0)
      env.sb.fail($sformatf("%0d results of the RTL differ from the instruction set", rtl_wrong));
    if (model_wrong > 0)
      env.sb.fail($sformatf("%0d results of the model differ from the instruction set", model_wrong
                  ));
  endtask
endclass

// Build an instruction-set test by name, or return null
function automatic ksc_test isa_test(string name, ksc_env env);
  case (name)
    "isa_edges", "isa_open_branch", "isa_rm_unused", "isa_mem_error_split": begin
      automatic ksc_isa_edges_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
