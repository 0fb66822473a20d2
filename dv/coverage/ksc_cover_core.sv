// Test-plan cover points of the core

module ksc_cover_core
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input issue_t                       issue_i,
  input mask_t                        exec_i,
  input retire_t     [NumRetire-1:0]  retire_i,
  input logic                         done_valid_i,
  input logic                         done_ready_i,
  input logic                         icache_req_valid_i,
  input logic                         icache_req_ready_i,
  input icache_req_t                  icache_req_i,
  input logic                         icache_rsp_valid_i,
  input logic                         icache_rsp_ready_i,
  input icache_rsp_t                  icache_rsp_i,
  input logic                         mem_req_valid_i,
  input logic                         mem_req_ready_i,
  input mem_req_t                     mem_req_i,
  input logic                         mem_rsp_valid_i,
  input logic                         mem_rsp_ready_i,
  input mem_rsp_t                     mem_rsp_i
);

  localparam int unsigned HoldCycles = 100;
  localparam int unsigned OrderW = 32;

  // Instructions that leave decode without a trap
  logic             issued;
  opcode_e          opcode;
  logic [FuncW-1:0] func;
  logic [RmW-1:0]   rm;

  assign issued = issue_i.valid && (issue_i.inst.trap == TRAP_NONE);
  assign opcode = issue_i.inst.opcode;
  assign func   = issue_i.inst.func;
  assign rm     = issue_i.inst.rm;

  // Cover each opcode with a full, partial and empty execution mask
`define KSC_COVER_MASKS(op) \
  op``_full: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issued && opcode == OP_``op && exec_i == '1); \
  op``_partial: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issued && opcode == OP_``op && exec_i != '1 && exec_i != '0); \
  op``_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issued && opcode == OP_``op && exec_i == '0);

  `KSC_COVER_MASKS(NOP)
  `KSC_COVER_MASKS(IADD)
  `KSC_COVER_MASKS(ISUB)
  `KSC_COVER_MASKS(IMUL)
  `KSC_COVER_MASKS(IMULHI)
  `KSC_COVER_MASKS(IMAD)
  `KSC_COVER_MASKS(LOP)
  `KSC_COVER_MASKS(SHL)
  `KSC_COVER_MASKS(SHR)
  `KSC_COVER_MASKS(IMIN)
  `KSC_COVER_MASKS(IMAX)
  `KSC_COVER_MASKS(SEL)
  `KSC_COVER_MASKS(MOV)
  `KSC_COVER_MASKS(ISETP)
  `KSC_COVER_MASKS(ISETPU)
  `KSC_COVER_MASKS(S2R)
  `KSC_COVER_MASKS(PSETP)
  `KSC_COVER_MASKS(IDP4)
  `KSC_COVER_MASKS(FADD)
  `KSC_COVER_MASKS(FMUL)
  `KSC_COVER_MASKS(FFMA)
  `KSC_COVER_MASKS(FMIN)
  `KSC_COVER_MASKS(FMAX)
  `KSC_COVER_MASKS(FSETP)
  `KSC_COVER_MASKS(F2I)
  `KSC_COVER_MASKS(I2F)
  `KSC_COVER_MASKS(HADD2)
  `KSC_COVER_MASKS(HMUL2)
  `KSC_COVER_MASKS(HFMA2)
  `KSC_COVER_MASKS(HMIN2)
  `KSC_COVER_MASKS(HMAX2)
  `KSC_COVER_MASKS(F2H2)
  `KSC_COVER_MASKS(H2F)
  `KSC_COVER_MASKS(FDOT2)
  `KSC_COVER_MASKS(BRA)
  `KSC_COVER_MASKS(SSY)
  `KSC_COVER_MASKS(SYNC)
  `KSC_COVER_MASKS(BAR)
  `KSC_COVER_MASKS(EXIT)
  `KSC_COVER_MASKS(LDG)
  `KSC_COVER_MASKS(STG)
  `KSC_COVER_MASKS(LDS)
  `KSC_COVER_MASKS(STS)

  // Cover every defined func value; F2I and I2F read only func[0]
`define KSC_COVER_FUNC(op, value, bits) \
  op``_func_``value: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issued && opcode == OP_``op && func[bits-1:0] == bits'(value));
`define KSC_COVER_FUNCS2(op, bits) \
  `KSC_COVER_FUNC(op, 0, bits) \
  `KSC_COVER_FUNC(op, 1, bits)
`define KSC_COVER_FUNCS3(op) \
  `KSC_COVER_FUNCS2(op, 3) \
  `KSC_COVER_FUNC(op, 2, 3)
`define KSC_COVER_FUNCS4(op) \
  `KSC_COVER_FUNCS3(op) \
  `KSC_COVER_FUNC(op, 3, 3)
