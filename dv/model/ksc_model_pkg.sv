// Warp-level reference model

package ksc_model_pkg;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  // FP32 arithmetic, passed on to the testbench's packages
  import ksc_fp_model_pkg::ksc_fp_add;
  import ksc_fp_model_pkg::ksc_fp_mul;
  import ksc_fp_model_pkg::ksc_fp_fma;
  import ksc_fp_model_pkg::ksc_fp_min;
  import ksc_fp_model_pkg::ksc_fp_max;
  import ksc_fp_model_pkg::ksc_fp_cmp;
  import ksc_fp_model_pkg::ksc_fp_f2i;
  import ksc_fp_model_pkg::ksc_fp_i2f;
  import ksc_fp_model_pkg::ksc_fp_hadd2;
  import ksc_fp_model_pkg::ksc_fp_hmul2;
  import ksc_fp_model_pkg::ksc_fp_hfma2;
  import ksc_fp_model_pkg::ksc_fp_hmin2;
  import ksc_fp_model_pkg::ksc_fp_hmax2;
  import ksc_fp_model_pkg::ksc_fp_f2h2;
  import ksc_fp_model_pkg::ksc_fp_h2f;
  import ksc_fp_model_pkg::ksc_fp_fdot2;
  export ksc_fp_model_pkg::*;

  typedef bit [31:0] word_t;
  typedef bit [63:0] inst_word_t;
  typedef bit [WarpSize-1:0] lanes_t;

  // Stack entry kinds
  typedef enum bit {
    ENTRY_RECONV,
    ENTRY_DIVERGE
  } entry_kind_e;

  typedef struct {
    entry_kind_e kind;
    word_t       pc;
    lanes_t      mask;
  } stack_entry_t;

  // One memory word written by a step
  typedef struct {
    bit    shared;
    bit [1:0] part;
    word_t addr;
    word_t data;
  } mem_write_t;

  // Outcome of one instruction
  typedef struct {
    bit [SeqW-1:0] seq;
    word_t         pc;
    inst_word_t    inst;
    trap_cause_e   cause;
    word_t         sig;
    int            lane;
    bit            finished;
    bit            after_trap;
  } step_t;

  // IDP4: c plus four byte products, bytes of a unsigned on func[0], of b on func[1], modulo 2^32
  function automatic word_t ksc_int_idp4(word_t a, word_t b, word_t c, bit [2:0] func);
    word_t sum;
    int    byte_a;
    int    byte_b;
    sum = c;
    for (int i = 0; i < 4; i++) begin
      byte_a = func[0] ? int'(a[8*i+:8]) : int'($signed(a[8*i+:8]));
      byte_b = func[1] ? int'(b[8*i+:8]) : int'($signed(b[8*i+:8]));
      sum += word_t'(byte_a * byte_b);
    end
    return sum;
  endfunction

  function automatic word_t rotl(word_t value, int amount);
    return (value << amount) | (value >> ((32 - amount) % 32));
  endfunction

  function automatic word_t mix32(bit [63:0] key);
    bit [63:0] x = key;
    x = x ^ (x >> 33);
    x = x * 64'hFF51AFD7ED558CCD;
    x = x ^ (x >> 33);
    x = x * 64'hC4CEB9FE1A85EC53;
    x = x ^ (x >> 33);
    return x[31:0];
  endfunction

  // Code image and fetch-error lines
  class ksc_code_image;
    inst_word_t words[word_t];
    bit         bad_lines[word_t];

    function void put(word_t pc, inst_word_t inst);
      words[pc] = inst;
    endfunction

    // Return an illegal word where nothing was placed, so a runaway warp traps
    function inst_word_t get(word_t pc);
      if (words.exists(pc)) return words[pc];
      return '1;
    endfunction

    function bit [127:0] line(word_t addr);
      word_t base = {addr[31:4], 4'h0};
      return {get(base + 8), get(base)};
    endfunction

    function void mark_bad(word_t addr);
      bad_lines[{addr[31:4], 4'h0}] = 1;
    endfunction

    function bit is_bad(word_t addr);
      return bad_lines.exists({addr[31:4], 4'h0});
    endfunction
  endclass

  // Word memory of the global and the four shared spaces
  class ksc_memory;
    word_t    words[bit [33:0]];
    bit       bad_lines[bit [27:0]];
    bit [31:0] seed;

    function new(bit [31:0] seed = 0);
      this.seed = seed;
    endfunction

    function bit [33:0] key(bit shared, bit [1:0] part, word_t addr);
      return {1'b0, shared, shared ? part : 2'b00, addr[31:2]};
    endfunction

    // Give every word a seeded value until it is written
    function word_t initial_value(bit shared, bit [1:0] part, word_t addr);
      return mix32({seed ^ {29'h0, shared, shared ? part : 2'b00}, addr});
    endfunction

    function word_t read(bit shared, bit [1:0] part, word_t addr);
      bit [33:0] k = key(shared, part, addr);
      if (words.exists(k)) return words[k];
      return initial_value(shared, part, addr);
    endfunction

    function word_t read_key(bit [33:0] k);
      return read(k[32], k[31:30], {k[29:0], 2'b00});
    endfunction

    function void write(bit shared, bit [1:0] part, word_t addr, word_t data);
      words[key(shared, part, addr)] = data;
    endfunction

    function bit [27:0] line_key(bit shared, bit [1:0] part, word_t addr);
      return {shared, shared ? part : 2'b00, addr[31:7]};
    endfunction

    function void mark_bad(bit shared, bit [1:0] part, word_t addr);
      bad_lines[line_key(shared, part, addr)] = 1;
    endfunction

    function bit is_bad(bit shared, bit [1:0] part, word_t addr);
      return bad_lines.exists(line_key(shared, part, addr));
    endfunction

    function void copy_from(ksc_memory other);
      words = other.words;
      bad_lines = other.bad_lines;
      seed = other.seed;
    endfunction
  endclass

  // Decoded fields of one instruction
  class ksc_inst;
    inst_word_t  raw;
    opcode_e     opcode;
    bit [5:0]    op_bits;
    bit          guard_en;
    bit          guard_neg;
    bit [1:0]    guard_pred;
    bit [5:0]    rd;
    bit [5:0]    ra;
    bit [5:0]    rb;
    bit [5:0]    rc;
    bit          b_imm;
    bit [2:0]    func;
    bit [2:0]    rm;
    bit          neg_a;
    bit          neg_c;
    word_t       imm;

    function new(inst_word_t raw);
      this.raw = raw;
      op_bits = raw[63:58];
      opcode = opcode_e'(raw[63:58]);
      guard_en = raw[57];
      guard_neg = raw[56];
      guard_pred = raw[55:54];
      rd = raw[53:48];
      ra = raw[47:42];
      rb = raw[41:36];
      b_imm = raw[35];
      func = raw[34:32];
      imm = raw[31:0];
      rc = raw[31:26];
      rm = raw[25:23];
      neg_a = raw[22];
      neg_c = raw[21];
    endfunction

    function bit known_opcode();
      case (op_bits)
        6'h00, 6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07, 6'h08, 6'h09, 6'h0A, 6'h0B,
        6'h0C, 6'h0D, 6'h0E, 6'h0F, 6'h10, 6'h11, 6'h20, 6'h21, 6'h22, 6'h23, 6'h24, 6'h25,
        6'h26, 6'h27, 6'h28, 6'h29, 6'h2A, 6'h2B, 6'h2C, 6'h2D, 6'h2E, 6'h2F, 6'h30, 6'h31,
        6'h32, 6'h33, 6'h34, 6'h38, 6'h39, 6'h3A, 6'h3B:
          return 1;
        default: return 0;
      endcase
    endfunction

    function bit allows_imm();
      return op_bits inside {[6'h01 : 6'h04], [6'h06 : 6'h0E]};
    endfunction

    function bit uses_imm_b();
      return b_imm && allows_imm();
    endfunction

    function bit rounds();
      return op_bits inside {6'h20, 6'h21, 6'h22, 6'h26, 6'h27, 6'h28, 6'h29, 6'h2A, 6'h2D, 6'h2F};
    endfunction

    function bit is_illegal();
      if (!known_opcode()) return 1;
      if (opcode inside {OP_IMAD, OP_IDP4} && b_imm) return 1;
      if (rounds() && rm > 3'd4) return 1;
      case (opcode)
        OP_IMULHI, OP_SHR, OP_IMIN, OP_IMAX, OP_F2I, OP_I2F, OP_H2F: return func > 3'd1;
        OP_LOP, OP_IDP4: return func > 3'd3;
        OP_SHL: return func != 3'd0;
        OP_ISETP, OP_ISETPU, OP_S2R: return func > 3'd5;
        OP_PSETP: return func > 3'd2;
        default: return 0;
      endcase
    endfunction

    // Registers read, as a 64-bit set
    function bit [63:0] reads();
      bit [63:0] set = '0;
      case (opcode)
        OP_IADD, OP_ISUB, OP_IMUL, OP_IMULHI, OP_LOP, OP_SHL, OP_SHR, OP_IMIN, OP_IMAX, OP_SEL,
        OP_ISETP, OP_ISETPU: begin
          set[ra] = 1;
          if (!b_imm) set[rb] = 1;
        end
        OP_FADD, OP_FMUL, OP_FMIN, OP_FMAX, OP_FSETP, OP_STG, OP_STS, OP_HADD2, OP_HMUL2, OP_HMIN2,
        OP_HMAX2, OP_F2H2: begin
          set[ra] = 1;
          set[rb] = 1;
        end
        OP_IMAD, OP_FFMA, OP_IDP4, OP_HFMA2, OP_FDOT2: begin
          set[ra] = 1;
          set[rb] = 1;
          set[rc] = 1;
        end
        OP_MOV: if (!b_imm) set[rb] = 1;
        OP_F2I, OP_I2F, OP_H2F, OP_LDG, OP_LDS: set[ra] = 1;
        default: ;
      endcase
      return set;
    endfunction

    function bit writes_reg();
      return opcode inside {OP_IADD, OP_ISUB, OP_IMUL, OP_IMULHI, OP_IMAD, OP_LOP, OP_SHL, OP_SHR,
                            OP_IMIN, OP_IMAX, OP_SEL, OP_MOV, OP_S2R, OP_FADD, OP_FMUL, OP_FFMA,
                            OP_FMIN, OP_FMAX, OP_F2I, OP_I2F, OP_LDG, OP_LDS, OP_IDP4, OP_HADD2,
                            OP_HMUL2, OP_HFMA2, OP_HMIN2, OP_HMAX2, OP_F2H2, OP_H2F, OP_FDOT2};
    endfunction

    function bit writes_pred();
      return opcode inside {OP_ISETP, OP_ISETPU, OP_FSETP, OP_PSETP};
    endfunction

    // Predicates read besides the guard, as a 4-bit set
    function bit [3:0] reads_preds();
      bit [3:0] set = '0;
      if (opcode == OP_SEL) set[func[1:0]] = 1;
      if (opcode == OP_PSETP) begin
        set[ra[1:0]] = 1;
        set[rb[1:0]] = 1;
      end
      return set;
    endfunction

    function int retire_lane();
      if (op_bits < 6'h20) return RetireInt;
      if (op_bits < 6'h30) return RetireFma;
      if (op_bits < 6'h38) return RetireCtrl;
      return RetireMem;
    endfunction
  endclass

  // Text form of an instruction word
  function automatic string disasm(inst_word_t raw);
    ksc_inst i = new(raw);
    string guard = "";
    string name;
    string text;
    if (i.guard_en) guard = $sformatf("@%sP%0d ", i.guard_neg ? "!" : "", i.guard_pred);
    if (!i.known_opcode()) return $sformatf("%s.word 0x%016h", guard, raw);
    name = i.opcode.name();
    name = name.substr(3, name.len() - 1);
    case (i.opcode)
      OP_NOP, OP_SYNC, OP_BAR, OP_EXIT: text = name;
      OP_BRA, OP_SSY: text = $sformatf("%s 0x%0h", name, i.imm);
      OP_IMAD: text = $sformatf("%s R%0d, R%0d, R%0d, R%0d", name, i.rd, i.ra, i.rb, i.rc);
      OP_IDP4:
        text = $sformatf("%s.f%0d R%0d, R%0d, R%0d, R%0d", name, i.func, i.rd, i.ra, i.rb, i.rc);
      OP_FFMA, OP_HFMA2, OP_FDOT2:
        text = $sformatf("%s.rm%0d R%0d, %sR%0d, R%0d, %sR%0d", name, i.rm, i.rd,
                         i.neg_a ? "-" : "", i.ra, i.rb, i.neg_c ? "-" : "", i.rc);
      OP_FADD, OP_FMUL, OP_HADD2, OP_HMUL2:
        text = $sformatf("%s.rm%0d R%0d, %sR%0d, %sR%0d", name, i.rm, i.rd, i.neg_a ? "-" : "",
                         i.ra, i.neg_c ? "-" : "", i.rb);
      OP_FMIN, OP_FMAX, OP_HMIN2, OP_HMAX2:
        text = $sformatf("%s R%0d, R%0d, R%0d", name, i.rd, i.ra, i.rb);
      OP_F2H2: text = $sformatf("%s.rm%0d R%0d, R%0d, R%0d", name, i.rm, i.rd, i.ra, i.rb);
      OP_H2F: text = $sformatf("%s.e%0d R%0d, R%0d", name, i.func[0], i.rd, i.ra);
      OP_FSETP:
        text = $sformatf("%s.c%0d P%0d, R%0d, R%0d", name, i.func, i.rd[1:0], i.ra, i.rb);
      OP_F2I, OP_I2F:
        text = $sformatf("%s.%s.rm%0d R%0d, R%0d", name, i.func[0] ? "u" : "s", i.rm, i.rd, i.ra);
      OP_S2R: text = $sformatf("%s R%0d, SR%0d", name, i.rd, i.func);
      OP_PSETP:
        text = $sformatf("%s.f%0d P%0d, %sP%0d, %sP%0d", name, i.func, i.rd[1:0],
                         i.neg_a ? "!" : "", i.ra[1:0], i.neg_c ? "!" : "", i.rb[1:0]);
      OP_MOV:
        text = i.b_imm ? $sformatf("%s R%0d, 0x%0h", name, i.rd, i.imm) :
                         $sformatf("%s R%0d, R%0d", name, i.rd, i.rb);
      OP_ISETP, OP_ISETPU:
        text = i.b_imm ? $sformatf("%s.c%0d P%0d, R%0d, 0x%0h", name, i.func, i.rd[1:0], i.ra,
                                   i.imm) :
                         $sformatf("%s.c%0d P%0d, R%0d, R%0d", name, i.func, i.rd[1:0], i.ra,
                                   i.rb);
      OP_LDG, OP_LDS: text = $sformatf("%s R%0d, [R%0d+0x%0h]", name, i.rd, i.ra, i.imm);
      OP_STG, OP_STS: text = $sformatf("%s [R%0d+0x%0h], R%0d", name, i.ra, i.imm, i.rb);
      default:
        text = i.b_imm ? $sformatf("%s.f%0d R%0d, R%0d, 0x%0h", name, i.func, i.rd, i.ra, i.imm) :
                         $sformatf("%s.f%0d R%0d, R%0d, R%0d", name, i.func, i.rd, i.ra, i.rb);
    endcase
    return {guard, text};
  endfunction

  // Architectural state and execution of one warp
  class ksc_warp_model;
    // Launch facts
    bit [1:0]        part;
    bit [4:0]        slot;
    bit [15:0]       launch_id;
    bit [2:0]        cta;
    word_t           arg;
    int              reg_count;
    lanes_t          launch_mask;

    // Architectural state
    word_t           regs[64][WarpSize];
    lanes_t          preds[4];
    word_t           pc;
    lanes_t          active;
    lanes_t          exited;
    stack_entry_t    stack[$];
    bit [SeqW-1:0]   seq;

    // Outcome
    bit              finished;
    bit              trapped;
    trap_cause_e     trap_cause;
    word_t           trap_pc;
    bit [SeqW-1:0]   trap_seq;
    bit              halted;
    bit [63:0]       tainted_regs;
    bit [3:0]        tainted_preds;
    int unsigned     divergent_branches;
    string           errors[$];

    ksc_code_image   code;
    ksc_memory       mem;
    mem_write_t      writes[$];

    function new(ksc_code_image code, ksc_memory mem, bit [1:0] part, bit [4:0] slot,
                 bit [15:0] launch_id, word_t pc, lanes_t mask, int reg_count, bit [2:0] cta,
                 word_t arg);
      this.code = code;
      this.mem = mem;
      this.part = part;
      this.slot = slot;
      this.launch_id = launch_id;
      this.pc = {pc[31:3], 3'b000};
      this.launch_mask = mask;
      this.active = mask;
      this.exited = '0;
      this.reg_count = reg_count;
      this.cta = cta;
      this.arg = arg;
      foreach (regs[r, l]) regs[r][l] = '0;
      foreach (preds[p]) preds[p] = '0;
      seq = '0;
    endfunction

    function word_t sreg(bit [2:0] index, int lane);
      case (index)
        3'd0: return word_t'(lane);
        3'd1: return word_t'(slot);
        3'd2: return word_t'(cta);
        3'd3: return arg;
        3'd4: return word_t'(part);
        default: return word_t'(launch_id);
      endcase
    endfunction

    function bit int_compare(word_t a, word_t b, bit [2:0] cond, bit is_signed);
      bit lt = is_signed ? ($signed(a) < $signed(b)) : (a < b);
      case (cond)
        3'd0: return a == b;
        3'd1: return a != b;
        3'd2: return lt;
        3'd3: return lt || a == b;
        3'd4: return !lt && a != b;
        default: return !lt;
      endcase
    endfunction

    function word_t int_result(ksc_inst i, word_t a, word_t b, word_t c, int lane);
      bit signed [63:0] product_s;
      bit [63:0] product_u;
      case (i.opcode)
        OP_IADD: return a + b;
        OP_ISUB: return a - b;
        OP_IMUL: return a * b;
        OP_IMULHI: begin
          if (i.func[0]) begin
            product_u = {32'h0, a} * {32'h0, b};
            return product_u[63:32];
          end
          product_s = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
          return product_s[63:32];
        end
        OP_IMAD: return a * b + c;
        OP_LOP:
          case (i.func[1:0])
            2'd0: return a & b;
            2'd1: return a | b;
            2'd2: return a ^ b;
            default: return a & ~b;
          endcase
        OP_SHL: return a << b[4:0];
        OP_SHR: return i.func[0] ? word_t'($signed(a) >>> b[4:0]) : a >> b[4:0];
        OP_IMIN:
          if (i.func[0]) return a < b ? a : b;
          else return $signed(a) < $signed(b) ? a : b;
        OP_IMAX:
          if (i.func[0]) return a > b ? a : b;
          else return $signed(a) > $signed(b) ? a : b;
        OP_SEL: return (preds[i.func[1:0]][lane] ^ i.func[2]) ? a : b;
        OP_MOV: return b;
        OP_S2R: return sreg(i.func, lane);
        OP_FADD: return ksc_fp_add(a, b, i.neg_a, i.neg_c, i.rm);
        OP_FMUL: return ksc_fp_mul(a, b, i.neg_a, i.rm);
        OP_FFMA: return ksc_fp_fma(a, b, c, i.neg_a, i.neg_c, i.rm);
        OP_FMIN: return ksc_fp_min(a, b);
        OP_FMAX: return ksc_fp_max(a, b);
        OP_F2I: return ksc_fp_f2i(a, i.func[0], i.rm);
        OP_I2F: return ksc_fp_i2f(a, i.func[0], i.rm);
        OP_IDP4: return ksc_int_idp4(a, b, c, i.func);
        OP_HADD2: return ksc_fp_hadd2(a, b, i.neg_a, i.neg_c, i.rm);
        OP_HMUL2: return ksc_fp_hmul2(a, b, i.neg_a, i.rm);
        OP_HFMA2: return ksc_fp_hfma2(a, b, c, i.neg_a, i.neg_c, i.rm);
        OP_HMIN2: return ksc_fp_hmin2(a, b);
        OP_HMAX2: return ksc_fp_hmax2(a, b);
        OP_F2H2: return ksc_fp_f2h2(a, b, i.rm);
        OP_H2F: return ksc_fp_h2f(a, i.func);
        OP_FDOT2: return ksc_fp_fdot2(a, b, c, i.neg_a, i.neg_c, i.rm);
        default: return '0;
      endcase
    endfunction

    function bit pred_result(ksc_inst i, word_t a, word_t b, int lane);
      bit pa;
      bit pb;
      case (i.opcode)
        OP_ISETP: return int_compare(a, b, i.func, 1);
        OP_ISETPU: return int_compare(a, b, i.func, 0);
        OP_FSETP: return ksc_fp_cmp(a, b, i.func) != 0;
        default: begin
          pa = preds[i.ra[1:0]][lane] ^ i.neg_a;
          pb = preds[i.rb[1:0]][lane] ^ i.neg_c;
          case (i.func[1:0])
            2'd0: return pa & pb;
            2'd1: return pa | pb;
            default: return pa ^ pb;
          endcase
        end
      endcase
    endfunction

    // Pop entries until one leaves live threads
    function trap_cause_e pop_stack();
      stack_entry_t entry;
      forever begin
        if (stack.size() == 0) begin
          if (exited == launch_mask) begin
            finished = 1;
            return TRAP_NONE;
          end
          return TRAP_STACK_UNF;
        end
        entry = stack.pop_back();
        active = entry.mask & ~exited;
        pc = entry.pc;
        if (active != '0) return TRAP_NONE;
      end
    endfunction

    function void note_trap(trap_cause_e cause, word_t at_pc);
      if (!trapped) begin
        trapped = 1;
        trap_cause = cause;
        trap_pc = at_pc;
        trap_seq = seq;
      end
    endfunction

    // Execute the next instruction and describe its retirement
    function step_t step();
      step_t       result;
      ksc_inst     i;
      lanes_t      exec;
      lanes_t      guard;
      word_t       values[WarpSize];
      bit          pbits[WarpSize];
      word_t       addr;
      word_t       a;
      word_t       b;
      word_t       c;
      lanes_t      bad_lanes;
      bit          is_shared;
      bit          is_load;
      bit          is_control;
      bit [63:0]   read_set;
      bit [63:0]   write_set;
      int          max_reg;
      trap_cause_e cause;

      result.seq = seq;
      result.pc = pc;
      result.sig = '0;
      result.cause = TRAP_NONE;
      result.finished = 0;
      result.after_trap = trapped;
      result.inst = code.get(pc);
      i = new(result.inst);
      result.lane = i.known_opcode() ? i.retire_lane() : RetireCtrl;

      if (finished || halted) begin
        errors.push_back($sformatf("instruction retired after the warp %s (seq %0d)",
                                   finished ? "finished" : "stopped", seq));
        seq++;
        return result;
      end

      // Check that younger work after a trap does not use its result
      if (trapped && ((i.reads() & tainted_regs) != '0 ||
                      (i.reads_preds() & tainted_preds) != '0 ||
                      (i.guard_en && tainted_preds[i.guard_pred])))
        errors.push_back($sformatf("seq %0d retired after the trap of seq %0d but reads its result",
                                   seq, trap_seq));

      // Find decode-time traps
      cause = TRAP_NONE;
      if (code.is_bad(pc)) cause = TRAP_FETCH_ERR;
      else if (i.is_illegal()) cause = TRAP_ILLEGAL;
      else begin
        read_set = i.reads();
        write_set = '0;
        if (i.writes_reg()) write_set[i.rd] = 1;
        for (int r = reg_count; r < 64; r++)
          if (read_set[r] || write_set[r]) cause = TRAP_REG_RANGE;
      end

      // Form the execution mask
      guard = i.guard_en ? (preds[i.guard_pred] ^ {WarpSize{i.guard_neg}}) : '1;
      is_control = i.opcode inside {OP_BRA, OP_SSY, OP_SYNC, OP_BAR, OP_EXIT};
      if (i.opcode inside {OP_SSY, OP_SYNC, OP_BAR}) guard = '1;
      exec = active & guard;

      // Check memory addresses
      bad_lanes = '0;
      if (cause == TRAP_NONE && i.opcode inside {OP_LDG, OP_STG, OP_LDS, OP_STS}) begin
        is_shared = i.opcode inside {OP_LDS, OP_STS};
        for (int l = 0; l < WarpSize; l++)
          if (exec[l] && (regs[i.ra][l] + i.imm) % 4 != 0) cause = TRAP_MISALIGNED;
        if (cause == TRAP_NONE)
          for (int l = 0; l < WarpSize; l++)
            if (exec[l] && mem.is_bad(is_shared, part, regs[i.ra][l] + i.imm)) begin
              bad_lanes[l] = 1;
              cause = TRAP_MEM_ERR;
            end
      end

      // Lanes whose line answered with an error take no part in the access
      exec &= ~bad_lanes;

      // Execute control flow
      if (cause == TRAP_NONE && is_control) begin
        case (i.opcode)
          OP_SSY: begin
            if (stack.size() >= StackDepth) cause = TRAP_STACK_OVF;
            else begin
              stack.push_back('{ENTRY_RECONV, {i.imm[31:3], 3'b000}, active});
              pc += 8;
            end
          end
          OP_BRA: begin
            if (exec == active) pc = {i.imm[31:3], 3'b000};
            else if (exec == '0) pc += 8;
            else if (stack.size() >= StackDepth) cause = TRAP_STACK_OVF;
            else begin
              stack.push_back('{ENTRY_DIVERGE, pc + 8, active & ~exec});
              divergent_branches++;
              active = exec;
              pc = {i.imm[31:3], 3'b000};
            end
          end
          OP_SYNC: begin
            if (stack.size() == 0) cause = TRAP_STACK_UNF;
            else cause = pop_stack();
          end
          OP_BAR: pc += 8;
          default: begin
            if (exec == '0) pc += 8;
            else begin
              exited |= exec;
              active &= ~exec;
              if (exited == launch_mask) finished = 1;
              else if (active == '0) cause = pop_stack();
              else pc += 8;
            end
          end
        endcase
        if (cause != TRAP_NONE) halted = 1;
      end

      // Execute data instructions, and the lines of a memory access that answered without error
      if ((cause == TRAP_NONE || cause == TRAP_MEM_ERR) && !is_control) begin
        for (int l = 0; l < WarpSize; l++) begin
          values[l] = '0;
          pbits[l] = 0;
          if (!exec[l]) continue;
          a = regs[i.ra][l];
          b = i.uses_imm_b() ? i.imm : regs[i.rb][l];
          c = regs[i.rc][l];
          if (i.opcode inside {OP_LDG, OP_LDS}) values[l] = mem.read(i.opcode == OP_LDS, part, a + i.imm);
          else if (i.writes_pred()) pbits[l] = pred_result(i, a, b, l);
          else values[l] = int_result(i, a, b, c, l);
        end

        // Store in lane order so the highest lane wins
        if (i.opcode inside {OP_STG, OP_STS}) begin
          for (int l = 0; l < WarpSize; l++)
            if (exec[l]) begin
              addr = regs[i.ra][l] + i.imm;
              mem.write(i.opcode == OP_STS, part, addr, regs[i.rb][l]);
              writes.push_back('{i.opcode == OP_STS, part, addr, regs[i.rb][l]});
            end
        end

        // Write results and form the signature
        for (int l = 0; l < WarpSize; l++) begin
          if (!exec[l]) continue;
          if (i.writes_reg()) begin
            regs[i.rd][l] = values[l];
            result.sig ^= rotl(values[l], l);
          end else if (i.writes_pred()) begin
            preds[i.rd[1:0]][l] = pbits[l];
            result.sig ^= rotl(word_t'(pbits[l]), l);
          end
        end
        pc += 8;
      end

      // Record a trap
      if (cause != TRAP_NONE) begin
        note_trap(cause, result.pc);
        if (i.writes_reg()) tainted_regs[i.rd] = 1;
        if (i.writes_pred()) tainted_preds[i.rd[1:0]] = 1;
        if (cause inside {TRAP_FETCH_ERR, TRAP_ILLEGAL, TRAP_REG_RANGE}) halted = 1;
        if (!halted) pc = result.pc + 8;
        result.sig = '0;
      end
      result.cause = cause;
      result.finished = finished;
      seq++;
      return result;
    endfunction
  endclass

endpackage
