// Core-wide widths, types and structs

package ksc_pkg;

  // Not every width is used by every build
  /* verilator lint_off UNUSEDPARAM */

  import ksc_isa_pkg::*;

  // Sub-cores of one core, each with its own slots, register file, issue and execution
  localparam int unsigned MaxSubCores = 2;
  localparam int unsigned SubCoreW = 1;

  // Partitions and warps
  localparam int unsigned NumParts = 4;
  localparam int unsigned PartW = 2;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotW = 5;
  localparam int unsigned SlotCountW = 6;
  localparam int unsigned WarpSize = 32;
  localparam int unsigned LaneW = 5;
  localparam int unsigned HalfLanes = 16;
  localparam int unsigned DataW = 32;
  localparam int unsigned LevelW = 2;

  // Registers and predicates
  localparam int unsigned MaxRegs = 64;
  localparam int unsigned RegCountW = 7;
  localparam int unsigned NumPreds = 4;

  // Register file
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned BankRows = 128;
  localparam int unsigned RowW = 7;
  localparam int unsigned EccW = 39;
  localparam int unsigned EccCheckW = 7;
  localparam int unsigned BlockRegs = 8;
  localparam int unsigned NumBlocks = 64;
  localparam int unsigned BlockW = 6;
  localparam int unsigned BlockCountW = 7;
  localparam int unsigned BlocksPerWarp = 8;
  localparam int unsigned BlockIdxW = 3;
  localparam int unsigned ReservedPeriod = 16;
  localparam int unsigned ReservedPeriodW = 4;

  // Collector, pipes, pools
  localparam int unsigned NumCu = 8;
  localparam int unsigned CuW = 3;
  localparam int unsigned CuCountW = 4;
  localparam int unsigned NumOperands = 3;
  localparam int unsigned PoolEntries = 5;
  // Collector units, staging places and pool entries kept for reclaimed instructions alone
  localparam int unsigned ReclaimUnits = 1;
  localparam int unsigned ReclaimPoolEntries = 1;
  // Pool entry that takes a killed reclaimed instruction straight from its staging queue
  localparam int unsigned DropPoolEntries = 1;
  localparam int unsigned IntStages = 4;
  localparam int unsigned FmaStages = 5;

  // Fetch
  localparam int unsigned NumFetchTags = 64;
  localparam int unsigned FetchTagW = 6;
  localparam int unsigned IbufDepth = 2;
  localparam int unsigned EpochW = 2;
  localparam int unsigned FetchBytes = 16;

  // Memory
  localparam int unsigned NumMemTags = 64;
  localparam int unsigned MemTagW = 6;
  localparam int unsigned TagCountW = 7;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned LineWords = 32;
  localparam int unsigned LineAddrW = 25;
  localparam int unsigned LineDataW = 1024;
  localparam int unsigned TrkPerWarp = 4;
  localparam int unsigned TrkW = 2;
  // Places of a partition's memory instruction queue, held from issue until the instruction
  // leaves the queue for its coalescing context
  localparam int unsigned MemCredits = 3;
  localparam int unsigned MemCreditW = 2;
  // Load writes that the writeback arbiter can hold for each bank
  localparam int unsigned LdWrSlots = 2;
  localparam int unsigned LdWrSlotW = 2;

  // Divergence
  localparam int unsigned StackDepth = 16;
  localparam int unsigned StackPtrW = 5;

  // Launch and identity
  localparam int unsigned PcW = 32;
  localparam int unsigned SeqW = 16;
  localparam int unsigned LaunchIdW = 16;
  localparam int unsigned CtaW = 3;
  localparam int unsigned NumCtas = 8;
  localparam int unsigned CtaWarpsW = 6;

  // Scheduler window
  localparam int unsigned WindowCycles = 1024;
  localparam int unsigned WindowW = 10;
  localparam int unsigned BudgetW = 11;
  localparam int unsigned WatchdogW = 16;
  // Low bits of the window number that travel with an instruction to its retire record
  localparam int unsigned WinTagW = 8;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = 4;

  // Words of one lane group
  typedef logic [WarpSize-1:0] mask_t;
  typedef logic [HalfLanes-1:0] half_mask_t;
  typedef logic [WarpSize-1:0][DataW-1:0] warp_data_t;
  typedef logic [HalfLanes-1:0][DataW-1:0] half_data_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SubCoreW-1:0] subcore_t;
  typedef logic [WinTagW-1:0] win_t;

  // Partition states
  typedef enum logic [2:0] {
    PART_DISABLED = 3'd0,
    PART_RUNNING  = 3'd1,
    PART_DRAINING = 3'd2,
    PART_KILLING  = 3'd3,
    PART_HALTING  = 3'd4,
    PART_HALTED   = 3'd5
  } part_state_e;

  // Completion status
  typedef enum logic [2:0] {
    DONE_OK       = 3'd0,
    DONE_TRAP     = 3'd1,
    DONE_KILLED   = 3'd2,
    DONE_FAULTED  = 3'd3,
    DONE_REJECTED = 3'd4
  } done_status_e;

  // Trap causes
  typedef enum logic [3:0] {
    TRAP_NONE       = 4'd0,
    TRAP_ILLEGAL    = 4'd1,
    TRAP_REG_RANGE  = 4'd2,
    TRAP_STACK_OVF  = 4'd3,
    TRAP_STACK_UNF  = 4'd4,
    TRAP_MISALIGNED = 4'd5,
    TRAP_MEM_ERR    = 4'd6,
    TRAP_FETCH_ERR  = 4'd7,
    TRAP_KILLED     = 4'd8,
    TRAP_FAULT      = 4'd9
  } trap_cause_e;

  // Fatal and report-only fault classes
  typedef enum logic [2:0] {
    FAULT_NONE        = 3'd0,
    FAULT_ECC_DOUBLE  = 3'd1,
    FAULT_MASK_PARITY = 3'd2,
    FAULT_PRED_PARITY = 3'd3,
    FAULT_SUBSET      = 3'd4,
    FAULT_REGION      = 3'd5
  } fault_class_e;

  // Execution pipes
  typedef enum logic [1:0] {
    PIPE_INT  = 2'd0,
    PIPE_FMA  = 2'd1,
    PIPE_MEM  = 2'd2,
    PIPE_CTRL = 2'd3
  } pipe_e;

  // Destination kind
  typedef enum logic [1:0] {
    WR_NONE = 2'd0,
    WR_REG  = 2'd1,
    WR_PRED = 2'd2
  } wr_kind_e;

  // ------------------------------------------------------------------
  // Port structs of ksc_core
  // ------------------------------------------------------------------

  typedef struct packed {
    part_t                  part;
    logic [LaunchIdW-1:0]   launch_id;
    logic [PcW-1:0]         pc;
    mask_t                  mask;
    logic [RegCountW-1:0]   reg_count;
    logic [CtaW-1:0]        cta;
    logic [CtaWarpsW-1:0]   cta_warps;
    logic [DataW-1:0]       arg;
  } launch_t;

  // The warp slot field of a completion is {subcore, slot}
  typedef struct packed {
    logic [LaunchIdW-1:0] launch_id;
    part_t                part;
    subcore_t             subcore;
    slot_t                slot;
    done_status_e         status;
    trap_cause_e          cause;
    logic [PcW-1:0]       pc;
  } done_t;

  typedef struct packed {
    logic [PcW-1:0]       addr;
    logic [FetchTagW-1:0] tag;
  } icache_req_t;

  typedef struct packed {
    logic [FetchTagW-1:0] tag;
    logic [127:0]         data;
    logic                 err;
  } icache_rsp_t;

  typedef struct packed {
    logic [LineAddrW-1:0]   line;
    logic                   shared;
    logic                   write;
    logic [LineBytes-1:0]   be;
    logic [LineDataW-1:0]   data;
    logic [MemTagW-1:0]     tag;
    part_t                  part;
  } mem_req_t;

  typedef struct packed {
    logic [MemTagW-1:0]   tag;
    logic [LineDataW-1:0] data;
    logic                 err;
  } mem_rsp_t;

  typedef struct packed {
    logic                 valid;
    part_t                part;
    slot_t                slot;
    logic [LaunchIdW-1:0] launch_id;
    logic [SeqW-1:0]      seq;
    logic [PcW-1:0]       pc;
    logic                 reclaimed;
    win_t                 win;
    trap_cause_e          cause;
    logic [DataW-1:0]     sig;
  } retire_t;

  // Retire lanes
  localparam int unsigned NumRetire = 4;
  localparam int unsigned RetireInt = 0;
  localparam int unsigned RetireFma = 1;
  localparam int unsigned RetireMem = 2;
  localparam int unsigned RetireCtrl = 3;

  typedef struct packed {
    part_state_e  state;
    logic         halted;
    fault_class_e fault;
    subcore_t     fault_subcore;
  } part_status_t;

  // ------------------------------------------------------------------
  // Configuration from the safety manager
  // ------------------------------------------------------------------

  typedef struct packed {
    part_state_e            state;
    logic [LevelW-1:0]      level;
    logic [BudgetW-1:0]     budget;
    logic                   slack_en;
    logic [CuCountW-1:0]    cu_min;
    logic [TagCountW-1:0]   tag_quota;
    logic [BlockCountW-1:0] reg_base;
    logic [BlockCountW-1:0] reg_limit;
    logic [WatchdogW-1:0]   starve_limit;
    logic [WatchdogW-1:0]   progress_limit;
  } part_cfg_t;

  typedef struct packed {
    logic [NumSlots-1:0][PartW-1:0] slot_owner;
    logic [15:0]                    scrub_interval;
  } core_cfg_t;

  // Register-file error injection
  typedef struct packed {
    logic                 valid;
    logic [BankW-1:0]     bank;
    logic [RowW-1:0]      row;
    logic [LaneW-1:0]     word;
    logic [5:0]           bit0;
    logic [5:0]           bit1;
    logic                 two_bits;
    logic                 verify;
  } rf_inject_t;

  // Mask-parity injection
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    logic                 on_stack;
    logic [3:0]           entry;
  } mask_inject_t;

  // Fault event sources, the divergence unit's mask lanes last with one per partition
  localparam int unsigned NumFaultSrc = 7 + NumParts;
  localparam int unsigned FaultSrcRfRead = 0;
  localparam int unsigned FaultSrcRfScrub = 1;
  localparam int unsigned FaultSrcPred = 2;
  localparam int unsigned FaultSrcDivExec = 3;
  localparam int unsigned FaultSrcRegion = 4;
  localparam int unsigned FaultSrcMem = 5;
  localparam int unsigned FaultSrcRfVerify = 6;
  localparam int unsigned FaultSrcDivMask = 7;

  // Fault event toward the safety manager
  typedef struct packed {
    logic         valid;
    part_t        part;
    logic         unowned;
    fault_class_e fault;
  } fault_evt_t;

  // ------------------------------------------------------------------
  // Scoreboard release ports
  localparam int unsigned NumSbClr = 3;
  localparam int unsigned SbClrInt = 0;
  localparam int unsigned SbClrFma = 1;
  localparam int unsigned SbClrMem = 2;

  // Predicate write ports
  localparam int unsigned NumPredWr = 2;

  // Partition rank, registered in the scheduler
  // ------------------------------------------------------------------

  // Position of each partition, 0 ranks first
  typedef struct packed {
    logic [NumParts-1:0][PartW-1:0] pos;
    logic [NumParts-1:0]            in_budget;
  } rank_t;

  // Arbitration key, larger wins: in-budget first, then rank
  // The in-budget flags are not needed here: the reclaimed bit carries them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PartW:0] rank_key(input rank_t rank, input part_t part,
                                              input logic reclaimed);
    logic [PartW-1:0] inv_pos;
    inv_pos = PartW'(NumParts - 1) - rank.pos[part];
    return {~reclaimed, inv_pos};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------
  // Front end
  // ------------------------------------------------------------------

  // Launch of a warp into a slot
  typedef struct packed {
    logic           valid;
    slot_t          slot;
    part_t          part;
    logic [PcW-1:0] pc;
    mask_t          mask;
  } warp_init_t;

  // Per-slot launch facts held by the slot manager
  typedef struct packed {
    part_t                  part;
    logic [LaunchIdW-1:0]   launch_id;
    logic [CtaW-1:0]        cta;
    logic [DataW-1:0]       arg;
    logic [RegCountW-1:0]   reg_count;
  } slot_info_t;

  // Per-warp register block table
  typedef logic [BlocksPerWarp-1:0][BlockW-1:0] block_table_t;

  // Decoded instruction
  typedef struct packed {
    opcode_e             opcode;
    pipe_e               pipe;
    logic [FuncW-1:0]    func;
    logic [RmW-1:0]      rm;
    logic                neg_a;
    logic                neg_c;
    logic                b_imm;
    logic [ImmW-1:0]     imm;
    logic                guard_en;
    logic                guard_neg;
    logic [PredIdxW-1:0] guard_pred;
    logic [RegIdxW-1:0]  rd;
    logic [RegIdxW-1:0]  ra;
    logic [RegIdxW-1:0]  rb;
    logic [RegIdxW-1:0]  rc;
    logic                reads_a;
    logic                reads_b;
    logic                reads_c;
    logic                reads_pa;
    logic                reads_pb;
    logic [PredIdxW-1:0] pa;
    logic [PredIdxW-1:0] pb;
    wr_kind_e            wr_kind;
    trap_cause_e         trap;
    logic [PcW-1:0]      pc;
  } dec_t;

  // Issued instruction from the scheduler
  typedef struct packed {
    logic            valid;
    slot_t           slot;
    part_t           part;
    logic [SeqW-1:0] seq;
    logic            reclaimed;
    win_t            win;
    mask_t           active;
    dec_t            inst;
  } issue_t;

  // Resolution of a control instruction
  typedef struct packed {
    logic           valid;
    slot_t          slot;
    logic           redirect;
    logic [PcW-1:0] pc;
  } ctrl_done_t;

  // Barrier arrival of one warp
  typedef struct packed {
    logic  valid;
    slot_t slot;
  } bar_arrive_t;

  // Scoreboard release
  typedef struct packed {
    logic               valid;
    slot_t              slot;
    wr_kind_e           kind;
    logic [RegIdxW-1:0] idx;
  } sb_clr_t;

  // ------------------------------------------------------------------
  // Register file ports
  // ------------------------------------------------------------------

  typedef struct packed {
    logic            valid;
    logic [RowW-1:0] row;
    part_t           part;
  } rf_rd_req_t;

  typedef struct packed {
    logic        valid;
    warp_data_t  data;
    logic        err_single;
    logic        err_double;
  } rf_rd_rsp_t;

  typedef struct packed {
    logic            valid;
    logic [RowW-1:0] row;
    mask_t           mask;
    warp_data_t      data;
  } rf_wr_t;

  typedef struct packed {
    logic                valid;
    slot_t               slot;
    logic [PredIdxW-1:0] idx;
    mask_t               mask;
    mask_t               value;
  } pred_wr_t;

  // Launch clear of one row
  typedef struct packed {
    logic            valid;
    logic [RowW-1:0] row;
  } clr_req_t;

  // ------------------------------------------------------------------
  // Execution pipes
  // ------------------------------------------------------------------

  // Facts that travel with an instruction to retirement
  typedef struct packed {
    slot_t               slot;
    part_t               part;
    logic [SeqW-1:0]     seq;
    logic [PcW-1:0]      pc;
    logic                reclaimed;
    win_t                win;
    wr_kind_e            wr_kind;
    logic [RegIdxW-1:0]  rd;
    logic [BankW-1:0]    dst_bank;
    logic [RowW-1:0]     dst_row;
    trap_cause_e         trap;
  } meta_t;

  // Half-warp into the INT or FMA pipe
  typedef struct packed {
    logic             valid;
    logic             half;
    meta_t            meta;
    opcode_e          opcode;
    logic [FuncW-1:0] func;
    logic [RmW-1:0]   rm;
    logic             neg_a;
    logic             neg_c;
    half_mask_t       mask;
    half_data_t       a;
    half_data_t       b;
    half_data_t       c;
    half_mask_t       pa;
    half_mask_t       pb;
  } pipe_req_t;

  // Half-warp out of the INT or FMA pipe
  typedef struct packed {
    logic       valid;
    logic       half;
    meta_t      meta;
    half_mask_t mask;
    half_data_t result;
    half_mask_t pred;
  } pipe_rsp_t;

  // Memory instruction into its partition's coalescing context
  typedef struct packed {
    logic             valid;
    meta_t            meta;
    opcode_e          opcode;
    logic [ImmW-1:0]  imm;
    mask_t            mask;
    warp_data_t       addr;
    warp_data_t       data;
  } mem_in_t;

  // Load data toward a register bank
  typedef struct packed {
    logic            valid;
    logic [BankW-1:0] bank;
    logic [RowW-1:0] row;
    mask_t           mask;
    warp_data_t      data;
    // Partition whose register the write fills, checked against the flush
    part_t           owner;
    // Partition and reclaimed bit whose rank the write takes, lent by loads waiting for the bank
    part_t           part;
    logic            reclaimed;
    // The load's own reclaimed bit, which sends it to the bank's reclaim place
    logic            own_reclaimed;
  } ld_wr_t;

  // Best rank of the loads that wait for one bank in the memory pipe
  typedef struct packed {
    logic  valid;
    part_t part;
    logic  reclaimed;
  } ld_lend_t;

  // Result-pool entry returned to a staging queue, of the ordinary, the reclaim or the drop kind
  typedef struct packed {
    logic ordinary;
    logic reclaim;
    logic drop;
  } pool_credit_t;

  // Killed reclaimed instruction sent from a staging queue to its pool's drop entry, past the pipe
  typedef struct packed {
    logic  valid;
    meta_t meta;
  } pipe_drop_t;

  // Control instruction into the divergence unit
  typedef struct packed {
    logic             valid;
    meta_t            meta;
    opcode_e          opcode;
    logic [ImmW-1:0]  imm;
    mask_t            exec;
    mask_t            active;
  } ctrl_in_t;

  // Control instruction held by the divergence unit while it waits for its turn
  typedef struct packed {
    part_t           part;
    win_t            win;
    logic [SeqW-1:0] seq;
    logic [PcW-1:0]  pc;
    logic            reclaimed;
    trap_cause_e     trap;
    opcode_e         opcode;
    logic [ImmW-1:0] imm;
    mask_t           exec;
  } div_cmd_t;

  // Entry of a divergence partition queue
  typedef struct packed {
    slot_t slot;
    logic  reclaimed;
  } div_ticket_t;

  // Warp picked by the divergence intake, either a queued instruction or a barrier completion
  typedef struct packed {
    logic  valid;
    logic  bar_done;
    slot_t slot;
  } div_pick_t;

  // Per-warp mask update at the end of the divergence pipeline
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    mask_t                active;
    mask_t                exited;
    logic [StackPtrW-1:0] depth;
  } div_update_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
