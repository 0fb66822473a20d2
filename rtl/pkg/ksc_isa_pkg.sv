// Instruction encoding

package ksc_isa_pkg;

  // Not every width is used by every build
  /* verilator lint_off UNUSEDPARAM */

  // Widths
  localparam int unsigned InstW = 64;
  localparam int unsigned OpcodeW = 6;
  localparam int unsigned RegIdxW = 6;
  localparam int unsigned PredIdxW = 2;
  localparam int unsigned FuncW = 3;
  localparam int unsigned RmW = 3;
  localparam int unsigned ImmW = 32;

  // Opcodes
  typedef enum logic [OpcodeW-1:0] {
    OP_NOP    = 6'h00,
    OP_IADD   = 6'h01,
    OP_ISUB   = 6'h02,
    OP_IMUL   = 6'h03,
    OP_IMULHI = 6'h04,
    OP_IMAD   = 6'h05,
    OP_LOP    = 6'h06,
    OP_SHL    = 6'h07,
    OP_SHR    = 6'h08,
    OP_IMIN   = 6'h09,
    OP_IMAX   = 6'h0A,
    OP_SEL    = 6'h0B,
    OP_MOV    = 6'h0C,
    OP_ISETP  = 6'h0D,
    OP_ISETPU = 6'h0E,
    OP_S2R    = 6'h0F,
    OP_PSETP  = 6'h10,
    OP_IDP4   = 6'h11,
    OP_FADD   = 6'h20,
    OP_FMUL   = 6'h21,
    OP_FFMA   = 6'h22,
    OP_FMIN   = 6'h23,
    OP_FMAX   = 6'h24,
    OP_FSETP  = 6'h25,
    OP_F2I    = 6'h26,
    OP_I2F    = 6'h27,
    OP_HADD2  = 6'h28,
    OP_HMUL2  = 6'h29,
    OP_HFMA2  = 6'h2A,
    OP_HMIN2  = 6'h2B,
    OP_HMAX2  = 6'h2C,
    OP_F2H2   = 6'h2D,
    OP_H2F    = 6'h2E,
    OP_FDOT2  = 6'h2F,
    OP_BRA    = 6'h30,
    OP_SSY    = 6'h31,
    OP_SYNC   = 6'h32,
    OP_BAR    = 6'h33,
    OP_EXIT   = 6'h34,
    OP_LDG    = 6'h38,
    OP_STG    = 6'h39,
    OP_LDS    = 6'h3A,
    OP_STS    = 6'h3B
  } opcode_e;

  // Field positions
  localparam int unsigned OpcodeLsb = 58;
  localparam int unsigned GuardEnBit = 57;
  localparam int unsigned GuardNegBit = 56;
  localparam int unsigned GuardPredLsb = 54;
  localparam int unsigned RdLsb = 48;
  localparam int unsigned RaLsb = 42;
  localparam int unsigned RbLsb = 36;
  localparam int unsigned BImmBit = 35;
  localparam int unsigned FuncLsb = 32;
  localparam int unsigned RcLsb = 26;
  localparam int unsigned RmLsb = 23;
  localparam int unsigned NegABit = 22;
  localparam int unsigned NegCBit = 21;

  // Raw instruction word
  typedef struct packed {
    opcode_e                  opcode;
    logic                     guard_en;
    logic                     guard_neg;
    logic [PredIdxW-1:0]      guard_pred;
    logic [RegIdxW-1:0]       rd;
    logic [RegIdxW-1:0]       ra;
    logic [RegIdxW-1:0]       rb;
    logic                     b_imm;
    logic [FuncW-1:0]         func;
    logic [ImmW-1:0]          imm;
  } inst_t;

  // Register form of the low word
  typedef struct packed {
    logic [RegIdxW-1:0] rc;
    logic [RmW-1:0]     rm;
    logic               neg_a;
    logic               neg_c;
    logic [20:0]        reserved;
  } rform_t;

  // Rounding modes
  typedef enum logic [RmW-1:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4
  } rm_e;

  // Integer compare conditions
  typedef enum logic [FuncW-1:0] {
    CMP_EQ  = 3'd0,
    CMP_NE  = 3'd1,
    CMP_LT  = 3'd2,
    CMP_LE  = 3'd3,
    CMP_GT  = 3'd4,
    CMP_GE  = 3'd5,
    CMP_NUM = 3'd6,
    CMP_NAN = 3'd7
  } cmp_e;

  // Logic functions
  typedef enum logic [FuncW-1:0] {
    LOP_AND  = 3'd0,
    LOP_OR   = 3'd1,
    LOP_XOR  = 3'd2,
    LOP_ANDN = 3'd3
  } lop_e;

  // Predicate functions
  typedef enum logic [FuncW-1:0] {
    PLOP_AND = 3'd0,
    PLOP_OR  = 3'd1,
    PLOP_XOR = 3'd2
  } plop_e;

  // Special registers
  typedef enum logic [FuncW-1:0] {
    SR_LANE      = 3'd0,
    SR_WARP_SLOT = 3'd1,
    SR_CTA       = 3'd2,
    SR_ARG       = 3'd3,
    SR_PARTITION = 3'd4,
    SR_LAUNCH_ID = 3'd5
  } sreg_e;

  // Canonical quiet NaNs of binary32 and binary16
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [15:0] CanonicalNanHalf = 16'h7E00;

  // Instruction size in bytes
  localparam int unsigned InstBytes = 8;

  /* verilator lint_on UNUSEDPARAM */

endpackage
