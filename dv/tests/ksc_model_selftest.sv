// Reference model self-test

module ksc_model_selftest;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_model_pkg::*;
  import ksc_tb_pkg::*;

  int unsigned failures;
  int unsigned checks;

  function automatic void expect_word(string what, word_t got, word_t want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got %08h, expected %08h", what, got, want);
    end
  endfunction

  // Place a kernel and run one warp until it stops
  function automatic ksc_warp_model run(ksc_kernel kernel, ksc_code_image code, ksc_memory mem,
                                        int regs = 16, mask_t mask = '1, output step_t steps[$]);
    ksc_warp_model warp;
    kernel.place(code);
    warp = new(code, mem, 2'd1, 5'd9, 16'd77, kernel.base, mask, regs, 3'd2, 32'h2000_0000);
    steps.delete();
    for (int n = 0; n < 500 && !warp.finished && !warp.halted; n++) begin
      steps.push_back(warp.step());
      if (warp.trapped) break;
    end
    foreach (warp.errors[i]) begin
      failures++;
      $error("model: %s", warp.errors[i]);
    end
    return warp;
  endfunction

  initial begin
    automatic ksc_code_image code = new();
    automatic ksc_memory     mem = new(32'd5);
    ksc_kernel     k;
    ksc_warp_model w;
    step_t         steps[$];
    int            then_branch;
    int            join_point;

    // Check integer operations
    k = new("int", 32'h100);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::mov(2, 32'hFFFF_FFFE)));
    void'(k.add(ksc_asm::mov(3, 32'd3)));
    void'(k.add(ksc_asm::rr(OP_IMULHI, 4, 2, 3, 0)));
    void'(k.add(ksc_asm::rr(OP_IMULHI, 5, 2, 3, 1)));
    void'(k.add(ksc_asm::ri(OP_SHR, 6, 2, 1, 1)));
    void'(k.add(ksc_asm::ri(OP_SHR, 7, 2, 1, 0)));
    void'(k.add(ksc_asm::rr(OP_IMIN, 8, 2, 3, 0)));
    void'(k.add(ksc_asm::rr(OP_IMIN, 9, 2, 3, 1)));
    void'(k.add(ksc_asm::imad(10, 3, 3, 1)));
    void'(k.add(ksc_asm::isetpi(0, 1, 16, CMP_LT)));
    void'(k.add(ksc_asm::ri(OP_SEL, 11, 3, 32'd7, 0)));
    void'(k.add(ksc_asm::ri(OP_LOP, 12, 2, 32'h0F0F_0F0F, 3)));
    void'(k.add(ksc_asm::mov(13, 32'd1)));
    void'(k.add(ksc_asm::s2r(14, SR_LAUNCH_ID)));
    void'(k.add(ksc_asm::s2r(15, SR_PARTITION)));
    void'(k.add(ksc_asm::exit_warp()));
    w = run(k, code, mem, 16, '1, steps);
    expect_word("IMULHI signed -2*3", w.regs[4][0], 32'hFFFF_FFFF);
    expect_word("IMULHI unsigned 0xFFFFFFFE*3", w.regs[5][0], 32'h0000_0002);
    expect_word("SHR arithmetic", w.regs[6][0], 32'hFFFF_FFFF);
    expect_word("SHR logical", w.regs[7][0], 32'h7FFF_FFFF);
    expect_word("IMIN signed", w.regs[8][0], 32'hFFFF_FFFE);
    expect_word("IMIN unsigned", w.regs[9][0], 32'd3);
    expect_word("IMAD lane 5", w.regs[10][5], 32'd14);
    expect_word("SEL lane 3", w.regs[11][3], 32'd3);
    expect_word("SEL lane 20", w.regs[11][20], 32'd7);
    expect_word("LOP and-not", w.regs[12][0], 32'hF0F0_F0F0);
    expect_word("S2R launch ID", w.regs[14][31], 32'd77);
    expect_word("S2R partition", w.regs[15][31], 32'd1);
    expect_word("ISETP signature", steps[10].sig, 32'h0000_FFFF);
    expect_word("MOV 1 signature", steps[13].sig, 32'hFFFF_FFFF);
    expect_word("EXIT finishes", word_t'(w.finished), 1);
    expect_word("EXIT seq", word_t'(steps[16].seq), 16);

    // Check FP rounding, NaN, zero signs and conversions
    k = new("fp", 32'h1000);
    void'(k.add(ksc_asm::mov(1, 32'h3F80_0000)));
    void'(k.add(ksc_asm::mov(2, 32'h3380_0000)));
    void'(k.add(ksc_asm::fadd(3, 1, 2, RM_RNE)));
    void'(k.add(ksc_asm::fadd(4, 1, 2, RM_RUP)));
    void'(k.add(ksc_asm::fadd(5, 1, 2, RM_RMM)));
    void'(k.add(ksc_asm::fadd(6, 1, 2, RM_RDN)));
    void'(k.add(ksc_asm::fadd(7, 1, 1, RM_RDN, 0, 1)));
    void'(k.add(ksc_asm::fadd(8, 1, 1, RM_RNE, 0, 1)));
    void'(k.add(ksc_asm::mov(9, 32'h4020_0000)));
    void'(k.add(ksc_asm::f2i(10, 9, 0, RM_RNE)));
    void'(k.add(ksc_asm::f2i(11, 9, 0, RM_RMM)));
    void'(k.add(ksc_asm::fadd(12, 9, 9, RM_RNE, 1, 1)));
    void'(k.add(ksc_asm::f2i(13, 12, 0, RM_RMM)));
    void'(k.add(ksc_asm::f2i(14, 12, 1, RM_RNE)));
    void'(k.add(ksc_asm::mov(15, 32'h7F80_0001)));
    void'(k.add(ksc_asm::f2i(16, 15, 0, RM_RNE)));
    void'(k.add(ksc_asm::fmul(17, 15, 1, RM_RNE)));
    void'(k.add(ksc_asm::fminmax(0, 18, 15, 1)));
    void'(k.add(ksc_asm::mov(19, 32'h8000_0000)));
    void'(k.add(ksc_asm::fminmax(0, 20, 8, 19)));
    void'(k.add(ksc_asm::fminmax(1, 21, 19, 8)));
    void'(k.add(ksc_asm::mov(22, 32'h0100_0001)));
    void'(k.add(ksc_asm::i2f(23, 22, 0, RM_RNE)));
    void'(k.add(ksc_asm::i2f(24, 22, 0, RM_RUP)));
    void'(k.add(ksc_asm::ffma(25, 9, 9, 1, RM_RNE)));
    void'(k.add(ksc_asm::fsetp(1, 15, 1, CMP_NE)));
    void'(k.add(ksc_asm::fsetp(2, 15, 1, CMP_EQ)));
    void'(k.add(ksc_asm::fsetp(3, 8, 19, CMP_EQ)));
    void'(k.add(ksc_asm::mov(26, 32'h7F7F_FFFF)));
    void'(k.add(ksc_asm::fmul(27, 26, 26, RM_RTZ)));
    void'(k.add(ksc_asm::fmul(28, 26, 26, RM_RNE)));
    void'(k.add(ksc_asm::mov(29, 32'h0000_0001)));
    void'(k.add(ksc_asm::fmul(30, 29, 9, RM_RNE)));
    void'(k.add(ksc_asm::exit_warp()));
    w = run(k, code, mem, 32, '1, steps);
    expect_word("1 + 2^-24 RNE", w.regs[3][0], 32'h3F80_0000);
    expect_word("1 + 2^-24 RUP", w.regs[4][0], 32'h3F80_0001);
    expect_word("1 + 2^-24 RMM", w.regs[5][0], 32'h3F80_0001);
    expect_word("1 + 2^-24 RDN", w.regs[6][0], 32'h3F80_0000);
    expect_word("1 - 1 RDN", w.regs[7][0], 32'h8000_0000);
    expect_word("1 - 1 RNE", w.regs[8][0], 32'h0000_0000);
    expect_word("F2I 2.5 RNE", w.regs[10][0], 32'd2);
    expect_word("F2I 2.5 RMM", w.regs[11][0], 32'd3);
    expect_word("-2.5 - 2.5", w.regs[12][0], 32'hC0A0_0000);
    expect_word("F2I -5 RMM", w.regs[13][0], 32'hFFFF_FFFB);
    expect_word("F2I -5 unsigned", w.regs[14][0], 32'h0);
    expect_word("F2I NaN", w.regs[16][0], 32'h7FFF_FFFF);
    expect_word("FMUL NaN", w.regs[17][0], 32'h7FC0_0000);
    expect_word("FMIN NaN, 1", w.regs[18][0], 32'h3F80_0000);
    expect_word("FMIN +0, -0", w.regs[20][0], 32'h8000_0000);
    expect_word("FMAX -0, +0", w.regs[21][0], 32'h0000_0000);
    expect_word("I2F 2^24+1 RNE", w.regs[23][0], 32'h4B80_0000);
    expect_word("I2F 2^24+1 RUP", w.regs[24][0], 32'h4B80_0001);
    expect_word("FFMA 2.5*2.5+1", w.regs[25][0], 32'h40E8_0000);
    expect_word("FSETP NaN NE", word_t'(w.preds[1]), 32'hFFFF_FFFF);
    expect_word("FSETP NaN EQ", word_t'(w.preds[2]), 32'h0);
    expect_word("FSETP +0 EQ -0", word_t'(w.preds[3]), 32'hFFFF_FFFF);
    expect_word("max*max RTZ", w.regs[27][0], 32'h7F7F_FFFF);
    expect_word("max*max RNE", w.regs[28][0], 32'h7F80_0000);
    expect_word("min subnormal * 2.5", w.regs[30][0], 32'h0000_0002);

    // Check an if/else nest and reconvergence
    k = new("diverge", 32'h2000);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    join_point = k.add(ksc_asm::ssy(0));
    void'(k.add(ksc_asm::isetpi(0, 1, 8, CMP_LT)));
    then_branch = k.add(ksc_asm::guard(ksc_asm::bra(0), 0, 1));
    void'(k.add(ksc_asm::mov(5, 1)));
    void'(k.add(ksc_asm::sync()));
    k.patch(then_branch, k.here());
    void'(k.add(ksc_asm::mov(5, 2)));
    void'(k.add(ksc_asm::sync()));
    k.patch(join_point, k.here());
    void'(k.add(ksc_asm::iaddi(6, 5, 10)));
    void'(k.add(ksc_asm::exit_warp()));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("then lane 3", w.regs[5][3], 1);
    expect_word("else lane 8", w.regs[5][8], 2);
    expect_word("join lane 31", w.regs[6][31], 12);
    expect_word("join lane 0", w.regs[6][0], 11);
    expect_word("steps through both paths", steps.size(), 10);
    expect_word("else path first", steps[4].pc, 32'h2030);
    expect_word("else MOV signature", steps[4].sig, 32'hFFFF_FE01);
    expect_word("stack empty at exit", w.stack.size(), 0);

    // Check the stack limits
    k = new("overflow", 32'h3000);
    for (int n = 0; n < 17; n++) void'(k.add(ksc_asm::ssy(32'h3800)));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("17th SSY traps", w.trap_cause, TRAP_STACK_OVF);
    expect_word("overflow pc", w.trap_pc, 32'h3080);
    k = new("underflow", 32'h3900);
    void'(k.add(ksc_asm::sync()));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("SYNC on empty stack", w.trap_cause, TRAP_STACK_UNF);

    // Check partial exit with live threads popping as SYNC
    k = new("exit", 32'h4000);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::isetpi(0, 1, 16, CMP_LT)));
    void'(k.add(ksc_asm::guard(ksc_asm::exit_warp(), 0)));
    void'(k.add(ksc_asm::mov(2, 9)));
    void'(k.add(ksc_asm::exit_warp()));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("EXIT signature", steps[2].sig, 32'h0);
    expect_word("MOV 9 on lanes 16 to 31", steps[3].sig, 32'h0007_0007);
    expect_word("lane 20 ran MOV", w.regs[2][20], 9);
    expect_word("lane 3 did not", w.regs[2][3], 0);
    expect_word("all exited", word_t'(w.exited), 32'hFFFF_FFFF);
    expect_word("finished", word_t'(w.finished), 1);

    // Check memory, misalignment, error lines and same-word stores
    k = new("memory", 32'h5000);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 1, 2)));
    void'(k.add(ksc_asm::iaddi(2, 2, 32'h0000_8000)));
    void'(k.add(ksc_asm::stg(2, 0, 1)));
    void'(k.add(ksc_asm::ldg(3, 2, 4)));
    void'(k.add(ksc_asm::sts(2, 0, 1)));
    void'(k.add(ksc_asm::mov(4, 32'h0000_9000)));
    void'(k.add(ksc_asm::stg(4, 0, 1)));
    void'(k.add(ksc_asm::stg(2, 2, 1)));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("LDG neighbour lane 4", w.regs[3][4], 5);
    expect_word("global word of lane 7", mem.read(0, 0, 32'h801C), 7);
    expect_word("shared word in partition 1", mem.read(1, 1, 32'h801C), 7);
    expect_word("highest lane wins", mem.read(0, 0, 32'h9000), 31);
    expect_word("misaligned store traps", w.trap_cause, TRAP_MISALIGNED);
    expect_word("misaligned pc", w.trap_pc, 32'h5040);

    mem.mark_bad(0, 0, 32'h0000_A000);
    k = new("memerr", 32'h6000);
    void'(k.add(ksc_asm::mov(2, 32'h0000_A004)));
    void'(k.add(ksc_asm::ldg(3, 2, 0)));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("error line traps", w.trap_cause, TRAP_MEM_ERR);
    expect_word("no register written", w.regs[3][0], 0);

    // Check decode-time traps
    k = new("range", 32'h7000);
    void'(k.add(ksc_asm::iadd(8, 1, 1)));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("R8 with 8 registers", w.trap_cause, TRAP_REG_RANGE);
    k = new("illegal", 32'h7100);
    void'(k.add(ksc_asm::encode(opcode_e'(6'h12))));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("opcode 0x12", w.trap_cause, TRAP_ILLEGAL);
    k = new("imad_imm", 32'h7200);
    void'(k.add(ksc_asm::encode(OP_IMAD, 1, 1, 1, 1)));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("IMAD with b_imm", w.trap_cause, TRAP_ILLEGAL);
    k = new("bad_rm", 32'h7300);
    void'(k.add(ksc_asm::encode(OP_FADD, 1, 1, 1, 0, 0, ksc_asm::rform(0, 5))));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("FADD rm 5", w.trap_cause, TRAP_ILLEGAL);
    code.mark_bad(32'h7408);
    k = new("fetch", 32'h7400);
    void'(k.add(ksc_asm::nop()));
    void'(k.add(ksc_asm::nop()));
    w = run(k, code, mem, 8, '1, steps);
    expect_word("fetch error line", w.trap_cause, TRAP_FETCH_ERR);
    expect_word("fetch error pc", w.trap_pc, 32'h7400);

    // Check the guard against a partial launch mask
    k = new("mask", 32'h7500);
    void'(k.add(ksc_asm::mov(1, 1)));
    void'(k.add(ksc_asm::exit_warp()));
    w = run(k, code, mem, 8, 32'h0000_000F, steps);
    expect_word("mask 0xF signature", steps[0].sig, 32'h0000_000F);
    expect_word("lane 4 untouched", w.regs[1][4], 0);

    $display("model self-test: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST model_selftest PASSED");
    else $error("TEST model_selftest FAILED");
    $finish;
  end

endmodule
