// Instruction decoder

module ksc_decode
  import ksc_pkg::*;
(
    input  logic [ksc_isa_pkg::InstW-1:0] inst_i,
    input  logic [               PcW-1:0] pc_i,
    input  logic [         RegCountW-1:0] reg_count_i,
    input  logic                          fetch_err_i,
    output dec_t                          dec_o
);

  import ksc_isa_pkg::*;

  // Highest legal values of the func and rm fields
  localparam logic [FuncW-1:0] FuncMaxAny = 3'd7;
  localparam logic [FuncW-1:0] FuncMaxSign = 3'd1;
  localparam logic [FuncW-1:0] FuncMaxLop = 3'd3;
  localparam logic [FuncW-1:0] FuncMaxZero = 3'd0;
  localparam logic [FuncW-1:0] FuncMaxCmp = 3'd5;
  localparam logic [FuncW-1:0] FuncMaxSreg = 3'd5;
  localparam logic [FuncW-1:0] FuncMaxPlop = 3'd2;
  localparam logic [FuncW-1:0] FuncMaxDot = 3'd3;
  localparam logic [FuncW-1:0] FuncMaxElem = 3'd1;
  localparam logic [RmW-1:0] RmMax = 3'd4;

  inst_t                word;
  rform_t               rform;

  logic                 known;
  logic     [FuncW-1:0] func_max;
  logic                 imm_allowed;
  logic                 imm_forbidden;
  logic                 rounds;
  logic                 guard_used;
  logic                 use_a;
  logic                 use_b;
  logic                 use_c;
  logic                 use_pa;
  logic                 use_pb;
  pipe_e                pipe;
  wr_kind_e             wr_kind;

  logic                 b_imm;
  logic                 reads_b;
  logic                 illegal;
  logic                 out_of_range;

  logic                 unused_reserved;

  assign word = inst_t'(inst_i);
  assign rform = rform_t'(word.imm);

  // Ignore the reserved bits of the register form
  assign unused_reserved = ^rform.reserved;

  // Classify the opcode
  always_comb begin
    known         = 1'b1;
    func_max      = FuncMaxAny;
    imm_allowed   = 1'b0;
    imm_forbidden = 1'b0;
    rounds        = 1'b0;
    guard_used    = 1'b1;
    use_a         = 1'b0;
    use_b         = 1'b0;
    use_c         = 1'b0;
    use_pa        = 1'b0;
    use_pb        = 1'b0;
    pipe          = PIPE_INT;
    wr_kind       = WR_NONE;
    unique case (word.opcode)
      OP_NOP: begin
      end
      OP_IADD, OP_ISUB, OP_IMUL: begin
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_IMULHI, OP_SHR, OP_IMIN, OP_IMAX: begin
        func_max    = FuncMaxSign;
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_IMAD: begin
        imm_forbidden = 1'b1;
        use_a         = 1'b1;
        use_b         = 1'b1;
        use_c         = 1'b1;
        wr_kind       = WR_REG;
      end
      OP_LOP: begin
        func_max    = FuncMaxLop;
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_SHL: begin
        func_max    = FuncMaxZero;
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_SEL: begin
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        use_pa      = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_MOV: begin
        imm_allowed = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_REG;
      end
      OP_ISETP, OP_ISETPU: begin
        func_max    = FuncMaxCmp;
        imm_allowed = 1'b1;
        use_a       = 1'b1;
        use_b       = 1'b1;
        wr_kind     = WR_PRED;
      end
      OP_S2R: begin
        func_max = FuncMaxSreg;
        wr_kind  = WR_REG;
      end
      OP_PSETP: begin
        func_max = FuncMaxPlop;
        use_pa   = 1'b1;
        use_pb   = 1'b1;
        wr_kind  = WR_PRED;
      end
      OP_FADD, OP_FMUL: begin
        rounds  = 1'b1;
        use_a   = 1'b1;
        use_b   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_FFMA: begin
        rounds  = 1'b1;
        use_a   = 1'b1;
        use_b   = 1'b1;
        use_c   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_FMIN, OP_FMAX: begin
        use_a   = 1'b1;
        use_b   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_FSETP: begin
        use_a   = 1'b1;
        use_b   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_PRED;
      end
      OP_F2I, OP_I2F: begin
        func_max = FuncMaxSign;
        rounds   = 1'b1;
        use_a    = 1'b1;
        pipe     = PIPE_FMA;
        wr_kind  = WR_REG;
      end
      OP_IDP4: begin
        func_max      = FuncMaxDot;
        imm_forbidden = 1'b1;
        use_a         = 1'b1;
        use_b         = 1'b1;
        use_c         = 1'b1;
        wr_kind       = WR_REG;
      end
      OP_HADD2, OP_HMUL2, OP_F2H2: begin
        rounds  = 1'b1;
        use_a   = 1'b1;
        use_b   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_HFMA2, OP_FDOT2: begin
        rounds  = 1'b1;
        use_a   = 1'b1;
        use_b   = 1'b1;
        use_c   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_HMIN2, OP_HMAX2: begin
        use_a   = 1'b1;
        use_b   = 1'b1;
        pipe    = PIPE_FMA;
        wr_kind = WR_REG;
      end
      OP_H2F: begin
        func_max = FuncMaxElem;
        use_a    = 1'b1;
        pipe     = PIPE_FMA;
        wr_kind  = WR_REG;
      end
      OP_BRA, OP_EXIT: begin
        pipe = PIPE_CTRL;
      end
      // The guard of SSY, SYNC and BAR has no effect, so it is not read
      OP_SSY, OP_SYNC, OP_BAR: begin
        guard_used = 1'b0;
        pipe       = PIPE_CTRL;
      end
      OP_LDG, OP_LDS: begin
        use_a   = 1'b1;
        pipe    = PIPE_MEM;
        wr_kind = WR_REG;
      end
      OP_STG, OP_STS: begin
        use_a = 1'b1;
        use_b = 1'b1;
        pipe  = PIPE_MEM;
      end
      default: begin
        known = 1'b0;
      end
    endcase
  end

  // Resolve operand B
  assign b_imm = imm_allowed && word.b_imm;
  assign reads_b = use_b && !b_imm;

  // Check field values
  assign illegal = !known
                || (word.func > func_max)
                || (imm_forbidden && word.b_imm)
                || (rounds && (rform.rm > RmMax));

  // Check register numbers against the warp's count
  assign out_of_range = (use_a && ({1'b0, word.ra} >= reg_count_i))
                     || (reads_b && ({1'b0, word.rb} >= reg_count_i))
                     || (use_c && ({1'b0, rform.rc} >= reg_count_i))
                     || ((wr_kind == WR_REG) && ({1'b0, word.rd} >= reg_count_i));

  // Assemble the decoded entry
  always_comb begin
    dec_o            = '0;
    dec_o.opcode     = word.opcode;
    dec_o.func       = word.func;
    dec_o.rm         = rform.rm;
    dec_o.neg_a      = rform.neg_a;
    dec_o.neg_c      = rform.neg_c;
    dec_o.imm        = word.imm;
    dec_o.guard_neg  = word.guard_neg;
    dec_o.guard_pred = word.guard_pred;
    dec_o.rd         = word.rd;
    dec_o.ra         = word.ra;
    dec_o.rb         = word.rb;
    dec_o.rc         = rform.rc;
    dec_o.pc         = pc_i;

    if (fetch_err_i) begin
      dec_o.trap = TRAP_FETCH_ERR;
    end else if (illegal) begin
      dec_o.trap = TRAP_ILLEGAL;
    end else if (out_of_range) begin
      dec_o.trap = TRAP_REG_RANGE;
    end else begin
      dec_o.trap = TRAP_NONE;
    end

    // A trapping instruction reads and writes nothing and retires on the control path
    if (dec_o.trap != TRAP_NONE) begin
      dec_o.pipe = PIPE_CTRL;
    end else begin
      dec_o.pipe     = pipe;
      dec_o.b_imm    = b_imm;
      dec_o.guard_en = word.guard_en && guard_used;
      dec_o.reads_a  = use_a;
      dec_o.reads_b  = reads_b;
      dec_o.reads_c  = use_c;
      dec_o.reads_pa = use_pa;
      dec_o.reads_pb = use_pb;
      dec_o.wr_kind  = wr_kind;
      if (word.opcode == OP_SEL) begin
        dec_o.pa = word.func[PredIdxW-1:0];
      end else if (word.opcode == OP_PSETP) begin
        dec_o.pa = word.ra[PredIdxW-1:0];
        dec_o.pb = word.rb[PredIdxW-1:0];
      end
    end
  end

endmodule
