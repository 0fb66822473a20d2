// FP32 and binary16 reference arithmetic

package ksc_fp_model_pkg;

  import ksc_isa_pkg::*;

  localparam int WideBits = 128;

  typedef bit [WideBits-1:0] wide_t;

  // Binary interchange formats, binary16 words in the low half
  typedef enum bit {
    FMT_SINGLE,
    FMT_HALF
  } fp_format_e;

  typedef enum bit [1:0] {
    FP_ZERO,
    FP_FINITE,
    FP_INF,
    FP_NAN
  } fp_kind_e;

  // Value is (-1)^sign * mant * 2^exp
  typedef struct {
    bit        sign;
    fp_kind_e  kind;
    bit [23:0] mant;
    int        exp;
  } fp_parts_t;

  function automatic int frac_bits(fp_format_e format);
    return format == FMT_HALF ? 10 : 23;
  endfunction

  function automatic int exp_bits(fp_format_e format);
    return format == FMT_HALF ? 5 : 8;
  endfunction

  function automatic int exp_bias(fp_format_e format);
    return (1 << (exp_bits(format) - 1)) - 1;
  endfunction

  function automatic int min_normal_exp(fp_format_e format);
    return 1 - exp_bias(format);
  endfunction

  function automatic int subnormal_lsb_exp(fp_format_e format);
    return min_normal_exp(format) - frac_bits(format);
  endfunction

  function automatic int sign_pos(fp_format_e format);
    return exp_bits(format) + frac_bits(format);
  endfunction

  function automatic int unsigned exp_field(fp_format_e format, int unsigned bits);
    return (bits >> frac_bits(format)) & ((32'd1 << exp_bits(format)) - 1);
  endfunction

  function automatic int unsigned frac_field(fp_format_e format, int unsigned bits);
    return bits & ((32'd1 << frac_bits(format)) - 1);
  endfunction

  function automatic bit sign_of(fp_format_e format, int unsigned bits);
    return bits[sign_pos(format)];
  endfunction

  // Word with the sign bit cleared
  function automatic int unsigned magnitude_of(fp_format_e format, int unsigned bits);
    return bits & ((32'd1 << sign_pos(format)) - 1);
  endfunction

  function automatic int unsigned fp_zero(fp_format_e format, bit sign);
    return int'(sign) << sign_pos(format);
  endfunction

  function automatic int unsigned fp_inf(fp_format_e format, bit sign);
    return fp_zero(format, sign) | (((32'd1 << exp_bits(format)) - 1) << frac_bits(format));
  endfunction

  function automatic int unsigned largest_finite(fp_format_e format, bit sign);
    return fp_inf(format, sign) - 1;
  endfunction

  function automatic int unsigned canonical_nan(fp_format_e format);
    return format == FMT_HALF ? 32'(CanonicalNanHalf) : CanonicalNan;
  endfunction

  function automatic fp_parts_t fp_unpack(fp_format_e format, int unsigned bits);
    fp_parts_t   parts;
    int unsigned exponent;
    int unsigned fraction;
    exponent   = exp_field(format, bits);
    fraction   = frac_field(format, bits);
    parts.sign = sign_of(format, bits);
    parts.mant = '0;
    parts.exp  = 0;
    if (exponent == (32'd1 << exp_bits(format)) - 1) begin
      parts.kind = fraction != 0 ? FP_NAN : FP_INF;
    end else if (exponent == 0) begin
      parts.kind = fraction != 0 ? FP_FINITE : FP_ZERO;
      parts.mant = 24'(fraction);
      parts.exp  = subnormal_lsb_exp(format);
    end else begin
      parts.kind = FP_FINITE;
      parts.mant = 24'(fraction | (32'd1 << frac_bits(format)));
      parts.exp  = int'(exponent) - exp_bias(format) - frac_bits(format);
    end
    return parts;
  endfunction

  function automatic bit fp_is_nan(fp_format_e format, int unsigned bits);
    return magnitude_of(format, bits) > fp_inf(format, 1'b0);
  endfunction

  // Position of the leading one of a nonzero value
  function automatic int top_bit(wide_t value);
    int position;
    position = 0;
    for (int step = WideBits / 2; step >= 1; step /= 2) begin
      if ((value >> (position + step)) != '0) position += step;
    end
    return position;
  endfunction

  // Decide whether the kept magnitude goes up by one unit
  function automatic bit round_increment(int rm, bit sign, bit lsb, bit half, bit rest);
    case (rm)
      int'(RM_RNE): return half && (rest || lsb);
      int'(RM_RTZ): return 1'b0;
      int'(RM_RDN): return sign && (half || rest);
      int'(RM_RUP): return !sign && (half || rest);
      int'(RM_RMM): return half;
      default: begin
        $error("rounding mode %0d is illegal and reached the FP model", rm);
        return 1'b0;
      end
    endcase
  endfunction

  function automatic int unsigned overflow_result(fp_format_e format, bit sign, int rm);
    bit to_inf;
    case (rm)
      int'(RM_RTZ): to_inf = 1'b0;
      int'(RM_RDN): to_inf = sign;
      int'(RM_RUP): to_inf = !sign;
      default: to_inf = 1'b1;
    endcase
    return to_inf ? fp_inf(format, sign) : largest_finite(format, sign);
  endfunction

  // Round (-1)^sign * magnitude * 2^exp, exact and nonzero, to the format
  function automatic int unsigned round_pack(fp_format_e format, bit sign, wide_t magnitude, int exp, int rm);
    int    top_exp;
    int    lsb_exp;
    int    drop;
    wide_t kept;
    bit    half;
    bit    rest;

    // Place the last kept bit
    top_exp = top_bit(magnitude) + exp;
    lsb_exp = top_exp < min_normal_exp(format) ? subnormal_lsb_exp(format) : top_exp - frac_bits(format);
    drop = lsb_exp - exp;

    // Split off the discarded bits
    if (drop <= 0) begin
      kept = magnitude << -drop;
      half = 1'b0;
      rest = 1'b0;
    end else if (drop > WideBits) begin
      kept = '0;
      half = 1'b0;
      rest = 1'b1;
    end else begin
      kept = drop == WideBits ? wide_t'(0) : magnitude >> drop;
      half = magnitude[drop-1];
      rest = (magnitude & ((wide_t'(1) << (drop - 1)) - 1)) != '0;
    end
    kept += wide_t'(round_increment(rm, sign, kept[0], half, rest));

    // A subnormal that rounds up to the hidden bit reads as the smallest normal
    if (top_exp < min_normal_exp(format)) return fp_zero(format, sign) | 32'(kept);

    // Renormalize a carry out of the significand
    if (kept[frac_bits(format)+1]) begin
      kept >>= 1;
      top_exp++;
    end
    if (top_exp > exp_bias(format)) return overflow_result(format, sign, rm);
    return fp_zero(
        format, sign
    ) | (32'(top_exp + exp_bias(
        format
    )) << frac_bits(
        format
    )) | (32'(kept) & ((32'd1 << frac_bits(
        format
    )) - 1));
  endfunction

  // Exact sum of zeros, or of two terms that cancel
  function automatic int unsigned zero_sum(fp_format_e format, bit sign_x, bit sign_y, int rm);
    if (sign_x == sign_y) return fp_zero(format, sign_x);
    return fp_zero(format, rm == int'(RM_RDN));
  endfunction

  // Round the sum of two nonzero exact terms once
  function automatic int unsigned add_terms(fp_format_e format, bit sign_x, wide_t mant_x, int exp_x,
                                            bit sign_y, wide_t mant_y, int exp_y, int rm);
    bit    swap_sign;
    wide_t swap_mant;
    int    swap_exp;
    int    shift;
    int    base_exp;
    int    offset;
    wide_t upper_term;
    wide_t lower_term;
    wide_t sum;
    bit    sign;

    // Make x the term with the higher leading bit
    if (top_bit(mant_y) + exp_y > top_bit(mant_x) + exp_x) begin
      swap_sign = sign_x;
      swap_mant = mant_x;
      swap_exp = exp_x;
      sign_x = sign_y;
      mant_x = mant_y;
      exp_x = exp_y;
      sign_y = swap_sign;
      mant_y = swap_mant;
      exp_y = swap_exp;
    end

    // Left-align x below a free carry bit
    shift = WideBits - 2 - top_bit(mant_x);
    upper_term = mant_x << shift;
    base_exp = exp_x - shift;

    // Align y, folding bits shifted out into a sticky last bit. Every caller's y holds at most 81 bits, so
    // bits are lost only when y's leading bit sits below bit 81. The sum's leading bit then stays at 125 or
    // above, and the sticky bit falls far below the rounding point.
    offset = exp_y - base_exp;
    if (offset >= 0) lower_term = mant_y << offset;
    else if (-offset >= WideBits) lower_term = wide_t'(1);
    else begin
      lower_term = mant_y >> -offset;
      if ((mant_y & ((wide_t'(1) << -offset) - 1)) != '0) lower_term[0] = 1'b1;
    end

    // Add or subtract the magnitudes
    if (sign_x == sign_y) begin
      sum  = upper_term + lower_term;
      sign = sign_x;
    end else if (upper_term >= lower_term) begin
      sum  = upper_term - lower_term;
      sign = sign_x;
    end else begin
      sum  = lower_term - upper_term;
      sign = sign_y;
    end
    if (sum == '0) return zero_sum(format, sign_x, sign_y, rm);
    return round_pack(format, sign, sum, base_exp, rm);
  endfunction

  // Sum (neg_a ? -a : a) + (neg_b ? -b : b) in one format
  function automatic int unsigned format_add(fp_format_e format, int unsigned a, int unsigned b, int neg_a,
                                             int neg_b, int rm);
    fp_parts_t x;
    fp_parts_t y;
    x = fp_unpack(format, a);
    y = fp_unpack(format, b);
    x.sign ^= neg_a != 0;
    y.sign ^= neg_b != 0;

    // Resolve NaNs, infinities and zeros
    if (x.kind == FP_NAN || y.kind == FP_NAN) return canonical_nan(format);
    if (x.kind == FP_INF && y.kind == FP_INF && x.sign != y.sign) return canonical_nan(format);
    if (x.kind == FP_INF) return fp_inf(format, x.sign);
    if (y.kind == FP_INF) return fp_inf(format, y.sign);
    if (x.kind == FP_ZERO && y.kind == FP_ZERO) return zero_sum(format, x.sign, y.sign, rm);
    if (x.kind == FP_ZERO) return fp_zero(format, y.sign) | magnitude_of(format, b);
    if (y.kind == FP_ZERO) return fp_zero(format, x.sign) | magnitude_of(format, a);

    return add_terms(format, x.sign, wide_t'(x.mant), x.exp, y.sign, wide_t'(y.mant), y.exp, rm);
  endfunction

  // Product neg ? -(a * b) : a * b in one format
  function automatic int unsigned format_mul(fp_format_e format, int unsigned a, int unsigned b, int neg,
                                             int rm);
    fp_parts_t x;
    fp_parts_t y;
    bit        sign;
    x = fp_unpack(format, a);
    y = fp_unpack(format, b);
    sign = x.sign ^ y.sign ^ (neg != 0);

    // Resolve NaNs, infinities and zeros
    if (x.kind == FP_NAN || y.kind == FP_NAN) return canonical_nan(format);
    if ((x.kind == FP_INF && y.kind == FP_ZERO) || (x.kind == FP_ZERO && y.kind == FP_INF))
      return canonical_nan(format);
    if (x.kind == FP_INF || y.kind == FP_INF) return fp_inf(format, sign);
    if (x.kind == FP_ZERO || y.kind == FP_ZERO) return fp_zero(format, sign);

    return round_pack(format, sign, wide_t'(x.mant) * wide_t'(y.mant), x.exp + y.exp, rm);
  endfunction

  // Fused (neg_p ? -(a * b) : a * b) + (neg_c ? -c : c) in one format, rounded once
  function automatic int unsigned format_fma(fp_format_e format, int unsigned a, int unsigned b,
                                             int unsigned c, int neg_p, int neg_c, int rm);
    fp_parts_t x;
    fp_parts_t y;
    fp_parts_t z;
    bit        product_sign;
    bit        product_inf;
    bit        product_zero;
    x = fp_unpack(format, a);
    y = fp_unpack(format, b);
    z = fp_unpack(format, c);
    product_sign = x.sign ^ y.sign ^ (neg_p != 0);
    z.sign ^= neg_c != 0;
    product_inf  = x.kind == FP_INF || y.kind == FP_INF;
    product_zero = x.kind == FP_ZERO || y.kind == FP_ZERO;

    // Resolve NaNs and infinities
    if (x.kind == FP_NAN || y.kind == FP_NAN || z.kind == FP_NAN) return canonical_nan(format);
    if (product_inf && product_zero) return canonical_nan(format);
    if (product_inf && z.kind == FP_INF && product_sign != z.sign) return canonical_nan(format);
    if (product_inf) return fp_inf(format, product_sign);
    if (z.kind == FP_INF) return fp_inf(format, z.sign);

    // Resolve zero terms
    if (product_zero && z.kind == FP_ZERO) return zero_sum(format, product_sign, z.sign, rm);
    if (product_zero) return fp_zero(format, z.sign) | magnitude_of(format, c);
    if (z.kind == FP_ZERO)
      return round_pack(format, product_sign, wide_t'(x.mant) * wide_t'(y.mant), x.exp + y.exp, rm);

    return add_terms(
        format,
        product_sign,
        wide_t'(x.mant) * wide_t'(y.mant),
        x.exp + y.exp,
        z.sign,
        wide_t'(z.mant),
        z.exp,
        rm
    );
  endfunction

  // Key that orders non-NaN values as unsigned numbers, with -0 below +0 unless zeros merge
  function automatic int unsigned order_key(fp_format_e format, int unsigned bits, bit merge_zeros);
    int unsigned aligned;
    aligned = bits << (31 - sign_pos(format));
    if (merge_zeros && aligned[30:0] == '0) return 32'h8000_0000;
    return aligned[31] ? ~aligned : aligned | 32'h8000_0000;
  endfunction

  // minimumNumber, or maximumNumber when take_max is set, with the canonical NaN only when both are NaN
  function automatic int unsigned format_min_max(fp_format_e format, int unsigned a, int unsigned b,
                                                 bit take_max);
    bit a_first;
    if (fp_is_nan(format, a) && fp_is_nan(format, b)) return canonical_nan(format);
    if (fp_is_nan(format, a)) return b;
    if (fp_is_nan(format, b)) return a;
    if (take_max) a_first = order_key(format, a, 1'b0) >= order_key(format, b, 1'b0);
    else a_first = order_key(format, a, 1'b0) <= order_key(format, b, 1'b0);
    return a_first ? a : b;
  endfunction

  // Round a binary32 or binary16 word into the other format
  function automatic int unsigned format_convert(fp_format_e from, fp_format_e to, int unsigned a, int rm);
    fp_parts_t x;
    x = fp_unpack(from, a);
    case (x.kind)
      FP_NAN:  return canonical_nan(to);
      FP_INF:  return fp_inf(to, x.sign);
      FP_ZERO: return fp_zero(to, x.sign);
      default: return round_pack(to, x.sign, wide_t'(x.mant), x.exp, rm);
    endcase
  endfunction

  // FADD: (neg_a ? -a : a) + (neg_b ? -b : b)
  function automatic int unsigned ksc_fp_add(int unsigned a, int unsigned b, int neg_a, int neg_b, int rm);
    return format_add(FMT_SINGLE, a, b, neg_a, neg_b, rm);
  endfunction

  // FMUL: neg ? -(a * b) : a * b
  function automatic int unsigned ksc_fp_mul(int unsigned a, int unsigned b, int neg, int rm);
    return format_mul(FMT_SINGLE, a, b, neg, rm);
  endfunction

  // FFMA: (neg_p ? -(a * b) : a * b) + (neg_c ? -c : c), rounded once
  function automatic int unsigned ksc_fp_fma(int unsigned a, int unsigned b, int unsigned c, int neg_p,
                                             int neg_c, int rm);
    return format_fma(FMT_SINGLE, a, b, c, neg_p, neg_c, rm);
  endfunction

  function automatic int unsigned ksc_fp_min(int unsigned a, int unsigned b);
    return format_min_max(FMT_SINGLE, a, b, 1'b0);
  endfunction

  function automatic int unsigned ksc_fp_max(int unsigned a, int unsigned b);
    return format_min_max(FMT_SINGLE, a, b, 1'b1);
  endfunction

  // FSETP condition, 1 when it holds
  function automatic int ksc_fp_cmp(int unsigned a, int unsigned b, int cond);
    int unsigned key_a;
    int unsigned key_b;
    if (fp_is_nan(FMT_SINGLE, a) || fp_is_nan(FMT_SINGLE, b))
      return int'(cond == int'(CMP_NE) || cond == int'(CMP_NAN));
    key_a = order_key(FMT_SINGLE, a, 1'b1);
    key_b = order_key(FMT_SINGLE, b, 1'b1);
    case (cond)
      int'(CMP_EQ): return int'(key_a == key_b);
      int'(CMP_NE): return int'(key_a != key_b);
      int'(CMP_LT): return int'(key_a < key_b);
      int'(CMP_LE): return int'(key_a <= key_b);
      int'(CMP_GT): return int'(key_a > key_b);
      int'(CMP_GE): return int'(key_a >= key_b);
      int'(CMP_NUM): return 1;
      default: return 0;
    endcase
  endfunction

  // F2I: convert to int32 or uint32, saturating out of range
  function automatic int unsigned ksc_fp_f2i(int unsigned a, int is_unsigned, int rm);
    fp_parts_t          x;
    int unsigned        high_word;
    int unsigned        low_word;
    bit          [63:0] magnitude;
    bit          [23:0] kept;
    bit                 half;
    bit                 rest;
    int                 drop;
    x = fp_unpack(FMT_SINGLE, a);
    high_word = is_unsigned != 0 ? 32'hFFFF_FFFF : 32'h7FFF_FFFF;
    low_word = is_unsigned != 0 ? 32'h0 : 32'h8000_0000;

    // Resolve NaNs, infinities and zeros
    if (x.kind == FP_NAN) return high_word;
    if (x.kind == FP_INF) return x.sign ? low_word : high_word;
    if (x.kind == FP_ZERO) return '0;

    // Round the magnitude to an integer
    if (x.exp >= 40) begin
      return x.sign ? low_word : high_word;
    end else if (x.exp >= 0) begin
      magnitude = 64'(x.mant) << x.exp;
    end else begin
      drop = -x.exp;
      if (drop > frac_bits(FMT_SINGLE) + 1) begin
        kept = '0;
        half = 1'b0;
        rest = 1'b1;
      end else begin
        kept = x.mant >> drop;
        half = x.mant[drop-1];
        rest = (x.mant & ((24'(1) << (drop - 1)) - 1)) != '0;
      end
      magnitude = 64'(kept) + 64'(round_increment(rm, x.sign, kept[0], half, rest));
    end

    // Saturate outside the range of the destination
    if (magnitude == '0) return '0;
    if (!x.sign) return magnitude > 64'(high_word) ? high_word : magnitude[31:0];
    if (is_unsigned != 0) return low_word;
    if (magnitude > 64'h8000_0000) return low_word;
    return -magnitude[31:0];
  endfunction

  // I2F: convert int32 or uint32 to FP32
  function automatic int unsigned ksc_fp_i2f(int unsigned a, int is_unsigned, int rm);
    bit          sign;
    int unsigned magnitude;
    sign = is_unsigned == 0 && a[31];
    magnitude = sign ? -a : a;
    if (magnitude == 0) return '0;
    return round_pack(FMT_SINGLE, sign, wide_t'(magnitude), 0, rm);
  endfunction

  function automatic int unsigned half_element(int unsigned word, int index);
    return (word >> (16 * index)) & 32'hFFFF;
  endfunction

  function automatic int unsigned pack_halves(int unsigned low, int unsigned high);
    return (high << 16) | (low & 32'hFFFF);
  endfunction

  // HADD2: (neg_a ? -a.e : a.e) + (neg_c ? -b.e : b.e) per element
  function automatic int unsigned ksc_fp_hadd2(int unsigned a, int unsigned b, int neg_a, int neg_c, int rm);
    int unsigned element[2];
    for (int e = 0; e < 2; e++)
    element[e] = format_add(FMT_HALF, half_element(a, e), half_element(b, e), neg_a, neg_c, rm);
    return pack_halves(element[0], element[1]);
  endfunction

  // HMUL2: neg_a ? -(a.e * b.e) : a.e * b.e per element
  function automatic int unsigned ksc_fp_hmul2(int unsigned a, int unsigned b, int neg_a, int rm);
    int unsigned element[2];
    for (int e = 0; e < 2; e++)
    element[e] = format_mul(FMT_HALF, half_element(a, e), half_element(b, e), neg_a, rm);
    return pack_halves(element[0], element[1]);
  endfunction

  // HFMA2: fused multiply-add per element, rounded once
  function automatic int unsigned ksc_fp_hfma2(int unsigned a, int unsigned b, int unsigned c, int neg_a,
                                               int neg_c, int rm);
    int unsigned element[2];
    for (int e = 0; e < 2; e++)
    element[e] =
        format_fma(FMT_HALF, half_element(a, e), half_element(b, e), half_element(c, e), neg_a, neg_c, rm);
    return pack_halves(element[0], element[1]);
  endfunction

  function automatic int unsigned ksc_fp_hmin2(int unsigned a, int unsigned b);
    int unsigned element[2];
    for (int e = 0; e < 2; e++)
    element[e] = format_min_max(FMT_HALF, half_element(a, e), half_element(b, e), 1'b0);
    return pack_halves(element[0], element[1]);
  endfunction

  function automatic int unsigned ksc_fp_hmax2(int unsigned a, int unsigned b);
    int unsigned element[2];
    for (int e = 0; e < 2; e++)
    element[e] = format_min_max(FMT_HALF, half_element(a, e), half_element(b, e), 1'b1);
    return pack_halves(element[0], element[1]);
  endfunction

  // F2H2: binary32 a into element 0 and binary32 b into element 1
  function automatic int unsigned ksc_fp_f2h2(int unsigned a, int unsigned b, int rm);
    int unsigned low;
    int unsigned high;
    low  = format_convert(FMT_SINGLE, FMT_HALF, a, rm);
    high = format_convert(FMT_SINGLE, FMT_HALF, b, rm);
    return pack_halves(low, high);
  endfunction

  // H2F: element func[0] of a, widened exactly
  function automatic int unsigned ksc_fp_h2f(int unsigned a, int func);
    return format_convert(FMT_HALF, FMT_SINGLE, half_element(a, func & 1), int'(RM_RNE));
  endfunction

  // FDOT2: +-(a.e0 * b.e0 + a.e1 * b.e1) + (neg_c ? -c : c), exact, then rounded once to binary32
  function automatic int unsigned ksc_fp_fdot2(int unsigned a, int unsigned b, int unsigned c, int neg_a,
                                               int neg_c, int rm);
    fp_parts_t x;
    fp_parts_t y;
    fp_parts_t z;
    bit        any_nan;
    bit        product_sign[2];
    bit        product_inf [2];
    bit        product_zero[2];
    wide_t     product_mant[2];
    int        product_exp [2];
    bit        pos_inf;
    bit        neg_inf;
    int        base_exp;
    wide_t     aligned     [2];
    bit        sum_sign;
    wide_t     sum_mant;
    bit        sum_zero;

    // Take the products apart, exactly
    z = fp_unpack(FMT_SINGLE, c);
    z.sign ^= neg_c != 0;
    any_nan = z.kind == FP_NAN;
    for (int e = 0; e < 2; e++) begin
      x = fp_unpack(FMT_HALF, half_element(a, e));
      y = fp_unpack(FMT_HALF, half_element(b, e));
      any_nan |= x.kind == FP_NAN || y.kind == FP_NAN;
      product_sign[e] = x.sign ^ y.sign ^ (neg_a != 0);
      product_inf[e]  = x.kind == FP_INF || y.kind == FP_INF;
      product_zero[e] = x.kind == FP_ZERO || y.kind == FP_ZERO;
      product_mant[e] = wide_t'(x.mant) * wide_t'(y.mant);
      product_exp[e]  = x.exp + y.exp;
    end

    // Settle NaNs and infinities in the order of the specials table
    if (any_nan) return CanonicalNan;
    for (int e = 0; e < 2; e++) if (product_inf[e] && product_zero[e]) return CanonicalNan;
    pos_inf = z.kind == FP_INF && !z.sign;
    neg_inf = z.kind == FP_INF && z.sign;
    for (int e = 0; e < 2; e++) begin
      pos_inf |= product_inf[e] && !product_sign[e];
      neg_inf |= product_inf[e] && product_sign[e];
    end
    if (pos_inf && neg_inf) return CanonicalNan;
    if (pos_inf || neg_inf) return fp_inf(FMT_SINGLE, neg_inf);

    // Add the two products exactly on the lower one's grid
    base_exp = product_exp[0] < product_exp[1] ? product_exp[0] : product_exp[1];
    for (int e = 0; e < 2; e++)
    aligned[e] = product_zero[e] ? wide_t'(0) : product_mant[e] << (product_exp[e] - base_exp);
    if (product_sign[0] == product_sign[1]) begin
      sum_mant = aligned[0] + aligned[1];
      sum_sign = product_sign[0];
    end else if (aligned[0] >= aligned[1]) begin
      sum_mant = aligned[0] - aligned[1];
      sum_sign = product_sign[0];
    end else begin
      sum_mant = aligned[1] - aligned[0];
      sum_sign = product_sign[1];
    end
    sum_zero = sum_mant == '0;

    // Settle the zero rows, then round the exact sum once
    if (sum_zero && z.kind != FP_ZERO) return fp_zero(FMT_SINGLE, z.sign) | magnitude_of(FMT_SINGLE, c);
    if (sum_zero) begin
      if (product_zero[0] && product_zero[1] && product_sign[0] == z.sign && product_sign[1] == z.sign)
        return fp_zero(FMT_SINGLE, z.sign);
      return fp_zero(FMT_SINGLE, rm == int'(RM_RDN));
    end
    if (z.kind == FP_ZERO) return round_pack(FMT_SINGLE, sum_sign, sum_mant, base_exp, rm);
    return add_terms(FMT_SINGLE, sum_sign, sum_mant, base_exp, z.sign, wide_t'(z.mant), z.exp, rm);
  endfunction

endpackage
