// Collector types and helpers

package ksc_cu_pkg;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned OpA = 0;
  localparam int unsigned OpB = 1;
  localparam int unsigned OpC = 2;
  localparam int unsigned GenW = 2;
  localparam int unsigned KeyW = PartW + 1;
  localparam int unsigned UnitIdW = $clog2(NumCu + ReclaimUnits);

  typedef logic [KeyW-1:0] key_t;
  typedef logic [NumOperands-1:0] operands_t;

  // Instruction facts held by a unit from issue to hand-off
  // The trap field of meta is not used here, because the unit keeps its trap in its own register.
  typedef struct packed {
    meta_t            meta;
    pipe_e            pipe;
    opcode_e          opcode;
    logic [FuncW-1:0] func;
    logic [RmW-1:0]   rm;
    logic             neg_a;
    logic             neg_c;
    logic [ImmW-1:0]  imm;
    mask_t            active;
  } unit_info_t;

  // Bank read in flight
  typedef struct packed {
    logic               valid;
    logic [UnitIdW-1:0] unit;
    logic [GenW-1:0]    gen;
    operands_t          operands;
  } read_tag_t;

endpackage
