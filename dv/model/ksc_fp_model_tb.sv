// FP32 model check against SoftFloat vectors

module ksc_fp_model_tb;

  import ksc_isa_pkg::*;
  import ksc_fp_model_pkg::*;

  localparam int MaxReports = 20;
  localparam int ProgressStep = 50000;

  string       vector_path;
  string       line;
  string       key;
  int          file;
  int          fields;
  int unsigned opcode;
  int unsigned func;
  int unsigned rm;
  int unsigned neg_a;
  int unsigned neg_c;
  int unsigned a;
  int unsigned b;
  int unsigned c;
  int unsigned expect_word;
  int unsigned got;
  int unsigned declared;
  int unsigned total;
  int unsigned mismatches;
  int unsigned bad_lines;
  bit          trailer_seen;
  int unsigned vectors_by_key   [string];
  int unsigned mismatches_by_key[string];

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
          $error("%s neg_a=%0d neg_c=%0d func=%0d a=%08h b=%08h c=%08h: model %08h, SoftFloat %08h", key,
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