`define KSC_COVER_FUNCS6(op) \
  `KSC_COVER_FUNCS4(op) \
  `KSC_COVER_FUNC(op, 4, 3) \
  `KSC_COVER_FUNC(op, 5, 3)
`define KSC_COVER_FUNCS8(op) \
  `KSC_COVER_FUNCS6(op) \
  `KSC_COVER_FUNC(op, 6, 3) \
  `KSC_COVER_FUNC(op, 7, 3)

  `KSC_COVER_FUNCS2(IMULHI, 3)
  `KSC_COVER_FUNCS4(LOP)
  `KSC_COVER_FUNCS2(SHR, 3)
  `KSC_COVER_FUNCS2(IMIN, 3)
  `KSC_COVER_FUNCS2(IMAX, 3)
  `KSC_COVER_FUNCS8(SEL)
  `KSC_COVER_FUNCS6(ISETP)
  `KSC_COVER_FUNCS6(ISETPU)
  `KSC_COVER_FUNCS6(S2R)
  `KSC_COVER_FUNCS3(PSETP)
  `KSC_COVER_FUNCS8(FSETP)
  `KSC_COVER_FUNCS2(F2I, 1)
  `KSC_COVER_FUNCS2(I2F, 1)
  `KSC_COVER_FUNCS4(IDP4)
  `KSC_COVER_FUNCS2(H2F, 3)

  // Cover the five rounding modes of each rounding instruction
`define KSC_COVER_MODE(op, mode) \
  op``_``mode: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issued && opcode == OP_``op && rm == RM_``mode);
`define KSC_COVER_MODES(op) \
  `KSC_COVER_MODE(op, RNE) \
  `KSC_COVER_MODE(op, RTZ) \
  `KSC_COVER_MODE(op, RDN) \
  `KSC_COVER_MODE(op, RUP) \
  `KSC_COVER_MODE(op, RMM)

  `KSC_COVER_MODES(FADD)
  `KSC_COVER_MODES(FMUL)
  `KSC_COVER_MODES(FFMA)
  `KSC_COVER_MODES(F2I)
  `KSC_COVER_MODES(I2F)
  `KSC_COVER_MODES(HADD2)
  `KSC_COVER_MODES(HMUL2)
  `KSC_COVER_MODES(HFMA2)
  `KSC_COVER_MODES(F2H2)
  `KSC_COVER_MODES(FDOT2)

  // Cover each trap cause on its retire lane
