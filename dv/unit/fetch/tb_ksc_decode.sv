// Decoder table testbench

module tb_ksc_decode;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned SamplesPerOpcode = 400;

  // New opcodes that round, those that do not, and both negate bits of the low word
  localparam logic [5:0] RoundingOps[5] = '{6'h28, 6'h29, 6'h2A, 6'h2D, 6'h2F};
  localparam logic [5:0] PlainOps[3] = '{6'h2B, 6'h2C, 6'h2E};
  localparam logic [63:0] NegBoth = 64'h0000_0000_0060_0000;

  logic        [         63:0] inst;
  logic        [      PcW-1:0] pc;
  logic        [RegCountW-1:0] reg_count;
  logic                        fetch_err;
  dec_t                        dec;

  int unsigned                 checks;
  int unsigned                 errors;
  int unsigned                 traps_seen[16];

  ksc_decode u_dut (
      .inst_i     (inst),
      .pc_i       (pc),
      .reg_count_i(reg_count),
      .fetch_err_i(fetch_err),
      .dec_o      (dec)
  );

  // Reference decode written from the instruction-set tables
  function automatic dec_t expect_dec(logic [63:0] w, logic [PcW-1:0] at, int count, logic err);
    dec_t        e;
    logic  [5:0] op;
    logic  [2:0] fn;
    logic  [2:0] rm;
    logic        imm_flag;
    bit          legal;
    bit          allows_imm;
    bit          rd_is_reg;
    bit          rd_is_pred;
    bit          ra_read;
    bit          rb_read;
    bit          rc_read;
    bit          range_bad;
    pipe_e       unit;

    op           = w[63:58];
    imm_flag     = w[35];
    fn           = w[34:32];
    rm           = w[25:23];

    legal        = 1;
    allows_imm   = 0;
    rd_is_reg    = 0;
    rd_is_pred   = 0;
    ra_read      = 0;
    rb_read      = 0;
    rc_read      = 0;
    unit         = PIPE_INT;

    e            = '0;
    e.opcode     = opcode_e'(op);
    e.func       = fn;
    e.rm         = rm;
    e.neg_a      = w[22];
    e.neg_c      = w[21];
    e.imm        = w[31:0];
    e.guard_neg  = w[56];
    e.guard_pred = w[55:54];
    e.rd         = w[53:48];
    e.ra         = w[47:42];
    e.rb         = w[41:36];
    e.rc         = w[31:26];
    e.pc         = at;
    e.guard_en   = w[57];

    case (op)
      6'h00: ;
      6'h01, 6'h02, 6'h03: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
      end
      6'h04, 6'h08, 6'h09, 6'h0A: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        if (fn > 1) legal = 0;
      end
      6'h05: begin
        ra_read   = 1;
        rb_read   = 1;
        rc_read   = 1;
        rd_is_reg = 1;
        if (imm_flag) legal = 0;
      end
      6'h06: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        if (fn > 3) legal = 0;
      end
      6'h07: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        if (fn != 0) legal = 0;
      end
      6'h0B: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        e.reads_pa = 1;
        e.pa = fn[1:0];
      end
      6'h0C: begin
        allows_imm = 1;
        rb_read = 1;
        rd_is_reg = 1;
      end
      6'h0D, 6'h0E: begin
        allows_imm = 1;
        ra_read = 1;
        rb_read = 1;
        rd_is_pred = 1;
        if (fn > 5) legal = 0;
      end
      6'h0F: begin
        rd_is_reg = 1;
        if (fn > 5) legal = 0;
      end
      6'h10: begin
        rd_is_pred = 1;
        e.reads_pa = 1;
        e.pa = w[43:42];
        e.reads_pb = 1;
        e.pb = w[37:36];
        if (fn > 2) legal = 0;
      end
      6'h20, 6'h21: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        if (rm > 4) legal = 0;
      end
      6'h22: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rc_read = 1;
        rd_is_reg = 1;
        if (rm > 4) legal = 0;
      end
      6'h23, 6'h24: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
      end
      6'h25: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rd_is_pred = 1;
      end
      6'h26, 6'h27: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rd_is_reg = 1;
        if (fn > 1) legal = 0;
        if (rm > 4) legal = 0;
      end
      6'h11: begin
        ra_read   = 1;
        rb_read   = 1;
        rc_read   = 1;
        rd_is_reg = 1;
        if (fn > 3) legal = 0;
        if (imm_flag) legal = 0;
      end
      6'h28, 6'h29, 6'h2D: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
        if (rm > 4) legal = 0;
      end
      6'h2A, 6'h2F: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rc_read = 1;
        rd_is_reg = 1;
        if (rm > 4) legal = 0;
      end
      6'h2B, 6'h2C: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rb_read = 1;
        rd_is_reg = 1;
      end
      6'h2E: begin
        unit = PIPE_FMA;
        ra_read = 1;
        rd_is_reg = 1;
        if (fn > 1) legal = 0;
      end
      6'h30, 6'h34: unit = PIPE_CTRL;
      6'h31, 6'h32, 6'h33: begin
        unit = PIPE_CTRL;
        e.guard_en = 0;
      end
      6'h38, 6'h3A: begin
        unit = PIPE_MEM;
        ra_read = 1;
        rd_is_reg = 1;
      end
      6'h39, 6'h3B: begin
        unit = PIPE_MEM;
        ra_read = 1;
        rb_read = 1;
      end
      default: legal = 0;
    endcase

    if (allows_imm && imm_flag) begin
      e.b_imm = 1;
      rb_read = 0;
    end
    e.reads_a = ra_read;
    e.reads_b = rb_read;
    e.reads_c = rc_read;
    e.wr_kind = rd_is_reg ? WR_REG : (rd_is_pred ? WR_PRED : WR_NONE);
    e.pipe = unit;

    range_bad = (ra_read && (int'(w[47:42]) >= count))
             || (rb_read && (int'(w[41:36]) >= count))
             || (rc_read && (int'(w[31:26]) >= count))
             || (rd_is_reg && (int'(w[53:48]) >= count));

    if (err) e.trap = TRAP_FETCH_ERR;
    else if (!legal) e.trap = TRAP_ILLEGAL;
    else if (range_bad) e.trap = TRAP_REG_RANGE;
    else e.trap = TRAP_NONE;

    if (e.trap != TRAP_NONE) begin
      e.pipe     = PIPE_CTRL;
      e.b_imm    = 0;
      e.guard_en = 0;
      e.reads_a  = 0;
      e.reads_b  = 0;
      e.reads_c  = 0;
      e.reads_pa = 0;
      e.reads_pb = 0;
      e.pa       = 0;
      e.pb       = 0;
      e.wr_kind  = WR_NONE;
    end
    return e;
  endfunction

  // Apply one word and compare with the expected entry
  task automatic check(input logic [63:0] w, input int count, input logic err, input dec_t want,
                       input string what);
    inst      = w;
    reg_count = RegCountW'(count);
    fetch_err = err;
    pc        = {$urandom, 3'b000};
    want.pc   = pc;
    #1;
    checks++;
    traps_seen[dec.trap]++;
    if (dec !== want) begin
      errors++;
      if (errors <= 10) begin
        $error("%s: word %h count %0d err %0d\n  got  %p\n  want %p", what, w, count, err, dec,
               want);
      end
    end
  endtask

  // Build a word from fields
  function automatic logic [63:0] enc(logic [5:0] op, logic [5:0] rd, logic [5:0] ra,
                                      logic [5:0] rb, logic bimm, logic [2:0] fn, logic [31:0] imm);
    return {op, 1'b0, 1'b0, 2'd0, rd, ra, rb, bimm, fn, imm};
  endfunction

  // Low word in register form: rc, rm, both negations clear
  function automatic logic [31:0] low(logic [5:0] rc, logic [2:0] rm);
    return {rc, rm, 23'd0};
  endfunction

  // Apply a directed case whose cause is stated by hand
  task automatic directed(input logic [63:0] w, input int count, input logic err,
                          input trap_cause_e cause, input string what);
    dec_t want;
    want = expect_dec(w, '0, count, err);
    if (want.trap !== cause) begin
      errors++;
      $error("%s: reference gives cause %s, expected %s", what, want.trap.name(), cause.name());
    end
    check(w, count, err, want, what);
    if (dec.trap !== cause) begin
      errors++;
      $error("%s: cause %s, expected %s", what, dec.trap.name(), cause.name());
    end
  endtask

  initial begin
    logic [63:0] w;
    int          count;
    logic        err;
    dec_t        want;

    checks = 0;
    errors = 0;

    // Sweep every opcode with random fields
    $display("tb_ksc_decode: sweeping 64 opcodes x %0d samples", SamplesPerOpcode);
    for (int op = 0; op < 64; op++) begin
      for (int n = 0; n < SamplesPerOpcode; n++) begin
        w = {$urandom, $urandom};
        w[63:58] = 6'(op);
        case ($urandom_range(
            0, 3
        ))
          0: count = 64;
          1: count = $urandom_range(1, 8);
          default: count = $urandom_range(1, 64);
        endcase
        err  = ($urandom_range(0, 15) == 0);
        want = expect_dec(w, '0, count, err);
        check(w, count, err, want, "sweep");
      end
    end
    $display("tb_ksc_decode: sweep done, %0d checks, %0d errors", checks, errors);

    // Illegal encodings
    $display("tb_ksc_decode: directed illegal and range cases");
    directed(enc(6'h12, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x12");
    directed(enc(6'h1F, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x1F");
    directed(enc(6'h36, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x36");
    directed(enc(6'h35, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x35");
    directed(enc(6'h3C, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x3C");
    directed(enc(6'h3F, 0, 0, 0, 0, 0, 0), 64, 0, TRAP_ILLEGAL, "opcode 0x3F");
    directed(enc(6'h04, 1, 2, 3, 0, 2, 0), 64, 0, TRAP_ILLEGAL, "IMULHI func 2");
    directed(enc(6'h06, 1, 2, 3, 0, 4, 0), 64, 0, TRAP_ILLEGAL, "LOP func 4");
    directed(enc(6'h07, 1, 2, 3, 0, 1, 0), 64, 0, TRAP_ILLEGAL, "SHL func 1");
    directed(enc(6'h08, 1, 2, 3, 1, 7, 0), 64, 0, TRAP_ILLEGAL, "SHR func 7");
    directed(enc(6'h0D, 1, 2, 3, 0, 6, 0), 64, 0, TRAP_ILLEGAL, "ISETP func 6");
    directed(enc(6'h0E, 1, 2, 3, 0, 7, 0), 64, 0, TRAP_ILLEGAL, "ISETPU func 7");
    directed(enc(6'h0F, 1, 0, 0, 0, 6, 0), 64, 0, TRAP_ILLEGAL, "S2R func 6");
    directed(enc(6'h10, 1, 2, 3, 0, 3, 0), 64, 0, TRAP_ILLEGAL, "PSETP func 3");
    directed(enc(6'h26, 1, 2, 0, 0, 2, 0), 64, 0, TRAP_ILLEGAL, "F2I func 2");
    directed(enc(6'h05, 1, 2, 3, 1, 0, {6'd4, 26'd0}), 64, 0, TRAP_ILLEGAL, "IMAD b_imm");
    directed(enc(6'h20, 1, 2, 3, 0, 0, {6'd0, 3'd5, 23'd0}), 64, 0, TRAP_ILLEGAL, "FADD rm 5");
    directed(enc(6'h22, 1, 2, 3, 0, 0, {6'd4, 3'd7, 23'd0}), 64, 0, TRAP_ILLEGAL, "FFMA rm 7");
    directed(enc(6'h27, 1, 2, 0, 0, 0, {6'd0, 3'd6, 23'd0}), 64, 0, TRAP_ILLEGAL, "I2F rm 6");

    // Legal corner values
    directed(enc(6'h25, 1, 2, 3, 0, 7, 0), 64, 0, TRAP_NONE, "FSETP func 7");
    directed(enc(6'h22, 1, 2, 3, 0, 7, {6'd4, 3'd4, 23'd0}), 64, 0, TRAP_NONE, "FFMA rm 4");
    directed(enc(6'h23, 1, 2, 3, 0, 0, {6'd0, 3'd7, 23'd0}), 64, 0, TRAP_NONE, "FMIN rm 7");
    directed(enc(6'h0C, 1, 0, 63, 1, 0, 32'h1234), 8, 0, TRAP_NONE, "MOV imm, rb unused");
    directed(enc(6'h25, 63, 2, 3, 0, 0, 0), 4, 0, TRAP_NONE, "FSETP pred dest 63");
    directed(enc(6'h39, 63, 2, 3, 0, 0, 0), 4, 0, TRAP_NONE, "STG rd unused");
    directed(enc(6'h38, 1, 2, 63, 1, 0, 0), 4, 0, TRAP_NONE, "LDG ignores b_imm");

    // Packed FP16 and dot-product opcodes
    $display("tb_ksc_decode: directed packed FP16 and dot-product cases");
    for (int fn = 0; fn < 8; fn++) begin
      directed(enc(6'h11, 1, 2, 3, 0, 3'(fn), low(4, 3'(fn))), 64, 0,
               (fn < 4) ? TRAP_NONE : TRAP_ILLEGAL, $sformatf("IDP4 func %0d", fn));
    end
    directed(enc(6'h11, 1, 2, 3, 1, 0, low(4, 0)), 64, 0, TRAP_ILLEGAL, "IDP4 b_imm");
    directed(enc(6'h11, 50, 2, 3, 1, 0, low(4, 0)), 8, 0, TRAP_ILLEGAL, "IDP4 b_imm over range");
    foreach (RoundingOps[i]) begin
      for (int rm = 0; rm < 8; rm++) begin
        directed(enc(RoundingOps[i], 1, 2, 3, 0, 0, low(4, 3'(rm))), 64, 0,
                 (rm < 5) ? TRAP_NONE : TRAP_ILLEGAL, $sformatf(
                 "opcode %h rm %0d", RoundingOps[i], rm));
      end
    end
    foreach (PlainOps[i]) begin
      for (int rm = 0; rm < 8; rm++) begin
        directed(enc(PlainOps[i], 1, 2, 3, 0, 1, low(4, 3'(rm))), 64, 0, TRAP_NONE, $sformatf(
                 "opcode %h rm %0d ignored", PlainOps[i], rm));
      end
    end
    directed(enc(6'h11, 1, 2, 3, 0, 0, low(4, 7)), 64, 0, TRAP_NONE, "IDP4 ignores rm");
    for (int fn = 0; fn < 8; fn++) begin
      directed(enc(6'h2E, 1, 2, 3, 0, 3'(fn), 0), 64, 0, (fn < 2) ? TRAP_NONE : TRAP_ILLEGAL,
               $sformatf("H2F func %0d", fn));
      directed(enc(6'h2F, 1, 2, 3, 0, 3'(fn), low(4, 0)), 64, 0, TRAP_NONE, $sformatf(
               "FDOT2 func %0d", fn));
      directed(enc(6'h28, 1, 2, 3, 0, 3'(fn), low(4, 0)), 64, 0, TRAP_NONE, $sformatf(
               "HADD2 func %0d", fn));
    end

    // Sources, pipe and b_imm of the new opcodes
    for (int op = 'h28; op <= 'h2F; op++) begin
      directed(enc(6'(op), 1, 2, 3, 1, 0, low(4, 0)) | NegBoth, 64, 0, TRAP_NONE, $sformatf(
               "opcode %h ignores b_imm", op));
      if (dec.pipe !== PIPE_FMA || dec.b_imm !== 1'b0 || dec.wr_kind !== WR_REG) begin
        errors++;
        $error("opcode %h: pipe %s b_imm %0d wr_kind %s", op, dec.pipe.name(), dec.b_imm,
               dec.wr_kind.name());
      end
      if (dec.reads_a !== 1'b1 || dec.reads_b !== (op != 'h2E)
          || dec.reads_c !== (op == 'h2A || op == 'h2F) || !dec.neg_a || !dec.neg_c) begin
        errors++;
        $error("opcode %h: reads a %0d b %0d c %0d, neg %0d%0d", op, dec.reads_a, dec.reads_b,
               dec.reads_c, dec.neg_a, dec.neg_c);
      end
    end
    directed(enc(6'h11, 1, 2, 3, 0, 2, low(4, 0)), 64, 0, TRAP_NONE, "IDP4 sources");
    if (dec.pipe !== PIPE_INT || !dec.reads_a || !dec.reads_b || !dec.reads_c
        || dec.wr_kind !== WR_REG || dec.func !== 3'd2) begin
      errors++;
      $error("IDP4: pipe %s reads %0d%0d%0d wr_kind %s func %0d", dec.pipe.name(), dec.reads_a,
             dec.reads_b, dec.reads_c, dec.wr_kind.name(), dec.func);
    end

    // Register range of the new opcodes
    directed(enc(6'h11, 1, 2, 3, 0, 0, low(10, 0)), 10, 0, TRAP_REG_RANGE, "IDP4 rc = count");
    directed(enc(6'h11, 1, 2, 10, 0, 0, low(9, 0)), 10, 0, TRAP_REG_RANGE, "IDP4 rb = count");
    directed(enc(6'h11, 9, 9, 9, 0, 3, low(9, 0)), 10, 0, TRAP_NONE, "IDP4 all at count-1");
    directed(enc(6'h2A, 1, 2, 3, 0, 0, low(10, 0)), 10, 0, TRAP_REG_RANGE, "HFMA2 rc = count");
    directed(enc(6'h2F, 1, 2, 3, 0, 0, low(10, 0)), 10, 0, TRAP_REG_RANGE, "FDOT2 rc = count");
    directed(enc(6'h2F, 10, 2, 3, 0, 0, low(4, 0)), 10, 0, TRAP_REG_RANGE, "FDOT2 rd = count");
    directed(enc(6'h28, 1, 2, 3, 0, 0, low(63, 0)), 8, 0, TRAP_NONE, "HADD2 rc unused");
    directed(enc(6'h28, 1, 2, 8, 1, 0, low(4, 0)), 8, 0, TRAP_REG_RANGE, "HADD2 b_imm, rb = count");
    directed(enc(6'h2B, 1, 8, 3, 0, 0, 0), 8, 0, TRAP_REG_RANGE, "HMIN2 ra = count");
    directed(enc(6'h2D, 1, 2, 8, 0, 0, 0), 8, 0, TRAP_REG_RANGE, "F2H2 rb = count");
    directed(enc(6'h2E, 1, 2, 63, 0, 1, low(63, 7)), 8, 0, TRAP_NONE, "H2F rb and rc unused");
    directed(enc(6'h2E, 8, 2, 3, 0, 0, 0), 8, 0, TRAP_REG_RANGE, "H2F rd = count");
    directed(enc(6'h2E, 50, 2, 3, 0, 2, 0), 8, 0, TRAP_ILLEGAL, "H2F func 2 over range");
    directed(enc(6'h29, 1, 2, 3, 0, 0, low(4, 5)), 8, 1, TRAP_FETCH_ERR,
             "fetch error over HMUL2 rm 5");

    // Register range
    directed(enc(6'h01, 1, 10, 3, 0, 0, 0), 10, 0, TRAP_REG_RANGE, "IADD ra = count");
    directed(enc(6'h01, 1, 9, 3, 0, 0, 0), 10, 0, TRAP_NONE, "IADD ra = count-1");
    directed(enc(6'h01, 10, 2, 3, 0, 0, 0), 10, 0, TRAP_REG_RANGE, "IADD rd = count");
    directed(enc(6'h05, 1, 2, 3, 0, 0, {6'd10, 26'd0}), 10, 0, TRAP_REG_RANGE, "IMAD rc = count");
    directed(enc(6'h39, 0, 2, 40, 0, 0, 0), 40, 0, TRAP_REG_RANGE, "STG rb = count");
    directed(enc(6'h0C, 1, 0, 63, 0, 0, 0), 8, 0, TRAP_REG_RANGE, "MOV rb = 63");
    directed(enc(6'h0F, 1, 0, 0, 0, 0, 0), 1, 0, TRAP_REG_RANGE, "S2R rd 1 of 1");

    // Priority of causes
    directed(enc(6'h04, 50, 2, 3, 0, 3, 0), 8, 0, TRAP_ILLEGAL, "illegal over range");
    directed(enc(6'h04, 50, 2, 3, 0, 3, 0), 8, 1, TRAP_FETCH_ERR, "fetch error over illegal");
    directed(enc(6'h01, 50, 2, 3, 0, 0, 0), 8, 1, TRAP_FETCH_ERR, "fetch error over range");

    // Trapping instructions read and write nothing
    directed(enc(6'h3E, 1, 2, 3, 0, 0, 0) | 64'h0200_0000_0000_0000, 64, 0, TRAP_ILLEGAL,
             "guarded illegal");
    if (dec.pipe !== PIPE_CTRL || dec.wr_kind !== WR_NONE || dec.reads_a || dec.guard_en) begin
      errors++;
      $error("guarded illegal: not a read-free control entry");
    end

    $display("tb_ksc_decode: causes seen none %0d illegal %0d range %0d fetch %0d",
             traps_seen[TRAP_NONE], traps_seen[TRAP_ILLEGAL], traps_seen[TRAP_REG_RANGE],
             traps_seen[TRAP_FETCH_ERR]);
    if (traps_seen[TRAP_NONE] == 0 || traps_seen[TRAP_ILLEGAL] == 0
        || traps_seen[TRAP_REG_RANGE] == 0 || traps_seen[TRAP_FETCH_ERR] == 0) begin
      errors++;
      $error("a trap cause was never exercised");
    end

    if (errors != 0) begin
      $fatal(1, "tb_ksc_decode: FAIL, %0d of %0d checks wrong", errors, checks);
    end
    $display("tb_ksc_decode: PASS, %0d checks", checks);
    $finish;
  end

endmodule
