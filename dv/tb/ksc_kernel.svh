// Kernels, launches and the random kernel generator

class ksc_kernel;
  string      name;
  word_t      base;
  inst_word_t words[$];
  int         labels[string];

  function new(string name, word_t base);
    this.name = name;
    this.base = base;
  endfunction

  function word_t here();
    return base + 8 * words.size();
  endfunction

  function int add(inst_word_t word);
    words.push_back(word);
    return words.size() - 1;
  endfunction

  // Point the immediate of an earlier branch at the current position
  function void patch(int index, word_t target);
    words[index][31:0] = target;
  endfunction

  // Insert a word and move every branch target behind it
  function void insert(int index, inst_word_t word);
    word_t at = base + 8 * index;
    foreach (words[i])
      if (words[i][63:58] inside {OP_BRA, OP_SSY} && words[i][31:0] >= at &&
          words[i][31:0] < here())
        words[i][31:0] += 8;
    words.insert(index, word);
  endfunction

  function void place(ksc_code_image code);
    foreach (words[i]) code.put(base + 8 * i, words[i]);
  endfunction

  function string listing();
    string text = "";
    foreach (words[i])
      text = {text, $sformatf("    %08h: %016h  %s\n", base + 8 * i, words[i], disasm(words[i]))};
    return text;
  endfunction
endclass

// One warp launch and what the test expects of it
class ksc_launch_item;
  launch_t    launch;
  ksc_kernel  kernel;
  bit         expect_reject;
  bit         expect_dist_reject;
  int         cta_group = -1;
  bit         accepted;
  longint     accept_cycle;
  int         group = -1;

  function string describe();
    return $sformatf("launch %0d part %0d pc %08h mask %08h regs %0d cta %0d/%0d arg %08h",
                     launch.launch_id, launch.part, launch.pc, launch.mask, launch.reg_count,
                     launch.cta, launch.cta_warps, launch.arg);
  endfunction
endclass

