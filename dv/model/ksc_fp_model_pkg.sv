// FP32 reference arithmetic

package ksc_fp_model_pkg;

  import ksc_isa_pkg::*;

  localparam int ExpBias = 127;
  localparam int FracBits = 23;
  localparam int MinNormalExp = -126;
  localparam int MaxNormalExp = 127;
  localparam int SubnormalLsbExp = -149;
  localparam int WideBits = 128;

  typedef bit [WideBits-1:0] wide_t;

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

  function automatic fp_parts_t fp_unpack(int unsigned bits);
    fp_parts_t parts;
    bit [7:0] exponent;
    bit [22:0] fraction;
    exponent   = bits[30:23];
    fraction   = bits[22:0];
    parts.sign = bits[31];
    parts.mant = '0;
    parts.exp  = 0;
    if (exponent == 8'hFF) begin
      parts.kind = fraction != '0 ? FP_NAN : FP_INF;
    end else if (exponent == '0) begin
      parts.kind = fraction != '0 ? FP_FINITE : FP_ZERO;
      parts.mant = {1'b0, fraction};
      parts.exp  = SubnormalLsbExp;
    end else begin
      parts.kind = FP_FINITE;
      parts.mant = {1'b1, fraction};
      parts.exp  = int'(exponent) - ExpBias - FracBits;
    end
    return parts;
  endfunction

  function automatic bit fp_is_nan(bit [30:0] magnitude);
    return magnitude > 31'h7F80_0000;
  endfunction

  function automatic int unsigned fp_zero(bit sign);
    return {sign, 31'h0};
  endfunction

  function automatic int unsigned fp_inf(bit sign);
    return {sign, 8'hFF, 23'h0};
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
        $error("rounding mode %0d is illegal and reached the FP32 model", rm);
        return 1'b0;
      end
    endcase
  endfunction

  function automatic int unsigned overflow_result(bit sign, int rm);
    bit to_inf;
    case (rm)
      int'(RM_RTZ): to_inf = 1'b0;
      int'(RM_RDN): to_inf = sign;
      int'(RM_RUP): to_inf = !sign;
      default: to_inf = 1'b1;
    endcase
    return to_inf ? fp_inf(sign) : {sign, 8'hFE, 23'h7F_FFFF};
  endfunction

  // Round (-1)^sign * magnitude * 2^exp, exact and nonzero, to binary32
  function automatic int unsigned round_pack(bit sign, wide_t magnitude, int exp, int rm);
    int    top_exp;
    int    lsb_exp;
    int    drop;
    wide_t kept;
    bit    half;
    bit    rest;

    // Place the last kept bit
    top_exp = top_bit(magnitude) + exp;
    lsb_exp = top_exp < MinNormalExp ? SubnormalLsbExp : top_exp - FracBits;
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

    // A subnormal that rounds up to 2^23 reads as the smallest normal
    if (top_exp < MinNormalExp) return {sign, kept[30:0]};

    // Renormalize a carry out of the significand
    if (kept[FracBits+1]) begin
      kept >>= 1;
      top_exp++;
    end
    if (top_exp > MaxNormalExp) return overflow_result(sign, rm);
    return {sign, 8'(top_exp + ExpBias), kept[FracBits-1:0]};
  endfunction

  // Exact sum of zeros, or of two terms that cancel
  function automatic int unsigned zero_sum(bit sign_x, bit sign_y, int rm);
    if (sign_x == sign_y) return fp_zero(sign_x);
    return fp_zero(rm == int'(RM_RDN));
  endfunction

  // Round the sum of two nonzero exact terms once
  function automatic int unsigned add_terms(bit sign_x, wide_t mant_x, int exp_x, bit sign_y, wide_t mant_y,
                                            int exp_y, int rm);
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

    // Align y, folding bits shifted out into a sticky last bit. Bits are lost only when y's leading bit
    // sits at least 80 places below x's, so the sum's leading bit stays at 125 or above and the sticky
    // bit falls far below the rounding point.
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
    if (sum == '0) return zero_sum(sign_x, sign_y, rm);
    return round_pack(sign, sum, base_exp, rm);
  endfunction

  // FADD: (neg_a ? -a : a) + (neg_b ? -b : b)
  function automatic int unsigned ksc_fp_add(int unsigned a, int unsigned b, int neg_a, int neg_b, int rm);
    fp_parts_t x;
    fp_parts_t y;
    x = fp_unpack(a);
    y = fp_unpack(b);
    x.sign ^= neg_a != 0;
    y.sign ^= neg_b != 0;

    // Resolve NaNs, infinities and zeros
    if (x.kind == FP_NAN || y.kind == FP_NAN) return CanonicalNan;
    if (x.kind == FP_INF && y.kind == FP_INF && x.sign != y.sign) return CanonicalNan;
    if (x.kind == FP_INF) return fp_inf(x.sign);
    if (y.kind == FP_INF) return fp_inf(y.sign);
    if (x.kind == FP_ZERO && y.kind == FP_ZERO) return zero_sum(x.sign, y.sign, rm);
    if (x.kind == FP_ZERO) return {y.sign, b[30:0]};
    if (y.kind == FP_ZERO) return {x.sign, a[30:0]};

    return add_terms(x.sign, wide_t'(x.mant), x.exp, y.sign, wide_t'(y.mant), y.exp, rm);
  endfunction

  // FMUL: neg ? -(a * b) : a * b
  function automatic int unsigned ksc_fp_mul(int unsigned a, int unsigned b, int neg, int rm);
    fp_parts_t x;
    fp_parts_t y;
    bit        sign;
    x = fp_unpack(a);
    y = fp_unpack(b);
    sign = x.sign ^ y.sign ^ (neg != 0);

    // Resolve NaNs, infinities and zeros
    if (x.kind == FP_NAN || y.kind == FP_NAN) return CanonicalNan;
    if ((x.kind == FP_INF && y.kind == FP_ZERO) || (x.kind == FP_ZERO && y.kind == FP_INF))
      return CanonicalNan;
    if (x.kind == FP_INF || y.kind == FP_INF) return fp_inf(sign);
    if (x.kind == FP_ZERO || y.kind == FP_ZERO) return fp_zero(sign);

    return round_pack(sign, wide_t'(x.mant) * wide_t'(y.mant), x.exp + y.exp, rm);
  endfunction

  // FFMA: (neg_p ? -(a * b) : a * b) + (neg_c ? -c : c), rounded once
  function automatic int unsigned ksc_fp_fma(int unsigned a, int unsigned b, int unsigned c, int neg_p,
                                             int neg_c, int rm);
    fp_parts_t x;
    fp_parts_t y;
    fp_parts_t z;
    bit        product_sign;
    bit        product_inf;
    bit        product_zero;
    x = fp_unpack(a);
    y = fp_unpack(b);
    z = fp_unpack(c);
    product_sign = x.sign ^ y.sign ^ (neg_p != 0);
    z.sign ^= neg_c != 0;
    product_inf  = x.kind == FP_INF || y.kind == FP_INF;
    product_zero = x.kind == FP_ZERO || y.kind == FP_ZERO;

    // Resolve NaNs and infinities
    if (x.kind == FP_NAN || y.kind == FP_NAN || z.kind == FP_NAN) return CanonicalNan;
    if (product_inf && product_zero) return CanonicalNan;
    if (product_inf && z.kind == FP_INF && product_sign != z.sign) return CanonicalNan;
    if (product_inf) return fp_inf(product_sign);
    if (z.kind == FP_INF) return fp_inf(z.sign);

    // Resolve zero terms
    if (product_zero && z.kind == FP_ZERO) return zero_sum(product_sign, z.sign, rm);
    if (product_zero) return {z.sign, c[30:0]};
    if (z.kind == FP_ZERO)
      return round_pack(product_sign, wide_t'(x.mant) * wide_t'(y.mant), x.exp + y.exp, rm);

    return add_terms(
        product_sign, wide_t'(x.mant) * wide_t'(y.mant), x.exp + y.exp, z.sign, wide_t'(z.mant), z.exp, rm
    );
  endfunction

  // Key that orders non-NaN values as unsigned numbers, with -0 below +0 unless zeros merge
  function automatic int unsigned order_key(int unsigned bits, bit merge_zeros);
    if (merge_zeros && bits[30:0] == '0) return 32'h8000_0000;
    return bits[31] ? ~bits : bits | 32'h8000_0000;
  endfunction

  // FMIN: minimumNumber, with the canonical NaN only when both are NaN
  function automatic int unsigned ksc_fp_min(int unsigned a, int unsigned b);
    if (fp_is_nan(a[30:0]) && fp_is_nan(b[30:0])) return CanonicalNan;
    if (fp_is_nan(a[30:0])) return b;
    if (fp_is_nan(b[30:0])) return a;
    return order_key(a, 1'b0) <= order_key(b, 1'b0) ? a : b;
  endfunction

  // FMAX: maximumNumber, with the canonical NaN only when both are NaN
  function automatic int unsigned ksc_fp_max(int unsigned a, int unsigned b);
    if (fp_is_nan(a[30:0]) && fp_is_nan(b[30:0])) return CanonicalNan;
    if (fp_is_nan(a[30:0])) return b;
    if (fp_is_nan(b[30:0])) return a;
    return order_key(a, 1'b0) >= order_key(b, 1'b0) ? a : b;
  endfunction

  // FSETP condition, 1 when it holds
  function automatic int ksc_fp_cmp(int unsigned a, int unsigned b, int cond);
    int unsigned key_a;
    int unsigned key_b;
    if (fp_is_nan(a[30:0]) || fp_is_nan(b[30:0])) return int'(cond == int'(CMP_NE) || cond == int'(CMP_NAN));
    key_a = order_key(a, 1'b1);
    key_b = order_key(b, 1'b1);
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
    x = fp_unpack(a);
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
      if (drop > FracBits + 1) begin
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
    return round_pack(sign, wide_t'(magnitude), 0, rm);
  endfunction

endpackage
