// Divergence unit

module ksc_divergence
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    // Warps that hold stack and command storage, and stack entries per warp (a power of two).
    // Both are smaller than the package's sizes only for the formal proof.
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned Depth = StackDepth
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  warp_init_t                  warp_init_i,
  input  slot_info_t   [NumSlots-1:0] slot_info_i,
  input  rank_t                       rank_i,
  input  ctrl_in_t                    ctrl_in_i,
  output ctrl_done_t                  ctrl_done_o,
  output retire_t                     retire_o,
  output mask_t        [NumSlots-1:0] active_mask_o,
  output logic         [NumSlots-1:0] warp_exited_o,
  output bar_arrive_t                 bar_arrive_o,
  input  logic         [NumSlots-1:0] bar_release_i,
  input  mask_inject_t                mask_inject_i,
  input  logic         [NumParts-1:0] part_flush_i,
  output fault_evt_t                  exec_fault_o,
  output fault_evt_t   [NumParts-1:0] fault_o
);

  `include "ksc_assert.svh"

  localparam int unsigned EntryIdxW = $clog2(Depth);
  localparam int unsigned SlotAddrW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned StackAddrW = SlotAddrW + EntryIdxW;
  localparam int unsigned StackEntries = Slots * Depth;
  localparam int unsigned EntryW = 64;
  localparam int unsigned EntryPcW = PcW - 2;
  localparam logic [PcW-1:0] InstStep = PcW'(InstBytes);

  // Stack entry kinds
  typedef enum logic {
    ENTRY_RECONV = 1'b0,
    ENTRY_DIV    = 1'b1
  } entry_kind_e;

  // Stack entry as stored in the RAM
  typedef struct packed {
    entry_kind_e         kind;
    logic                parity;
    logic [EntryPcW-1:0] pc;
    mask_t               mask;
  } entry_t;

  // Instruction between the decide and the resolve stage
  typedef struct packed {
    logic                 valid;
    logic                 bar_done;
    slot_t                slot;
    part_t                part;
    logic [SeqW-1:0]      seq;
    logic [PcW-1:0]       pc;
    logic                 reclaimed;
    win_t                 win;
    trap_cause_e          cause;
    logic                 send_done;
    logic                 redirect;
    logic [PcW-1:0]       target;
    logic                 update;
    mask_t                active;
    mask_t                exited;
    logic [StackPtrW-1:0] depth;
    logic                 subset_fault;
    logic                 arrive;
    logic                 pop;
    logic                 first;
    logic [EntryIdxW-1:0] ptr;
    logic                 flip;
    mask_t                arriving;
  } stage_t;

  // Outcome of an instruction as it leaves the pipeline
  typedef struct packed {
    trap_cause_e          cause;
    logic                 send_done;
    logic                 redirect;
    logic [PcW-1:0]       target;
    logic                 update;
    mask_t                active;
    mask_t                exited;
    logic [StackPtrW-1:0] depth;
    logic                 arrive;
  } outcome_t;

  // Per-warp state
  mask_t [NumSlots-1:0] active;
  mask_t [NumSlots-1:0] launch;
  mask_t [NumSlots-1:0] exited;
  logic [NumSlots-1:0][StackPtrW-1:0] depth;
  logic [NumSlots-1:0][Depth-1:0] flip;
  logic [NumSlots-1:0] bar_done;
  logic [NumSlots-1:0] bar_reclaimed_q;
  logic [NumSlots-1:0] exited_all;
  logic [NumSlots-1:0] walking_q;
  logic [NumSlots-1:0][EntryIdxW-1:0] walk_ptr_q;

  // Pipeline
  div_pick_t pick;
  div_cmd_t cmd;
  stage_t stage_d, stage_q;
  outcome_t result;
  logic bar_take;
  slot_t bar_take_slot;
  logic walk_valid;
  logic finish;
  div_update_t update;
  fault_evt_t exec_fault;

  // Stack RAM ports
  logic ram_rd_en;
  logic [StackAddrW-1:0] ram_rd_addr;
  entry_t ram_rd_data;
  logic ram_wr_en;
  logic [StackAddrW-1:0] ram_wr_addr;
  entry_t ram_wr_data;

  // Read-back of injected stack entries
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    logic [EntryIdxW-1:0] entry;
  } stack_read_t;

  typedef struct packed {
    stack_read_t read;
    logic        flip;
  } stack_check_t;

  logic stack_hold;
  stack_read_t stack_read_q;
  stack_check_t stack_check_d, stack_check_q;
  logic stack_bad;

  // Outputs
  ctrl_done_t done_d, done_q;
  retire_t retire_d, retire_q;
  bar_arrive_t bar_arrive_d, bar_arrive_q;

  // ------------------------------------------------------------------
  // Intake and pick
  // ------------------------------------------------------------------

  ksc_div_intake #(
    .Slots(Slots)
  ) u_intake (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_in_i       (ctrl_in_i),
    .rank_i          (rank_i),
    .walk_valid_i    (walk_valid),
    .walk_slot_i     (stage_q.slot),
    .walk_part_i     (stage_q.part),
    .walk_reclaimed_i(stage_q.reclaimed),
    .bar_done_i      (bar_done),
    .bar_reclaimed_i (bar_reclaimed_q),
    .hold_i          (stack_hold),
    .bar_take_o      (bar_take),
    .bar_take_slot_o (bar_take_slot),
    .pick_o          (pick),
    .cmd_o           (cmd)
  );

  // ------------------------------------------------------------------
  // Per-warp state
  // ------------------------------------------------------------------

  ksc_div_warps #(
    .Depth(Depth)
  ) u_warps (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .warp_init_i     (warp_init_i),
    .update_i        (update),
    .push_valid_i    (ram_wr_en),
    .push_slot_i     (pick.slot),
    .push_entry_i    (ram_wr_addr[EntryIdxW-1:0]),
    .bar_arrive_i    (bar_arrive_d),
    .bar_release_i   (bar_release_i),
    .bar_take_i      (bar_take),
    .bar_take_slot_i (bar_take_slot),
    .mask_inject_i   (mask_inject_i),
    .part_flush_i    (part_flush_i),
    .exec_fault_i    (exec_fault),
    .stack_bad_i     (stack_bad),
    .stack_bad_slot_i(stack_check_q.read.slot),
    .active_o        (active),
    .launch_o        (launch),
    .exited_o        (exited),
    .depth_o         (depth),
    .flip_o          (flip),
    .bar_done_o      (bar_done),
    .exited_all_o    (exited_all),
    .exec_fault_o    (exec_fault_o),
    .fault_o         (fault_o)
  );

  // ------------------------------------------------------------------
  // Stack RAM
  // ------------------------------------------------------------------

  ksc_ram_1r1w #(
    .Width(EntryW),
    .Depth(StackEntries)
  ) u_stack (
    .clk_i    (clk_i),
    .rd_en_i  (ram_rd_en),
    .rd_addr_i(ram_rd_addr),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data),
    .wr_mask_i('1)
  );

  // ------------------------------------------------------------------
  // Decide: per-warp state, stack push, pop read
  // ------------------------------------------------------------------

  // Register the partition flush, which arrives late in the cycle and would otherwise reach
  // every per-warp mask through the resolve stage. A flush holds for the whole drain, so the
  // extra cycle only moves the first killed instruction.
  logic [NumParts-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      flush_q <= part_flush_i;
    end
  end

  always_comb begin
    mask_t act;
    mask_t gone;
    mask_t exec;
    mask_t rest;
    logic [StackPtrW-1:0] top;
    logic [PcW-1:0] next_pc;

    act = active[pick.slot];
    gone = exited[pick.slot];
    top = depth[pick.slot];
    exec = cmd.exec;
    rest = act & ~exec;
    next_pc = cmd.pc + InstStep;

    ram_rd_en = 1'b0;
    ram_rd_addr = '0;
    ram_wr_en = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;

    stage_d = '0;
    stage_d.valid = pick.valid;
    stage_d.bar_done = pick.bar_done;
    stage_d.slot = pick.slot;
    stage_d.part = cmd.part;
    stage_d.seq = cmd.seq;
    stage_d.pc = cmd.pc;
    stage_d.reclaimed = cmd.reclaimed;
    stage_d.win = cmd.win;
    stage_d.cause = TRAP_NONE;
    stage_d.send_done = 1'b1;
    stage_d.redirect = 1'b1;
    stage_d.target = next_pc;
    stage_d.active = act;
    stage_d.exited = gone;
    stage_d.depth = top;
    stage_d.first = !walking_q[pick.slot];
    stage_d.ptr = walking_q[pick.slot] ? walk_ptr_q[pick.slot] : EntryIdxW'(top - 1'b1);

    // Take the parity flip of the entry to be popped here, with an injection that lands in this
    // cycle, to keep the 512-way select out of the resolve stage. No push can clear it meanwhile,
    // because only this warp pushes to its own stack.
    stage_d.flip = flip[pick.slot][stage_d.ptr] ^
                   (mask_inject_i.valid && mask_inject_i.on_stack &&
                    (mask_inject_i.slot == pick.slot) && (mask_inject_i.entry == stage_d.ptr));

    // Read back an injected entry, which the held pick leaves the port for
    if (stack_read_q.valid && !pick.valid) begin
      ram_rd_en = 1'b1;
      ram_rd_addr = {stack_read_q.slot[SlotAddrW-1:0], stack_read_q.entry};
    end

    if (pick.valid && !pick.bar_done) begin
      if (flush_q[cmd.part] && (cmd.trap != TRAP_FAULT)) begin
        stage_d.cause = TRAP_KILLED;
        stage_d.redirect = 1'b0;
      end else if (cmd.trap != TRAP_NONE) begin
        stage_d.cause = cmd.trap;
        stage_d.redirect = 1'b0;
      end else begin
        unique case (cmd.opcode)
          OP_SSY: begin
            if (top == StackPtrW'(Depth)) begin
              stage_d.cause = TRAP_STACK_OVF;
              stage_d.redirect = 1'b0;
            end else begin
              ram_wr_en = 1'b1;
              ram_wr_addr = {pick.slot[SlotAddrW-1:0], top[EntryIdxW-1:0]};
              ram_wr_data = {ENTRY_RECONV, ^act, cmd.imm[PcW-1:2], act};
              stage_d.update = 1'b1;
              stage_d.depth = top + 1'b1;
            end
          end
          OP_BRA: begin
            if ((exec & ~act) != '0) begin
              stage_d.cause = TRAP_FAULT;
              stage_d.redirect = 1'b0;
              stage_d.subset_fault = 1'b1;
            end else if (exec == act) begin
              stage_d.target = cmd.imm;
            end else if (exec == '0) begin
              stage_d.target = next_pc;
            end else if (top == StackPtrW'(Depth)) begin
              stage_d.cause = TRAP_STACK_OVF;
              stage_d.redirect = 1'b0;
            end else begin
              ram_wr_en = 1'b1;
              ram_wr_addr = {pick.slot[SlotAddrW-1:0], top[EntryIdxW-1:0]};
              ram_wr_data = {ENTRY_DIV, ^rest, next_pc[PcW-1:2], rest};
              stage_d.update = 1'b1;
              stage_d.active = exec;
              stage_d.depth = top + 1'b1;
              stage_d.target = cmd.imm;
            end
          end
          OP_EXIT: begin
            if ((exec & ~act) != '0) begin
              stage_d.cause = TRAP_FAULT;
              stage_d.redirect = 1'b0;
              stage_d.subset_fault = 1'b1;
            end else if (exec == '0) begin
              stage_d.target = next_pc;
            end else if (rest != '0) begin
              stage_d.update = 1'b1;
              stage_d.active = rest;
              stage_d.exited = gone | exec;
            end else if ((gone | exec) == launch[pick.slot]) begin
              stage_d.update   = 1'b1;
              stage_d.active   = '0;
              stage_d.exited   = gone | exec;
              stage_d.redirect = 1'b0;
            end else if (top == '0) begin
              stage_d.cause = TRAP_STACK_UNF;
              stage_d.redirect = 1'b0;
            end else begin
              // Pop as SYNC does, with nothing arriving
              ram_rd_en = 1'b1;
              ram_rd_addr = {pick.slot[SlotAddrW-1:0], stage_d.ptr};
              stage_d.pop = 1'b1;
              stage_d.exited = gone | exec;
              stage_d.arriving = '0;
            end
          end
          OP_SYNC: begin
            if (top == '0) begin
              stage_d.cause = TRAP_STACK_UNF;
              stage_d.redirect = 1'b0;
            end else begin
              ram_rd_en = 1'b1;
              ram_rd_addr = {pick.slot[SlotAddrW-1:0], stage_d.ptr};
              stage_d.pop = 1'b1;
              stage_d.arriving = act;
            end
          end
          OP_BAR: begin
            stage_d.send_done = 1'b0;
            stage_d.redirect = 1'b0;
            stage_d.arrive = 1'b1;
          end
          default: begin
            stage_d.redirect = 1'b0;
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------------
  // Stack injection read-back
  // ------------------------------------------------------------------

  // Hold the pick when a stack entry is injected, so the entry can be read back in the next cycle
  // while the decide stage is empty
  assign stack_hold = mask_inject_i.valid && mask_inject_i.on_stack;

  always_comb begin
    stack_check_d.read = stack_read_q;
    stack_check_d.read.valid = stack_read_q.valid && !pick.valid;
    stack_check_d.flip = flip[stack_read_q.slot][stack_read_q.entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_read_q  <= '0;
      stack_check_q <= '0;
    end else begin
      stack_read_q.valid <= stack_hold && (32'(mask_inject_i.slot) < Slots) &&
                            (32'(mask_inject_i.entry) < Depth);
      stack_read_q.slot  <= mask_inject_i.slot;
      stack_read_q.entry <= mask_inject_i.entry;
      stack_check_q      <= stack_check_d;
    end
  end

  // Report the entry only while it lies below the warp's stack depth
  assign stack_bad = stack_check_q.read.valid &&
                     (32'(stack_check_q.read.entry) < 32'(depth[stack_check_q.read.slot])) &&
                     ((^ram_rd_data.mask) != (ram_rd_data.parity ^ stack_check_q.flip));

  // Keep the next pointer of a walk until the warp comes round again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= '0;
      walk_ptr_q <= '0;
    end else begin
      if (pick.valid && !pick.bar_done) begin
        walking_q[pick.slot] <= 1'b0;
      end
      if (walk_valid) begin
        walking_q[stage_q.slot]  <= 1'b1;
        walk_ptr_q[stage_q.slot] <= stage_q.ptr - 1'b1;
      end
      if (warp_init_i.valid) begin
        walking_q[warp_init_i.slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // ------------------------------------------------------------------
  // Resolve: check the popped entry, finish or send the walk round
  // ------------------------------------------------------------------

  logic  entry_par_bad;
  logic  subset_bad;
  mask_t remain;

  always_comb begin
    entry_par_bad = (^ram_rd_data.mask) != (ram_rd_data.parity ^ stage_q.flip);
    remain = ram_rd_data.mask & ~stage_q.exited;

    // Check the restored mask against the arriving one and the launch mask
    subset_bad = (ram_rd_data.mask & ~launch[stage_q.slot]) != '0;
    if (stage_q.first && ram_rd_data.kind == ENTRY_RECONV) begin
      subset_bad |= (stage_q.arriving & ~ram_rd_data.mask) != '0;
    end
    if (stage_q.first && ram_rd_data.kind == ENTRY_DIV) begin
      subset_bad |= (stage_q.arriving & ram_rd_data.mask) != '0;
    end
  end

  always_comb begin
    result.cause = stage_q.cause;
    result.send_done = stage_q.send_done;
    result.redirect = stage_q.redirect;
    result.target = stage_q.target;
    result.update = stage_q.update;
    result.active = stage_q.active;
    result.exited = stage_q.exited;
    result.depth = stage_q.depth;
    result.arrive = stage_q.arrive;
    walk_valid = 1'b0;
    exec_fault = '0;
    exec_fault.part = stage_q.part;

    if (stage_q.valid && !stage_q.bar_done) begin
      if (flush_q[stage_q.part]) begin
        if ((stage_q.cause != TRAP_FAULT) || stage_q.subset_fault) begin
          result.cause = TRAP_KILLED;
        end
        result.send_done = 1'b1;
        result.redirect = 1'b0;
        result.update = 1'b0;
        result.arrive = 1'b0;
      end else if (stage_q.pop) begin
        if (entry_par_bad || subset_bad) begin
          result.cause = TRAP_FAULT;
          result.redirect = 1'b0;
          exec_fault.valid = 1'b1;
          exec_fault.fault = entry_par_bad ? FAULT_MASK_PARITY : FAULT_SUBSET;
        end else if (remain != '0) begin
          result.update = 1'b1;
          result.active = remain;
          result.depth  = StackPtrW'(stage_q.ptr);
          result.target = {ram_rd_data.pc, 2'b00};
        end else if (stage_q.ptr == '0) begin
          result.cause = TRAP_STACK_UNF;
          result.redirect = 1'b0;
        end else begin
          walk_valid = 1'b1;
        end
      end else if (stage_q.subset_fault) begin
        exec_fault.valid = 1'b1;
        exec_fault.fault = FAULT_SUBSET;
      end
    end
  end

  assign finish = stage_q.valid && !stage_q.bar_done && !walk_valid;

  always_comb begin
    update.valid  = finish && result.update;
    update.slot   = stage_q.slot;
    update.active = result.active;
    update.exited = result.exited;
    update.depth  = result.depth;
  end

  // Retire, complete and arrive
  always_comb begin
    done_d = '0;
    retire_d = '0;
    bar_arrive_d = '0;
    if (stage_q.valid && stage_q.bar_done) begin
      done_d.valid = 1'b1;
      done_d.slot  = stage_q.slot;
    end
    if (finish) begin
      retire_d.valid = 1'b1;
      retire_d.part = stage_q.part;
      retire_d.slot = stage_q.slot;
      retire_d.launch_id = slot_info_i[stage_q.slot].launch_id;
      retire_d.seq = stage_q.seq;
      retire_d.pc = stage_q.pc;
      retire_d.reclaimed = stage_q.reclaimed;
      retire_d.win = stage_q.win;
      retire_d.cause = result.cause;
      done_d.valid = result.send_done;
      done_d.slot = stage_q.slot;
      done_d.redirect = result.redirect;
      done_d.pc = result.target;
      bar_arrive_d.valid = result.arrive;
      bar_arrive_d.slot = stage_q.slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      retire_q <= '0;
      bar_arrive_q <= '0;
    end else begin
      done_q <= done_d;
      retire_q <= retire_d;
      bar_arrive_q <= bar_arrive_d;
    end
  end

  // Keep the class of each warp's barrier instruction for its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_reclaimed_q <= '0;
    end else if (bar_arrive_d.valid) begin
      bar_reclaimed_q[bar_arrive_d.slot] <= stage_q.reclaimed;
    end
  end

  assign ctrl_done_o = done_q;
  assign retire_o = retire_q;
  assign active_mask_o = active;
  assign warp_exited_o = exited_all;
  assign bar_arrive_o = bar_arrive_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  // Track each warp from its control instruction to its completion
  logic [NumSlots-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (done_d.valid) begin
        busy_q[done_d.slot] <= 1'b0;
      end
      if (ctrl_in_i.valid) begin
        busy_q[ctrl_in_i.meta.slot] <= 1'b1;
      end
    end
  end

  `KSC_ASSERT_IF(OneControlPerWarp, ctrl_in_i.valid, !busy_q[ctrl_in_i.meta.slot])
  `KSC_ASSERT_IF(DoneForBusyWarp, done_d.valid, busy_q[done_d.slot])
  `KSC_ASSERT_IF(PickedWarpBusy, pick.valid, busy_q[pick.slot])
  `KSC_ASSERT_IF(StagesDifferentWarps, pick.valid && stage_q.valid, pick.slot != stage_q.slot)
  `KSC_ASSERT_IF(PushWithinDepth, ram_wr_en, depth[pick.slot] < StackPtrW'(Depth))
  `KSC_ASSERT_IF(PopWithinDepth, stage_q.valid && stage_q.pop,
                 32'(stage_q.ptr) < 32'(depth[stage_q.slot]))
  `KSC_ASSERT_IF(WalkBelowTop, stage_q.valid && stage_q.pop && !stage_q.first,
                 32'(stage_q.ptr) + 1 < 32'(depth[stage_q.slot]))
  `KSC_ASSERT_IF(DoneAndRetireTogether, retire_q.valid && retire_q.cause != TRAP_NONE,
                 done_q.valid && !done_q.redirect)
  `KSC_ASSERT_IF(UpdateWithinLaunch, update.valid, (update.active & ~launch[update.slot]) == '0)
  `KSC_ASSERT_IF(UpdateNotExited, update.valid, (update.active & update.exited) == '0)
  `KSC_ASSERT_IF(FlipTaken, stage_q.valid && stage_q.pop,
                 stage_q.flip == flip[stage_q.slot][stage_q.ptr])
  `KSC_ASSERT_IF(NoReadWriteClash, ram_rd_en && ram_wr_en, ram_rd_addr != ram_wr_addr)
  `KSC_ASSERT_IF(ReconvergedMask, update.valid && stage_q.pop && ram_rd_data.kind == ENTRY_RECONV,
                 update.active == (ram_rd_data.mask & ~update.exited))
  `KSC_ASSERT_KNOWN(DoneValidKnown, done_q.valid)
  `KSC_ASSERT_KNOWN(RetireValidKnown, retire_q.valid)
  `KSC_ASSERT_IF(StackReadBack, stack_read_q.valid,
                 !pick.valid && ram_rd_en &&
                 (ram_rd_addr == {stack_read_q.slot[SlotAddrW-1:0], stack_read_q.entry}))
  `KSC_ASSERT_IF(StackCheckAfterRead, stack_check_q.read.valid, !stage_q.valid)
  `KSC_COVER(WalkTaken, walk_valid)
  `KSC_COVER(StackInjectReported, stack_bad)

endmodule