// Random kernel generator
class ksc_kernel_gen;
  // Mix and shape knobs
  int unsigned body_length = 40;
  int unsigned weight_int = 40;
  int unsigned weight_fp = 30;
  int unsigned weight_mem = 20;
  int unsigned weight_const = 10;
  int unsigned guard_percent = 15;
  int unsigned divergence_depth = 0;
  int unsigned branch_percent = 10;
  bit          use_shared = 1;
  bit          dump_registers = 1;

  // Share of INT-pipe picks that are IDP4 and of FMA-pipe picks that are packed FP16 or FDOT2, in
  // percent, or exactly every second pick of each when packed_alternate is set
  int unsigned packed_percent = 20;
  bit          packed_alternate;
  bit          int_turn;
  bit          fp_turn;

  // Registers the prologue sets up and the body never overwrites
  localparam int RegLaunch = 1;
  localparam int RegLane = 2;
  localparam int RegLinear = 3;
  localparam int RegArg = 4;
  localparam int RegStrided = 5;
  localparam int FirstFree = 6;

  // Warp memory layout, relative to arg + launch ID * 64 KB
  localparam int RegionShift = 16;
  localparam word_t LinearSpan = 32'h3F00;
  localparam word_t StridedBase = 32'h4000;
  localparam word_t StridedStep = 32'h104;
  localparam word_t DumpBase = 32'hC000;

  int         reg_count;
  int         first_free = FirstFree;
  int         last_written[$];
  bit         pred_reserved;

  // Pick FP values that reach the corners
  function word_t fp_constant();
    word_t specials[$] = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000,
                           32'h7FC0_0000, 32'h7F80_0001, 32'hFFC1_2345, 32'h0000_0001,
                           32'h807F_FFFF, 32'h0080_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF,
                           32'h3F80_0000, 32'hBF80_0000, 32'h3F00_0000, 32'h4F00_0000,
                           32'hCF00_0000, 32'h4F80_0000, 32'h3FC0_0000, 32'h4B00_0001,
                           32'h3380_0000, 32'h4B80_0001, 32'h4020_0000, 32'hC060_0000};
    int pick = $urandom_range(0, 13);
    word_t value;
    if (pick < 3) return specials[$urandom_range(0, specials.size() - 1)];
    if (pick >= 12) return half_pair();

    // Give halves and short mantissas, which round on exact ties
    if (pick >= 10) begin
      value = ksc_fp_i2f($urandom_range(0, 64) - 32, 0, 0);
      return ksc_fp_mul(value, pick == 10 ? 32'h3F00_0000 : 32'h3380_0000, 0, 0);
    end
    value = $urandom();
    if (pick < 6) value[30:23] = 8'd120 + 8'($urandom_range(0, 16));
    else if (pick < 7) value[30:23] = 8'($urandom_range(0, 2));
    return value;
  endfunction

  // Give two binary16 elements that reach the corners, or values near one
  function word_t half_pair();
    bit [15:0] specials[$] = '{16'h0000, 16'h8000, 16'h7C00, 16'hFC00, 16'h7E00, 16'h7C01,
                               16'h0001, 16'h83FF, 16'h0400, 16'h7BFF, 16'hFBFF, 16'h3C00,
                               16'hBC00, 16'h3800, 16'h1000, 16'h3C01};
    word_t value = $urandom();
    for (int e = 0; e < 2; e++) begin
      if ($urandom_range(0, 2) == 0)
        value[16*e+:16] = specials[$urandom_range(0, specials.size() - 1)];
      else value[16*e+10+:5] = 5'($urandom_range(10, 20));
    end
    return value;
  endfunction

  function int pick_dest();
    int r;
    if (reg_count <= first_free || $urandom_range(0, 15) == 0) r = 0;
    else r = $urandom_range(first_free, reg_count - 1);
    last_written.push_back(r);
    if (last_written.size() > 6) void'(last_written.pop_front());
    return r;
  endfunction

  // Prefer recent results so dependent chains occur
  function int pick_source();
    if (last_written.size() > 0 && $urandom_range(0, 2) == 0)
      return last_written[$urandom_range(0, last_written.size() - 1)];
    return $urandom_range(0, reg_count - 1);
  endfunction

  function int pick_pred_dest();
    return pred_reserved ? $urandom_range(0, 2) : $urandom_range(0, 3);
  endfunction

  function rm_e pick_rm();
    return rm_e'($urandom_range(0, 4));
  endfunction

  // Decide whether the next pick of a pipe is IDP4, or packed FP16 or FDOT2
  function bit packed_turn(bit is_fp);
    if (!packed_alternate) return $urandom_range(0, 99) < packed_percent;
    if (is_fp) begin
      fp_turn = !fp_turn;
      return fp_turn;
    end
    int_turn = !int_turn;
    return int_turn;
  endfunction

  function inst_word_t idp4_op();
    int rd = pick_dest();
    return ksc_asm::idp4(rd, pick_source(), pick_source(), pick_source(), $urandom_range(0, 1),
                         $urandom_range(0, 1));
  endfunction

  function inst_word_t packed_op();
    int kind = $urandom_range(0, 7);
    int rd = pick_dest();
    int ra = pick_source();
    int rb = pick_source();
    case (kind)
      0: return ksc_asm::hadd2(rd, ra, rb, pick_rm(), $urandom_range(0, 1), $urandom_range(0, 1));
      1: return ksc_asm::hmul2(rd, ra, rb, pick_rm(), $urandom_range(0, 1));
      2: return ksc_asm::hfma2(rd, ra, rb, pick_source(), pick_rm(), $urandom_range(0, 1),
                               $urandom_range(0, 1));
      3: return ksc_asm::hminmax2($urandom_range(0, 1), rd, ra, rb);
      4: return ksc_asm::f2h2(rd, ra, rb, pick_rm());
      5: return ksc_asm::h2f(rd, ra, $urandom_range(0, 1));
      default:
        return ksc_asm::fdot2(rd, ra, rb, pick_source(), pick_rm(), $urandom_range(0, 1),
                              $urandom_range(0, 1));
    endcase
  endfunction

  function inst_word_t int_op();
    int kind;
    int rd;
    int ra;
    int rb;
    bit use_imm;
    word_t imm;
    opcode_e op;
    int func = 0;
    if (packed_turn(0)) return idp4_op();
    kind = $urandom_range(0, 16);
    rd = pick_dest();
    ra = pick_source();
    rb = pick_source();
    use_imm = $urandom_range(0, 2) == 0;
    imm = $urandom_range(0, 3) == 0 ? $urandom() : $urandom_range(0, 40);
    case (kind)
      0: op = OP_IADD;
      1: op = OP_ISUB;
      2: op = OP_IMUL;
      3: begin
        op = OP_IMULHI;
        func = $urandom_range(0, 1);
      end
      4: return ksc_asm::imad(rd, ra, rb, pick_source());
      5: begin
        op = OP_LOP;
        func = $urandom_range(0, 3);
      end
      6: op = OP_SHL;
      7: begin
        op = OP_SHR;
        func = $urandom_range(0, 1);
      end
      8: begin
        op = OP_IMIN;
        func = $urandom_range(0, 1);
      end
      9: begin
        op = OP_IMAX;
        func = $urandom_range(0, 1);
      end
      10: begin
        op = OP_SEL;
        func = $urandom_range(0, 7);
      end
      11: return use_imm ? ksc_asm::mov(rd, imm) : ksc_asm::movr(rd, rb);
      12: begin
        op = $urandom_range(0, 1) ? OP_ISETP : OP_ISETPU;
        func = $urandom_range(0, 5);
        void'(last_written.pop_back());
        rd = pick_pred_dest();
      end
      13: return ksc_asm::s2r(rd, sreg_e'($urandom_range(0, 5)));
      14: begin
        void'(last_written.pop_back());
        return ksc_asm::psetp(pick_pred_dest(), $urandom_range(0, 3), $urandom_range(0, 3),
                              plop_e'($urandom_range(0, 2)), $urandom_range(0, 1),
                              $urandom_range(0, 1));
      end
      15: begin
        void'(last_written.pop_back());
        return ksc_asm::nop();
      end
      default: op = OP_IADD;
    endcase
    return use_imm ? ksc_asm::ri(op, rd, ra, imm, func) : ksc_asm::rr(op, rd, ra, rb, func);
  endfunction

  function inst_word_t fp_op();
    int kind;
    int rd;
    int ra;
    int rb;
    if (packed_turn(1)) return packed_op();
    kind = $urandom_range(0, 8);
    rd = pick_dest();
    ra = pick_source();
    rb = pick_source();
    case (kind)
      0, 1: return ksc_asm::fadd(rd, ra, rb, pick_rm(), $urandom_range(0, 1), $urandom_range(0, 1));
      2: return ksc_asm::fmul(rd, ra, rb, pick_rm(), $urandom_range(0, 1));
      3, 4:
        return ksc_asm::ffma(rd, ra, rb, pick_source(), pick_rm(), $urandom_range(0, 1),
                             $urandom_range(0, 1));
      5: return ksc_asm::fminmax($urandom_range(0, 1), rd, ra, rb);
      6: begin
        void'(last_written.pop_back());
        return ksc_asm::fsetp(pick_pred_dest(), ra, rb, cmp_e'($urandom_range(0, 7)));
      end
      7: return ksc_asm::f2i(rd, ra, $urandom_range(0, 1), pick_rm());
      default: return ksc_asm::i2f(rd, ra, $urandom_range(0, 1), pick_rm());
    endcase
  endfunction

  function inst_word_t mem_op();
    bit shared = use_shared && $urandom_range(0, 3) == 0;
    bit strided = $urandom_range(0, 2) == 0;
    int base_reg = strided ? RegStrided : RegLinear;
    word_t offset = strided ? 4 * $urandom_range(0, 63) :
                              4 * $urandom_range(0, LinearSpan / 4 - 1);
    if ($urandom_range(0, 1)) begin
      int rd = pick_dest();
      return shared ? ksc_asm::lds(rd, base_reg, offset) : ksc_asm::ldg(rd, base_reg, offset);
    end
    return shared ? ksc_asm::sts(base_reg, offset, pick_source()) :
                    ksc_asm::stg(base_reg, offset, pick_source());
  endfunction

  function inst_word_t body_op();
    int total = weight_int + weight_fp + weight_mem + weight_const;
    int roll = $urandom_range(0, total - 1);
    inst_word_t word;
    if (roll < weight_int) word = int_op();
    else if (roll < weight_int + weight_fp) word = fp_op();
    else if (roll < weight_int + weight_fp + weight_mem) word = mem_op();
    else word = ksc_asm::mov(pick_dest(), fp_constant());
    if ($urandom_range(0, 99) < guard_percent)
      word = ksc_asm::guard(word, $urandom_range(0, 3), $urandom_range(0, 1));
    return word;
  endfunction

  // Emit a straight run, or an if/else nest while depth remains
  function void emit_block(ksc_kernel kernel, int length, int depth);
    int split;
    int branch;
    int join_ssy;
    for (int n = 0; n < length; n++) begin
      if (depth > 0 && $urandom_range(0, 99) < branch_percent && length - n > 4) begin
        split = $urandom_range(1, 31);
        join_ssy = kernel.add(ksc_asm::ssy(0));
        void'(kernel.add(ksc_asm::isetpi(3, RegLane, 4 * split, CMP_LT, 1)));
        branch = kernel.add(ksc_asm::guard(ksc_asm::bra(0), 3, 1));
        emit_block(kernel, $urandom_range(1, 8), depth - 1);
        void'(kernel.add(ksc_asm::sync()));
        kernel.patch(branch, kernel.here());
        emit_block(kernel, $urandom_range(1, 8), depth - 1);
        void'(kernel.add(ksc_asm::sync()));
        kernel.patch(join_ssy, kernel.here());
        n += 6;
      end else begin
        void'(kernel.add(body_op()));
      end
    end
  endfunction

  // Build a kernel that works only in its own slice of memory
  function ksc_kernel generate_kernel(string name, word_t base, int regs);
    ksc_kernel kernel = new(name, base);
    reg_count = regs;
    last_written.delete();
    pred_reserved = divergence_depth > 0;

    // Set up per-thread pointers
    void'(kernel.add(ksc_asm::s2r(RegLaunch, SR_LAUNCH_ID)));
    void'(kernel.add(ksc_asm::s2r(RegLane, SR_LANE)));
    void'(kernel.add(ksc_asm::shli(RegLane, RegLane, 2)));
    void'(kernel.add(ksc_asm::shli(RegLinear, RegLaunch, RegionShift)));
    void'(kernel.add(ksc_asm::s2r(RegArg, SR_ARG)));
    void'(kernel.add(ksc_asm::iadd(RegLinear, RegLinear, RegArg)));
    void'(kernel.add(ksc_asm::ri(OP_IMUL, RegStrided, RegLane, StridedStep / 4)));
    void'(kernel.add(ksc_asm::iadd(RegStrided, RegStrided, RegLinear)));
    void'(kernel.add(ksc_asm::iaddi(RegStrided, RegStrided, StridedBase)));
    void'(kernel.add(ksc_asm::iadd(RegLinear, RegLinear, RegLane)));

    emit_block(kernel, body_length, divergence_depth);

    // Store every register so the final state is checked in memory
    if (dump_registers)
      for (int r = 0; r < reg_count; r++)
        void'(kernel.add(ksc_asm::stg(RegLinear, DumpBase + 128 * r, r)));
    void'(kernel.add(ksc_asm::exit_warp()));
    return kernel;
  endfunction
endclass

// Random kernels with data-dependent divergence, per-thread loops, exits, barriers and wide accesses
class ksc_deep_kernel_gen extends ksc_kernel_gen;
  // Construct weights, in percent of body positions
  int unsigned if_percent = 6;
  int unsigned loop_percent = 3;
  int unsigned exit_percent = 2;
  int unsigned bar_percent = 2;
  int unsigned nest_percent = 50;
  int unsigned uniform_percent = 15;
  int unsigned spread_step = 1;
  int unsigned wide_percent = 20;
  bit          barriers = 1;

  // Pointers and loop counters beside the base prologue
  localparam int RegSpread = 6;
  localparam int RegCounter = 7;
  localparam int Counters = 3;
  localparam int DeepFirstFree = RegCounter + Counters;
  localparam word_t SpreadBase = 32'h7000;

  // Counted while emitting, so a kernel can be checked for what it holds
  int unsigned ifs;
  int unsigned loops;
  int unsigned exits;
  int unsigned bars;
  int unsigned nests;
  int          nest_at;

  function new();
    first_free = DeepFirstFree;
    pred_reserved = 1;
  endfunction

  // Put a data-dependent or lane-hash condition in P3, true for about `share` eighths of the threads
  function void emit_condition(ksc_kernel kernel, int share, bit hash_only = 0);
    int roll = hash_only ? 30 : $urandom_range(0, 99);
    int shift = $urandom_range(0, 28);
    if (roll < uniform_percent) begin
      void'(kernel.add(ksc_asm::isetpi(3, RegLaunch, $urandom_range(0, 1) ? 32'h0 : 32'hFFFF_FFFF,
                                       $urandom_range(0, 1) ? CMP_NE : CMP_EQ, 1)));
      return;
    end
    if (roll < 55) begin
      // Hash the lane with an odd constant, so the mask is not a contiguous range
      void'(kernel.add(ksc_asm::ri(OP_IMUL, 0, RegLane, $urandom() | 32'h1)));
      shift = $urandom_range(8, 28);
    end else begin
      void'(kernel.add(ksc_asm::movr(0, $urandom_range(0, reg_count - 1))));
    end
    void'(kernel.add(ksc_asm::ri(OP_SHR, 0, 0, shift)));
    void'(kernel.add(ksc_asm::ri(OP_LOP, 0, 0, 7, LOP_AND)));
    void'(kernel.add(ksc_asm::isetpi(3, 0, 8 - share, CMP_GE, 1)));
  endfunction

  function inst_word_t deep_mem_op();
    bit shared = use_shared && $urandom_range(0, 3) == 0;
    int kind = $urandom_range(0, 99);
    int base_reg;
    word_t offset;
    if (kind >= wide_percent) begin
      base_reg = RegLinear;
      offset = 4 * $urandom_range(0, LinearSpan / 4 - 1);
    end else if (kind < wide_percent / 2) begin
      base_reg = RegStrided;
      offset = 4 * $urandom_range(0, 63);
    end else begin
      base_reg = RegSpread;
      offset = 4 * $urandom_range(0, 63);
    end
    if ($urandom_range(0, 1)) begin
      int rd = pick_dest();
      return shared ? ksc_asm::lds(rd, base_reg, offset) : ksc_asm::ldg(rd, base_reg, offset);
    end
    return shared ? ksc_asm::sts(base_reg, offset, pick_source()) :
                    ksc_asm::stg(base_reg, offset, pick_source());
  endfunction

  function inst_word_t deep_op();
    int total = weight_int + weight_fp + weight_mem + weight_const;
    int roll = $urandom_range(0, total - 1);
    inst_word_t word;
    if (roll < weight_int) word = int_op();
    else if (roll < weight_int + weight_fp) word = fp_op();
    else if (roll < weight_int + weight_fp + weight_mem) word = deep_mem_op();
    else word = ksc_asm::mov(pick_dest(), fp_constant());
    if ($urandom_range(0, 99) < guard_percent)
      word = ksc_asm::guard(word, $urandom_range(0, 3), $urandom_range(0, 1));
    return word;
  endfunction

  // Set a guard on SSY, SYNC or BAR now and then, which the core must ignore
  function inst_word_t maybe_guard(inst_word_t word);
    if ($urandom_range(0, 3) == 0) return ksc_asm::guard(word, $urandom_range(0, 3), $urandom_range(0, 1));
    return word;
  endfunction

  // If/else: SSY join, @P3 BRA else, then-block, SYNC, else-block, SYNC
  function void emit_if(ksc_kernel kernel, int budget, int loop_level, int share, bit deep_else);
    int join_ssy = kernel.add(maybe_guard(ksc_asm::ssy(0)));
    int branch;
    ifs++;
    emit_condition(kernel, share, deep_else);
    branch = kernel.add(ksc_asm::guard(ksc_asm::bra(0), 3, 0));
    emit_deep(kernel, $urandom_range(1, 6), deep_else ? 0 : budget - 2, loop_level, 0);
    void'(kernel.add(maybe_guard(ksc_asm::sync())));
    kernel.patch(branch, kernel.here());
    if (deep_else) emit_nest(kernel, budget - 2, loop_level);
    else emit_deep(kernel, $urandom_range(1, 6), budget - 2, loop_level, 0);
    void'(kernel.add(maybe_guard(ksc_asm::sync())));
    kernel.patch(join_ssy, kernel.here());
  endfunction

  // Nest if/else down to the last stack entry, with most threads going deeper at each level
  function void emit_nest(ksc_kernel kernel, int budget, int loop_level);
    if (budget < 2) begin
      emit_deep(kernel, $urandom_range(2, 6), 0, loop_level, 0);
      return;
    end
    emit_if(kernel, budget, loop_level, 7, 1);
  endfunction

  // Loop whose trip count of 1 to `trips` differs per thread; each divergent turn pushes one entry
  function void emit_loop(ksc_kernel kernel, int budget, int loop_level);
    int trips = budget >= 9 ? 8 : budget >= 5 ? 4 : 2;
    int counter = RegCounter + loop_level;
    int exit_ssy;
    word_t top;
    loops++;
    if ($urandom_range(0, 1)) begin
      void'(kernel.add(ksc_asm::ri(OP_IMUL, counter, RegLane, $urandom() | 32'h1)));
      void'(kernel.add(ksc_asm::ri(OP_SHR, counter, counter, $urandom_range(10, 28))));
    end else begin
      void'(kernel.add(ksc_asm::movr(counter, $urandom_range(0, reg_count - 1))));
    end
    void'(kernel.add(ksc_asm::ri(OP_LOP, counter, counter, trips - 1, LOP_AND)));
    void'(kernel.add(ksc_asm::iaddi(counter, counter, 1)));
    exit_ssy = kernel.add(maybe_guard(ksc_asm::ssy(0)));
    top = kernel.here();
    emit_deep(kernel, $urandom_range(2, 8), budget - trips, loop_level + 1, 0);
    void'(kernel.add(ksc_asm::iaddi(counter, counter, 32'hFFFF_FFFF)));
    void'(kernel.add(ksc_asm::isetpi(3, counter, 0, CMP_GT)));
    void'(kernel.add(ksc_asm::guard(ksc_asm::bra(top), 3, 0)));
    void'(kernel.add(maybe_guard(ksc_asm::sync())));
    kernel.patch(exit_ssy, kernel.here());
  endfunction

  // Exit some threads, by a data guard or all of one divergent path
  function void emit_exit(ksc_kernel kernel);
    exits++;
    if ($urandom_range(0, 5) == 0) begin
      void'(kernel.add(ksc_asm::exit_warp()));
      return;
    end
    void'(kernel.add(ksc_asm::ri(OP_IMUL, 0, RegLane, $urandom() | 32'h1)));
    void'(kernel.add(ksc_asm::ri(OP_SHR, 0, 0, $urandom_range(10, 28))));
    void'(kernel.add(ksc_asm::ri(OP_LOP, 0, 0, 3, LOP_AND)));
    void'(kernel.add(ksc_asm::isetpi(2, 0, 0, CMP_EQ)));
    void'(kernel.add(ksc_asm::guard(ksc_asm::exit_warp(), 2, 0)));
  endfunction

  // Emit about `length` instructions with at most `budget` stack entries below them
  function void emit_deep(ksc_kernel kernel, int length, int budget, int loop_level, bit top);
    int start = kernel.words.size();
    while (kernel.words.size() - start < length) begin
      int roll = $urandom_range(0, 99);
      if (top && nest_at >= 0 && kernel.words.size() - start >= nest_at) begin
        nest_at = -1;
        nests++;
        emit_nest(kernel, budget, loop_level);
      end else if (budget >= 2 && roll < if_percent) begin
        emit_if(kernel, budget, loop_level, $urandom_range(1, 7), 0);
      end else if (budget >= 3 && loop_level < Counters && roll < if_percent + loop_percent) begin
        emit_loop(kernel, budget, loop_level);
      end else if (!top && roll < if_percent + loop_percent + exit_percent) begin
        emit_exit(kernel);
      end else if (top && barriers && loop_level == 0 &&
                   roll < if_percent + loop_percent + exit_percent + bar_percent) begin
        bars++;
        void'(kernel.add(maybe_guard(ksc_asm::bar())));
      end else begin
        void'(kernel.add(deep_op()));
      end
    end
  endfunction

  // Build a kernel of the deep shape in the warp's own slice of memory
  function ksc_kernel generate_deep(string name, word_t base, int regs);
    ksc_kernel kernel;
    int saved_length = body_length;
    bit saved_dump = dump_registers;
    ifs = 0;
    loops = 0;
    exits = 0;
    bars = 0;
    nests = 0;
    nest_at = $urandom_range(0, 99) < nest_percent ? $urandom_range(0, body_length / 2) : -1;

    // Take the base prologue alone
    body_length = 0;
    dump_registers = 0;
    divergence_depth = 0;
    kernel = generate_kernel(name, base, regs);
    void'(kernel.words.pop_back());
    body_length = saved_length;
    dump_registers = saved_dump;
    pred_reserved = 1;

    // Add the spread pointer, slice + SpreadBase + lane * 4 * spread_step
    void'(kernel.add(ksc_asm::ri(OP_IMUL, RegSpread, RegLane, spread_step)));
    void'(kernel.add(ksc_asm::iadd(RegSpread, RegSpread, RegLinear)));
    void'(kernel.add(ksc_asm::iaddi(RegSpread, RegSpread, SpreadBase)));
    void'(kernel.add(ksc_asm::rr(OP_ISUB, RegSpread, RegSpread, RegLane)));
    last_written.delete();
    emit_deep(kernel, body_length, StackDepth, 0, 1);
    if (dump_registers)
      for (int r = 0; r < reg_count; r++)
        void'(kernel.add(ksc_asm::stg(RegLinear, DumpBase + 128 * r, r)));
    void'(kernel.add(ksc_asm::exit_warp()));
    return kernel;
  endfunction
endclass
