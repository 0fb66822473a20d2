// Instruction encoders

class ksc_asm;

  // Opcodes that neither opcode table lists
  localparam int FreeOpcodes = 21;

  static function opcode_e free_opcode(int unsigned index);
    if (index < 14) return opcode_e'(6'h12 + index);
    if (index < 17) return opcode_e'(6'h35 + index - 14);
    return opcode_e'(6'h3C + index - 17);
  endfunction

  static function inst_word_t encode(opcode_e op, int rd = 0, int ra = 0, int rb = 0,
                                     bit b_imm = 0, int func = 0, word_t imm = 0);
    inst_word_t word = '0;
    word[63:58] = op;
    word[53:48] = rd[5:0];
    word[47:42] = ra[5:0];
    word[41:36] = rb[5:0];
    word[35] = b_imm;
    word[34:32] = func[2:0];
    word[31:0] = imm;
    return word;
  endfunction

  // Low word of register forms
  static function word_t rform(int rc = 0, int rm = 0, bit neg_a = 0, bit neg_c = 0);
    word_t low = '0;
    low[31:26] = rc[5:0];
    low[25:23] = rm[2:0];
    low[22] = neg_a;
    low[21] = neg_c;
    return low;
  endfunction

  // Add a guard predicate
  static function inst_word_t guard(inst_word_t word, int pred, bit neg = 0);
    word[57] = 1;
    word[56] = neg;
    word[55:54] = pred[1:0];
    return word;
  endfunction

  // Integer forms with register or immediate operand B
  static function inst_word_t rr(opcode_e op, int rd, int ra, int rb, int func = 0);
    return encode(op, rd, ra, rb, 0, func);
  endfunction

  static function inst_word_t ri(opcode_e op, int rd, int ra, word_t imm, int func = 0);
    return encode(op, rd, ra, 0, 1, func, imm);
  endfunction

  static function inst_word_t nop();
    return encode(OP_NOP);
  endfunction

  static function inst_word_t iadd(int rd, int ra, int rb);
    return rr(OP_IADD, rd, ra, rb);
  endfunction

  static function inst_word_t iaddi(int rd, int ra, word_t imm);
    return ri(OP_IADD, rd, ra, imm);
  endfunction

  static function inst_word_t shli(int rd, int ra, int amount);
    return ri(OP_SHL, rd, ra, word_t'(amount));
  endfunction

  static function inst_word_t imad(int rd, int ra, int rb, int rc);
    return encode(OP_IMAD, rd, ra, rb, 0, 0, rform(rc));
  endfunction

  static function inst_word_t mov(int rd, word_t imm);
    return encode(OP_MOV, rd, 0, 0, 1, 0, imm);
  endfunction

  static function inst_word_t movr(int rd, int rb);
    return encode(OP_MOV, rd, 0, rb, 0, 0);
  endfunction

  static function inst_word_t s2r(int rd, sreg_e sr);
    return encode(OP_S2R, rd, 0, 0, 0, sr);
  endfunction

  static function inst_word_t isetp(int pd, int ra, int rb, cmp_e cond, bit is_unsigned = 0);
    return encode(is_unsigned ? OP_ISETPU : OP_ISETP, pd, ra, rb, 0, cond);
  endfunction

  static function inst_word_t isetpi(int pd, int ra, word_t imm, cmp_e cond,
                                     bit is_unsigned = 0);
    return encode(is_unsigned ? OP_ISETPU : OP_ISETP, pd, ra, 0, 1, cond, imm);
  endfunction

  static function inst_word_t psetp(int pd, int pa, int pb, plop_e op, bit neg_a = 0,
                                    bit neg_b = 0);
    return encode(OP_PSETP, pd, pa, pb, 0, op, rform(0, 0, neg_a, neg_b));
  endfunction

  static function inst_word_t fadd(int rd, int ra, int rb, rm_e rm = RM_RNE, bit neg_a = 0,
                                   bit neg_b = 0);
    return encode(OP_FADD, rd, ra, rb, 0, 0, rform(0, rm, neg_a, neg_b));
  endfunction

  static function inst_word_t fmul(int rd, int ra, int rb, rm_e rm = RM_RNE, bit neg = 0);
    return encode(OP_FMUL, rd, ra, rb, 0, 0, rform(0, rm, neg));
  endfunction

  static function inst_word_t ffma(int rd, int ra, int rb, int rc, rm_e rm = RM_RNE,
                                   bit neg_p = 0, bit neg_c = 0);
    return encode(OP_FFMA, rd, ra, rb, 0, 0, rform(rc, rm, neg_p, neg_c));
  endfunction

  static function inst_word_t fminmax(bit is_max, int rd, int ra, int rb);
    return encode(is_max ? OP_FMAX : OP_FMIN, rd, ra, rb);
  endfunction

  static function inst_word_t fsetp(int pd, int ra, int rb, cmp_e cond);
    return encode(OP_FSETP, pd, ra, rb, 0, cond);
  endfunction

  static function inst_word_t f2i(int rd, int ra, bit is_unsigned, rm_e rm = RM_RNE);
    return encode(OP_F2I, rd, ra, 0, 0, is_unsigned, rform(0, rm));
  endfunction

  static function inst_word_t i2f(int rd, int ra, bit is_unsigned, rm_e rm = RM_RNE);
    return encode(OP_I2F, rd, ra, 0, 0, is_unsigned, rform(0, rm));
  endfunction

  // Packed binary16 and dot products
  static function inst_word_t idp4(int rd, int ra, int rb, int rc, bit a_unsigned = 0,
                                   bit b_unsigned = 0);
    return encode(OP_IDP4, rd, ra, rb, 0, {b_unsigned, a_unsigned}, rform(rc));
  endfunction

  static function inst_word_t hadd2(int rd, int ra, int rb, rm_e rm = RM_RNE, bit neg_a = 0,
                                    bit neg_b = 0);
    return encode(OP_HADD2, rd, ra, rb, 0, 0, rform(0, rm, neg_a, neg_b));
  endfunction

  static function inst_word_t hmul2(int rd, int ra, int rb, rm_e rm = RM_RNE, bit neg = 0);
    return encode(OP_HMUL2, rd, ra, rb, 0, 0, rform(0, rm, neg));
  endfunction

  static function inst_word_t hfma2(int rd, int ra, int rb, int rc, rm_e rm = RM_RNE,
                                    bit neg_p = 0, bit neg_c = 0);
    return encode(OP_HFMA2, rd, ra, rb, 0, 0, rform(rc, rm, neg_p, neg_c));
  endfunction

  static function inst_word_t hminmax2(bit is_max, int rd, int ra, int rb);
    return encode(is_max ? OP_HMAX2 : OP_HMIN2, rd, ra, rb);
  endfunction

  static function inst_word_t f2h2(int rd, int ra, int rb, rm_e rm = RM_RNE);
    return encode(OP_F2H2, rd, ra, rb, 0, 0, rform(0, rm));
  endfunction

  static function inst_word_t h2f(int rd, int ra, bit element);
    return encode(OP_H2F, rd, ra, 0, 0, element);
  endfunction

  static function inst_word_t fdot2(int rd, int ra, int rb, int rc, rm_e rm = RM_RNE,
                                    bit neg_p = 0, bit neg_c = 0);
    return encode(OP_FDOT2, rd, ra, rb, 0, 0, rform(rc, rm, neg_p, neg_c));
  endfunction

  static function inst_word_t bra(word_t target);
    return encode(OP_BRA, 0, 0, 0, 0, 0, target);
  endfunction

  static function inst_word_t ssy(word_t target);
    return encode(OP_SSY, 0, 0, 0, 0, 0, target);
  endfunction

  static function inst_word_t sync();
    return encode(OP_SYNC);
  endfunction

  static function inst_word_t bar();
    return encode(OP_BAR);
  endfunction

  static function inst_word_t exit_warp();
    return encode(OP_EXIT);
  endfunction

  static function inst_word_t ldg(int rd, int ra, word_t offset);
    return encode(OP_LDG, rd, ra, 0, 0, 0, offset);
  endfunction

  static function inst_word_t stg(int ra, word_t offset, int rb);
    return encode(OP_STG, 0, ra, rb, 0, 0, offset);
  endfunction

  static function inst_word_t lds(int rd, int ra, word_t offset);
    return encode(OP_LDS, rd, ra, 0, 0, 0, offset);
  endfunction

  static function inst_word_t sts(int ra, word_t offset, int rb);
    return encode(OP_STS, 0, ra, rb, 0, 0, offset);
  endfunction

endclass
