// FP model check against SoftFloat vectors

module ksc_fp_model_tb;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_fp_model_pkg::*;
  import ksc_model_pkg::ksc_int_idp4;
  import ksc_model_pkg::ksc_code_image;
  import ksc_model_pkg::ksc_memory;
  import ksc_model_pkg::ksc_warp_model;
  import ksc_model_pkg::step_t;

  localparam int MaxReports = 20;
  localparam int ProgressStep = 50000;

  string           vector_path;
  string           line;
  string           key;
  string           report;
  int              file;
  int              fields;
  int unsigned     opcode;
  int unsigned     func;
  int unsigned     rm;
  int unsigned     neg_a;
  int unsigned     neg_c;
  int unsigned     a;
  int unsigned     b;
  int unsigned     c;
  int unsigned     expect_word;
  longint unsigned inst;
  int unsigned     reg_count;
  int unsigned     expect_cause;
  int unsigned     got;
  int unsigned     declared;
  int unsigned     total;
  int unsigned     mismatches;
  int unsigned     bad_lines;
  bit              trailer_seen;
  int unsigned     vectors_by_key   [string];
  int unsigned     mismatches_by_key[string];

  function automatic string mode_name(int unsigned mode);
    case (mode)
      int'(RM_RNE): return "RNE";
      int'(RM_RTZ): return "RTZ";
      int'(RM_RDN): return "RDN";
      int'(RM_RUP): return "RUP";
      int'(RM_RMM): return "RMM";
      default: return $sformatf("rm%0d", mode);
    endcase
  endfunction

  // Table row label: operation, then mode
  function automatic string row_name(string operation, string mode);
    string text;
    text = operation;
    while (text.len() < 10) text = {text, " "};
    text = {text, mode};
    while (text.len() < 15) text = {text, " "};
    return text;
  endfunction

  function automatic string opcode_name(int unsigned opcode);
    opcode_e code;
    string   name;
    code = opcode_e'(opcode);
    name = code.name();
    return name.substr(3, name.len() - 1);
  endfunction

  function automatic string cause_name(int unsigned cause);
    case (cause)
      int'(TRAP_NONE): return "exec";
      int'(TRAP_ILLEGAL): return "ill";
      int'(TRAP_REG_RANGE): return "range";
      default: return $sformatf("trap%0d", cause);
    endcase
  endfunction

  // Run one instruction on a fresh warp and return the first wrong lane's text, or an empty string
  function automatic string run_instruction(bit [63:0] raw, int unsigned registers, int unsigned a,
                                            int unsigned b, int unsigned c, int unsigned cause,
                                            int unsigned value);
    ksc_code_image code;
    ksc_memory     mem;
    ksc_warp_model warp;
    step_t         result;
    int unsigned   rd;
    rd   = raw[RdLsb+:RegIdxW];
    code = new();
    mem  = new();
    code.put(0, raw);
    warp = new(code, mem, 2'd0, 5'd0, 16'd0, 0, '1, int'(registers), 3'd0, 0);

    // Put the operands in every lane, in the order a, b, c
    for (int lane = 0; lane < WarpSize; lane++) begin
      warp.regs[raw[RaLsb+:RegIdxW]][lane] = a;
      warp.regs[raw[RbLsb+:RegIdxW]][lane] = b;
      warp.regs[raw[RcLsb+:RegIdxW]][lane] = c;
    end

    result = warp.step();
    if (int'(result.cause) != int'(cause))
      return $sformatf("cause %0d, expected %0d", int'(result.cause), cause);
    for (int lane = 0; lane < WarpSize; lane++) begin
      if (warp.regs[rd][lane] != value)
        return $sformatf("lane %0d R%0d = %08h, expected %08h", lane, rd, warp.regs[rd][lane], value);
    end
    return "";
  endfunction

  function automatic string cond_name(int unsigned cond);
    case (cond)
      int'(CMP_EQ): return "EQ";
      int'(CMP_NE): return "NE";
      int'(CMP_LT): return "LT";
      int'(CMP_LE): return "LE";
      int'(CMP_GT): return "GT";
      int'(CMP_GE): return "GE";
      int'(CMP_NUM): return "NUM";
      default: return "NAN";
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("VECTORS=%s", vector_path)) $fatal(1, "give the vector file as +VECTORS=<path>");
    file = $fopen(vector_path, "r");
    if (file == 0) $fatal(1, "cannot open %s", vector_path);
    $display("FP model check: reading %s", vector_path);

    forever begin
      if ($fgets(line, file) == 0) break;

      // Take the trailer with the vector count
      if (line.substr(0, 2) == "end") begin
        fields = $sscanf(line, "end %d", declared);
        trailer_seen = fields == 1;
        continue;
      end

      // Run an instruction through the interpreter: decode checks, operands and the written register
      if (line.substr(0, 1) == "i ") begin
        fields = $sscanf(line, "i %h %h %h %h %h %h %h", inst, reg_count, a, b, c, expect_cause, expect_word);
        if (fields != 7 || trailer_seen) begin
          bad_lines++;
          $error("unreadable instruction line: %s", line);
          continue;
        end
        key = row_name({"run.", opcode_name(inst[OpcodeLsb+:OpcodeW])}, cause_name(expect_cause));
        total++;
        vectors_by_key[key]++;
        report = run_instruction(inst, reg_count, a, b, c, expect_cause, expect_word);
        if (report != "") begin
          mismatches++;
          mismatches_by_key[key]++;
          if (mismatches <= MaxReports)
            $error(
                "%s inst=%016h registers=%0d a=%08h b=%08h c=%08h: %s", key, inst, reg_count, a, b, c, report
            );
        end
        continue;
      end

      fields =
          $sscanf(line, "%h %h %h %h %h %h %h %h %h", opcode, func, rm, neg_a, neg_c, a, b, c, expect_word);
      if (fields != 9 || trailer_seen) begin
        bad_lines++;
        $error("unreadable vector line: %s", line);
        continue;
      end

      // Run the vector through the model
      case (opcode)
        int'(OP_FADD): begin
          got = ksc_fp_add(a, b, neg_a, neg_c, rm);
          key = row_name("FADD", mode_name(rm));
        end
        int'(OP_FMUL): begin
          got = ksc_fp_mul(a, b, neg_a, rm);
          key = row_name("FMUL", mode_name(rm));
        end
        int'(OP_FFMA): begin
          got = ksc_fp_fma(a, b, c, neg_a, neg_c, rm);
          key = row_name("FFMA", mode_name(rm));
        end
        int'(OP_FMIN): begin
          got = ksc_fp_min(a, b);
          key = row_name("FMIN", "-");
        end
        int'(OP_FMAX): begin
          got = ksc_fp_max(a, b);
          key = row_name("FMAX", "-");
        end
        int'(OP_FSETP): begin
          got = ksc_fp_cmp(a, b, func);
          key = row_name({"FSETP.", cond_name(func)}, "-");
        end
        int'(OP_F2I): begin
          got = ksc_fp_f2i(a, func, rm);
          key = row_name(func != 0 ? "F2IU" : "F2I", mode_name(rm));
        end
        int'(OP_I2F): begin
          got = ksc_fp_i2f(a, func, rm);
          key = row_name(func != 0 ? "I2FU" : "I2F", mode_name(rm));
        end
        int'(OP_HADD2): begin
          got = ksc_fp_hadd2(a, b, neg_a, neg_c, rm);
          key = row_name("HADD2", mode_name(rm));
        end
        int'(OP_HMUL2): begin
          got = ksc_fp_hmul2(a, b, neg_a, rm);
          key = row_name("HMUL2", mode_name(rm));
        end
        int'(OP_HFMA2): begin
          got = ksc_fp_hfma2(a, b, c, neg_a, neg_c, rm);
          key = row_name("HFMA2", mode_name(rm));
        end
        int'(OP_HMIN2): begin
          got = ksc_fp_hmin2(a, b);
          key = row_name("HMIN2", mode_name(rm));
        end
        int'(OP_HMAX2): begin
          got = ksc_fp_hmax2(a, b);
          key = row_name("HMAX2", mode_name(rm));
        end
        int'(OP_F2H2): begin
          got = ksc_fp_f2h2(a, b, rm);
          key = row_name("F2H2", mode_name(rm));
        end
        int'(OP_H2F): begin
          got = ksc_fp_h2f(a, func);
          key = row_name(func[0] ? "H2F.E1" : "H2F.E0", mode_name(rm));
        end
        int'(OP_FDOT2): begin
          got = ksc_fp_fdot2(a, b, c, neg_a, neg_c, rm);
          key = row_name("FDOT2", mode_name(rm));
        end
        int'(OP_IDP4): begin
          got = ksc_int_idp4(a, b, c, func);
          key = row_name($sformatf("IDP4.F%0d", func), "-");
        end
        default: begin
          bad_lines++;
          $error("unknown opcode %02h in vector line: %s", opcode, line);
          continue;
        end
      endcase

      // Compare with the library's result
      total++;
      vectors_by_key[key]++;
      if (got != expect_word) begin
        mismatches++;
        mismatches_by_key[key]++;
        if (mismatches <= MaxReports) begin
          $error("%s neg_a=%0d neg_c=%0d func=%0d a=%08h b=%08h c=%08h: model %08h, reference %08h", key,
                 neg_a, neg_c, func, a, b, c, got, expect_word);
        end
      end
      if (total % ProgressStep == 0)
        $display("FP model check: %0d vectors, %0d mismatches", total, mismatches);
    end
    $fclose(file);

    // Report per operation and mode
    $display("operation mode  vectors mismatches");
    foreach (vectors_by_key[name]) begin
      if (!mismatches_by_key.exists(name)) mismatches_by_key[name] = 0;
      $display("%s %8d %10d", name, vectors_by_key[name], mismatches_by_key[name]);
    end
    $display("FP model check: %0d vectors, %0d mismatches", total, mismatches);

    if (!trailer_seen) $error("the vector file has no trailer, so it may be cut short");
    else if (declared != total + bad_lines)
      $error("the trailer lists %0d vectors, %0d were read", declared, total);
    if (total == 0) $error("no vectors were run");

    if (mismatches == 0 && bad_lines == 0 && trailer_seen && declared == total && total > 0)
      $display("TEST fp_model PASSED");
    else $display("TEST fp_model FAILED");
    $finish;
  end

endmodule