`define KSC_COVER_TRAP(kind, lane) \
  trap_``kind: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    retire_i[lane].valid && retire_i[lane].cause == TRAP_``kind);

  `KSC_COVER_TRAP(ILLEGAL, RetireCtrl)
  `KSC_COVER_TRAP(REG_RANGE, RetireCtrl)
  `KSC_COVER_TRAP(STACK_OVF, RetireCtrl)
  `KSC_COVER_TRAP(STACK_UNF, RetireCtrl)
  `KSC_COVER_TRAP(MISALIGNED, RetireMem)
  `KSC_COVER_TRAP(MEM_ERR, RetireMem)
  `KSC_COVER_TRAP(FETCH_ERR, RetireCtrl)

  // Remember the last memory trap of each warp
  logic [NumSlots-1:0]                mem_trap_q;
  logic [NumSlots-1:0][SeqW-1:0]      mem_trap_seq_q;
  logic [NumSlots-1:0][LaunchIdW-1:0] mem_trap_launch_q;
  logic                               mem_trap;
  retire_t                            mem_retire;

  assign mem_retire = retire_i[RetireMem];
  assign mem_trap = mem_retire.valid &&
                    (mem_retire.cause == TRAP_MISALIGNED || mem_retire.cause == TRAP_MEM_ERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_trap_q <= '0;
      mem_trap_seq_q <= '0;
      mem_trap_launch_q <= '0;
    end else if (mem_trap) begin
      mem_trap_q[mem_retire.slot] <= 1'b1;
      mem_trap_seq_q[mem_retire.slot] <= mem_retire.seq;
      mem_trap_launch_q[mem_retire.slot] <= mem_retire.launch_id;
    end
  end

  // Find a younger retire of a warp after its memory trap, in the same or a later cycle
  logic younger_after_trap;

  always_comb begin
    younger_after_trap = 1'b0;
    for (int r = 0; r < NumRetire; r++) begin
      if (retire_i[r].valid && retire_i[r].cause == TRAP_NONE) begin
        if (mem_trap_q[retire_i[r].slot] &&
            mem_trap_launch_q[retire_i[r].slot] == retire_i[r].launch_id &&
            retire_i[r].seq > mem_trap_seq_q[retire_i[r].slot]) begin
          younger_after_trap = 1'b1;
        end
        if (mem_trap && mem_retire.slot == retire_i[r].slot &&
            mem_retire.launch_id == retire_i[r].launch_id && retire_i[r].seq > mem_retire.seq) begin
          younger_after_trap = 1'b1;
        end
      end
    end
  end

  younger_retire_after_mem_trap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    younger_after_trap);

  // Track outstanding memory and I-cache tags in request order
  logic [NumMemTags-1:0]               mem_out_q;
  logic [NumMemTags-1:0][OrderW-1:0]   mem_order_q;
  logic [OrderW-1:0]                   mem_next_q;
  logic [NumFetchTags-1:0]             icache_out_q;
  logic [NumFetchTags-1:0][OrderW-1:0] icache_order_q;
  logic [OrderW-1:0]                   icache_next_q;
  logic                                mem_req_fire;
  logic                                mem_rsp_fire;
  logic                                icache_req_fire;
  logic                                icache_rsp_fire;

  assign mem_req_fire = mem_req_valid_i && mem_req_ready_i;
  assign mem_rsp_fire = mem_rsp_valid_i && mem_rsp_ready_i;
  assign icache_req_fire = icache_req_valid_i && icache_req_ready_i;
  assign icache_rsp_fire = icache_rsp_valid_i && icache_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_out_q <= '0;
      mem_order_q <= '0;
      mem_next_q <= '0;
      icache_out_q <= '0;
      icache_order_q <= '0;
      icache_next_q <= '0;
    end else begin
      if (mem_rsp_fire) begin
        mem_out_q[mem_rsp_i.tag] <= 1'b0;
      end
      if (mem_req_fire) begin
        mem_out_q[mem_req_i.tag] <= 1'b1;
        mem_order_q[mem_req_i.tag] <= mem_next_q;
        mem_next_q <= mem_next_q + 1'b1;
      end
      if (icache_rsp_fire) begin
        icache_out_q[icache_rsp_i.tag] <= 1'b0;
      end
      if (icache_req_fire) begin
        icache_out_q[icache_req_i.tag] <= 1'b1;
        icache_order_q[icache_req_i.tag] <= icache_next_q;
        icache_next_q <= icache_next_q + 1'b1;
      end
    end
  end

  // Find responses that overtake an older outstanding request
  logic mem_overtakes;
  logic icache_overtakes;

  always_comb begin
    mem_overtakes = 1'b0;
    for (int t = 0; t < NumMemTags; t++) begin
      if (mem_rsp_fire && mem_out_q[mem_rsp_i.tag] && mem_out_q[t] &&
          mem_order_q[t] < mem_order_q[mem_rsp_i.tag]) begin
        mem_overtakes = 1'b1;
      end
    end
    icache_overtakes = 1'b0;
    for (int t = 0; t < NumFetchTags; t++) begin
      if (icache_rsp_fire && icache_out_q[icache_rsp_i.tag] && icache_out_q[t] &&
          icache_order_q[t] < icache_order_q[icache_rsp_i.tag]) begin
        icache_overtakes = 1'b1;
      end
    end
  end

  mem_all_tags_outstanding: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mem_out_q == '1);
  mem_req_held_by_ready: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mem_req_valid_i && !mem_req_ready_i);
  mem_rsp_out_of_order: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mem_overtakes);
  icache_rsp_out_of_order: cover property (@(posedge clk_i) disable iff (!rst_ni)
    icache_overtakes);
  icache_rsp_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    icache_rsp_fire && icache_rsp_i.err);

  // Count cycles of a completion held by done_ready_i
  logic [7:0] done_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_held_q <= '0;
    end else if (done_valid_i && !done_ready_i) begin
      if (done_held_q != '1) begin
        done_held_q <= done_held_q + 1'b1;
      end
    end else begin
      done_held_q <= '0;
    end
  end

  done_held_over_100_cycles: cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_held_q > 8'(HoldCycles));

  // Keep the state of the last clock edge before a reset
  logic rst_high_q = 1'b0;
  logic done_offered_q = 1'b0;
  logic mem_busy_q = 1'b0;
  logic icache_busy_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_high_q <= rst_ni;
    if (rst_ni) begin
      done_offered_q <= done_valid_i;
      mem_busy_q <= |mem_out_q;
      icache_busy_q <= |icache_out_q;
    end
  end

  reset_with_done_offered: cover property (@(posedge clk_i)
    !rst_ni && rst_high_q && done_offered_q);
  reset_with_requests_outstanding: cover property (@(posedge clk_i)
    !rst_ni && rst_high_q && mem_busy_q && icache_busy_q);

`undef KSC_COVER_MASKS
`undef KSC_COVER_FUNC
`undef KSC_COVER_FUNCS2
`undef KSC_COVER_FUNCS3
`undef KSC_COVER_FUNCS4
`undef KSC_COVER_FUNCS6
`undef KSC_COVER_FUNCS8
`undef KSC_COVER_MODE
`undef KSC_COVER_MODES
`undef KSC_COVER_TRAP

endmodule
