// Divergence unit

module ksc_divergence
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // The PC of warp_init and the active mask of ctrl_in are not needed, the unit keeps its own mask
  /* verilator lint_off UNUSEDSIGNAL */
  input  warp_init_t                  warp_init_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  slot_info_t   [NumSlots-1:0] slot_info_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctrl_in_t                    ctrl_in_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output ctrl_done_t                  ctrl_done_o,
  output retire_t                     retire_o,
  output mask_t        [NumSlots-1:0] active_mask_o,
  output logic         [NumSlots-1:0] warp_exited_o,
  output bar_arrive_t                 bar_arrive_o,
  input  logic         [NumSlots-1:0] bar_release_i,
  input  mask_inject_t                mask_inject_i,
  input  logic         [NumParts-1:0] part_flush_i,
  output fault_evt_t                  fault_o
);

  `include "ksc_assert.svh"

  localparam int unsigned EntryIdxW = 4;
  localparam int unsigned StackAddrW = SlotW + EntryIdxW;
  localparam int unsigned StackEntries = NumSlots * StackDepth;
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

  // Control instruction waiting in the queue
  typedef struct packed {
    slot_t           slot;
    part_t           part;
    logic [SeqW-1:0] seq;
    logic [PcW-1:0]  pc;
    logic            reclaimed;
    trap_cause_e     trap;
    opcode_e         opcode;
    logic [ImmW-1:0] imm;
    mask_t           exec;
  } cmd_t;

  typedef enum logic {
    ST_IDLE = 1'b0,
    ST_POP  = 1'b1
  } state_e;

  // ------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------

  // Per-warp masks, each with its parity bit
  mask_t [NumSlots-1:0] active_q, active_d;
  mask_t [NumSlots-1:0] launch_q, launch_d;
  mask_t [NumSlots-1:0] exited_q, exited_d;
  logic [NumSlots-1:0] active_par_q, active_par_d;
  logic [NumSlots-1:0] launch_par_q, launch_par_d;
  logic [NumSlots-1:0] exited_par_q, exited_par_d;
  logic [NumSlots-1:0][StackPtrW-1:0] depth_q, depth_d;
  part_t [NumSlots-1:0] part_q, part_d;
  logic [NumSlots-1:0] launched_q, launched_d;
  logic [NumSlots-1:0] reported_q, reported_d;
  logic [NumSlots-1:0] bar_wait_q, bar_wait_d;
  logic [NumSlots-1:0] release_q, release_d;
  logic [NumSlots-1:0][StackDepth-1:0] flip_q, flip_d;
  logic [NumSlots-1:0] exited_all_q;

  state_e state_q, state_d;
  cmd_t cur_q, cur_d;
  logic [EntryIdxW-1:0] ptr_q, ptr_d;
  logic first_q, first_d;
  mask_t arrive_q, arrive_d;
  mask_t new_exited_q, new_exited_d;

  ctrl_done_t done_q, done_d;
  retire_t retire_q, retire_d;
  bar_arrive_t bar_arrive_q, bar_arrive_d;
  fault_evt_t fault_q, fault_d;

  // Queue
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  cmd_t queue_cmd;
  cmd_t in_cmd;
  logic [SlotW:0] queue_count;

  // Stack RAM ports
  logic ram_rd_en;
  logic [StackAddrW-1:0] ram_rd_addr;
  entry_t ram_rd_data;
  logic ram_wr_en;
  logic [StackAddrW-1:0] ram_wr_addr;
  entry_t ram_wr_data;

  // Update requests from the execution step
  logic upd_en;
  slot_t upd_slot;
  mask_t upd_active;
  mask_t upd_exited;
  logic [StackPtrW-1:0] upd_depth;
  logic fsm_fault;
  fault_class_e fsm_fault_class;
  part_t fsm_fault_part;

  // ------------------------------------------------------------------
  // Command queue
  // ------------------------------------------------------------------

  // Hold one control instruction per warp at most, so a queue of one entry per slot never fills
  always_comb begin
    in_cmd.slot = ctrl_in_i.meta.slot;
    in_cmd.part = ctrl_in_i.meta.part;
    in_cmd.seq = ctrl_in_i.meta.seq;
    in_cmd.pc = ctrl_in_i.meta.pc;
    in_cmd.reclaimed = ctrl_in_i.meta.reclaimed;
    in_cmd.trap = ctrl_in_i.meta.trap;
    in_cmd.opcode = ctrl_in_i.opcode;
    in_cmd.imm = ctrl_in_i.imm;
    in_cmd.exec = ctrl_in_i.exec;
  end

  ksc_fifo #(
    .Depth (NumSlots),
    .data_t(cmd_t)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(ctrl_in_i.valid),
    .push_ready_o(queue_ready),
    .push_data_i (in_cmd),
    .pop_valid_o (queue_valid),
    .pop_ready_i (queue_pop),
    .pop_data_o  (queue_cmd),
    .count_o     (queue_count)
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
  // Execution
  // ------------------------------------------------------------------

  // Outcome of one control instruction
  typedef struct packed {
    logic           valid;
    trap_cause_e    cause;
    logic           send_done;
    logic           redirect;
    logic [PcW-1:0] pc;
  } outcome_t;

  function automatic outcome_t finish(input trap_cause_e cause, input logic send_done,
                                      input logic redirect, input logic [PcW-1:0] pc);
    outcome_t outcome;
    outcome.valid = 1'b1;
    outcome.cause = cause;
    outcome.send_done = send_done;
    outcome.redirect = redirect;
    outcome.pc = pc;
    return outcome;
  endfunction

  always_comb begin
    cmd_t cmd;
    mask_t act;
    mask_t launch;
    mask_t exited;
    mask_t exec;
    mask_t rest;
    logic [StackPtrW-1:0] depth;
    logic [PcW-1:0] next_pc;
    logic [PcW-1:0] entry_pc;
    logic entry_par_bad;
    logic subset_bad;
    mask_t remain;
    outcome_t outcome;

    state_d = state_q;
    cur_d = cur_q;
    ptr_d = ptr_q;
    first_d = first_q;
    arrive_d = arrive_q;
    new_exited_d = new_exited_q;
    done_d = '0;
    retire_d = '0;
    bar_arrive_d = '0;
    queue_pop = 1'b0;
    ram_rd_en = 1'b0;
    ram_rd_addr = '0;
    ram_wr_en = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    upd_en = 1'b0;
    upd_slot = '0;
    upd_active = '0;
    upd_exited = '0;
    upd_depth = '0;
    fsm_fault = 1'b0;
    fsm_fault_class = FAULT_NONE;
    fsm_fault_part = '0;
    release_d = release_q;

    cmd = (state_q == ST_POP) ? cur_q : queue_cmd;
    act = active_q[cmd.slot];
    launch = launch_q[cmd.slot];
    exited = exited_q[cmd.slot];
    depth = depth_q[cmd.slot];
    exec = cmd.exec;
    rest = act & ~exec;
    next_pc = cmd.pc + InstStep;
    entry_pc = {ram_rd_data.pc, 2'b00};
    entry_par_bad = 1'b0;
    subset_bad = 1'b0;
    remain = '0;
    outcome = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (|release_q) begin
          // Release one barrier waiter, lowest slot first
          for (int s = NumSlots - 1; s >= 0; s--) begin
            if (release_q[s]) begin
              done_d.slot = slot_t'(s);
            end
          end
          done_d.valid = 1'b1;
          done_d.redirect = 1'b0;
          release_d[done_d.slot] = 1'b0;
        end else if (queue_valid) begin
          queue_pop  = 1'b1;
          upd_slot   = cmd.slot;
          upd_active = act;
          upd_exited = exited;
          upd_depth  = depth;
          if (part_flush_i[cmd.part]) begin
            outcome = finish(TRAP_KILLED, 1'b1, 1'b0, next_pc);
          end else if (cmd.trap != TRAP_NONE) begin
            outcome = finish(cmd.trap, 1'b1, 1'b0, next_pc);
          end else begin
            unique case (cmd.opcode)
              OP_SSY: begin
                if (depth == StackPtrW'(StackDepth)) begin
                  outcome = finish(TRAP_STACK_OVF, 1'b1, 1'b0, next_pc);
                end else begin
                  ram_wr_en = 1'b1;
                  ram_wr_addr = {cmd.slot, depth[EntryIdxW-1:0]};
                  ram_wr_data = {ENTRY_RECONV, ^act, cmd.imm[PcW-1:2], act};
                  upd_en = 1'b1;
                  upd_depth = depth + 1'b1;
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, next_pc);
                end
              end
              OP_BRA: begin
                if ((exec & ~act) != '0) begin
                  fsm_fault = 1'b1;
                  fsm_fault_class = FAULT_SUBSET;
                  outcome = finish(TRAP_FAULT, 1'b1, 1'b0, next_pc);
                end else if (exec == act) begin
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, cmd.imm);
                end else if (exec == '0) begin
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, next_pc);
                end else if (depth == StackPtrW'(StackDepth)) begin
                  outcome = finish(TRAP_STACK_OVF, 1'b1, 1'b0, next_pc);
                end else begin
                  ram_wr_en = 1'b1;
                  ram_wr_addr = {cmd.slot, depth[EntryIdxW-1:0]};
                  ram_wr_data = {ENTRY_DIV, ^rest, next_pc[PcW-1:2], rest};
                  upd_en = 1'b1;
                  upd_active = exec;
                  upd_depth = depth + 1'b1;
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, cmd.imm);
                end
              end
              OP_EXIT: begin
                if ((exec & ~act) != '0) begin
                  fsm_fault = 1'b1;
                  fsm_fault_class = FAULT_SUBSET;
                  outcome = finish(TRAP_FAULT, 1'b1, 1'b0, next_pc);
                end else if (exec == '0) begin
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, next_pc);
                end else if (rest != '0) begin
                  upd_en = 1'b1;
                  upd_active = rest;
                  upd_exited = exited | exec;
                  outcome = finish(TRAP_NONE, 1'b1, 1'b1, next_pc);
                end else if ((exited | exec) == launch) begin
                  upd_en = 1'b1;
                  upd_active = '0;
                  upd_exited = exited | exec;
                  outcome = finish(TRAP_NONE, 1'b1, 1'b0, next_pc);
                end else if (depth == '0) begin
                  outcome = finish(TRAP_STACK_UNF, 1'b1, 1'b0, next_pc);
                end else begin
                  // Pop as SYNC does, with nothing arriving
                  ram_rd_en = 1'b1;
                  ram_rd_addr = {cmd.slot, EntryIdxW'(depth - 1'b1)};
                  state_d = ST_POP;
                  cur_d = cmd;
                  ptr_d = EntryIdxW'(depth - 1'b1);
                  first_d = 1'b1;
                  arrive_d = '0;
                  new_exited_d = exited | exec;
                end
              end
              OP_SYNC: begin
                if (depth == '0) begin
                  outcome = finish(TRAP_STACK_UNF, 1'b1, 1'b0, next_pc);
                end else begin
                  ram_rd_en = 1'b1;
                  ram_rd_addr = {cmd.slot, EntryIdxW'(depth - 1'b1)};
                  state_d = ST_POP;
                  cur_d = cmd;
                  ptr_d = EntryIdxW'(depth - 1'b1);
                  first_d = 1'b1;
                  arrive_d = act;
                  new_exited_d = exited;
                end
              end
              OP_BAR: begin
                bar_arrive_d.valid = 1'b1;
                bar_arrive_d.slot = cmd.slot;
                outcome = finish(TRAP_NONE, 1'b0, 1'b0, next_pc);
              end
              default: begin
                outcome = finish(TRAP_NONE, 1'b1, 1'b0, next_pc);
              end
            endcase
          end
          fsm_fault_part = cmd.part;
        end
      end

      ST_POP: begin
        // Read the entry below while this one is checked
        ram_rd_en = (ptr_q != '0);
        ram_rd_addr = {cmd.slot, ptr_q - 1'b1};
        upd_slot = cmd.slot;
        upd_active = act;
        upd_exited = exited;
        upd_depth = depth;
        fsm_fault_part = cmd.part;
        entry_par_bad = ((^ram_rd_data.mask) != (ram_rd_data.parity ^ flip_q[cmd.slot][ptr_q]));
        remain = ram_rd_data.mask & ~new_exited_q;

        // Check the restored mask against the arriving one and the launch mask
        subset_bad = (ram_rd_data.mask & ~launch) != '0;
        if (first_q && ram_rd_data.kind == ENTRY_RECONV) begin
          subset_bad |= (arrive_q & ~ram_rd_data.mask) != '0;
        end
        if (first_q && ram_rd_data.kind == ENTRY_DIV) begin
          subset_bad |= (arrive_q & ram_rd_data.mask) != '0;
        end

        if (part_flush_i[cmd.part]) begin
          state_d = ST_IDLE;
          outcome = finish(TRAP_KILLED, 1'b1, 1'b0, next_pc);
        end else if (entry_par_bad || subset_bad) begin
          state_d = ST_IDLE;
          fsm_fault = 1'b1;
          fsm_fault_class = entry_par_bad ? FAULT_MASK_PARITY : FAULT_SUBSET;
          outcome = finish(TRAP_FAULT, 1'b1, 1'b0, next_pc);
        end else if (remain != '0) begin
          state_d = ST_IDLE;
          upd_en = 1'b1;
          upd_active = remain;
          upd_exited = new_exited_q;
          upd_depth = StackPtrW'(ptr_q);
          outcome = finish(TRAP_NONE, 1'b1, 1'b1, entry_pc);
        end else if (ptr_q == '0) begin
          state_d = ST_IDLE;
          outcome = finish(TRAP_STACK_UNF, 1'b1, 1'b0, next_pc);
        end else begin
          ptr_d   = ptr_q - 1'b1;
          first_d = 1'b0;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    // Retire on the control lane and, unless held for a barrier, send ctrl_done
    if (outcome.valid) begin
      retire_d.valid = 1'b1;
      retire_d.part = cmd.part;
      retire_d.slot = cmd.slot;
      retire_d.launch_id = slot_info_i[cmd.slot].launch_id;
      retire_d.seq = cmd.seq;
      retire_d.pc = cmd.pc;
      retire_d.reclaimed = cmd.reclaimed;
      retire_d.cause = outcome.cause;
      done_d.valid = outcome.send_done;
      done_d.slot = cmd.slot;
      done_d.redirect = outcome.redirect;
      done_d.pc = outcome.pc;
    end

    // Turn barrier releases and flushed waiters into pending completions
    for (int s = 0; s < NumSlots; s++) begin
      if (bar_wait_q[s] && (bar_release_i[s] || part_flush_i[part_q[s]])) begin
        release_d[s] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Per-warp state update
  // ------------------------------------------------------------------

  always_comb begin
    active_d = active_q;
    launch_d = launch_q;
    exited_d = exited_q;
    active_par_d = active_par_q;
    launch_par_d = launch_par_q;
    exited_par_d = exited_par_q;
    depth_d = depth_q;
    part_d = part_q;
    launched_d = launched_q;
    reported_d = reported_q;
    flip_d = flip_q;
    bar_wait_d = bar_wait_q;

    // Leave the barrier on release or flush
    for (int s = 0; s < NumSlots; s++) begin
      if (bar_wait_q[s] && (bar_release_i[s] || part_flush_i[part_q[s]])) begin
        bar_wait_d[s] = 1'b0;
      end
    end
    if (bar_arrive_d.valid) begin
      bar_wait_d[bar_arrive_d.slot] = 1'b1;
    end

    // Apply the result of a control instruction
    if (upd_en) begin
      active_d[upd_slot] = upd_active;
      active_par_d[upd_slot] = ^upd_active;
      exited_d[upd_slot] = upd_exited;
      exited_par_d[upd_slot] = ^upd_exited;
      depth_d[upd_slot] = upd_depth;
    end

    // Clear the injected flip of a stack entry that a push rewrites
    if (ram_wr_en) begin
      flip_d[ram_wr_addr[StackAddrW-1:EntryIdxW]][ram_wr_addr[EntryIdxW-1:0]] = 1'b0;
    end

    // Start a launched warp
    if (warp_init_i.valid) begin
      active_d[warp_init_i.slot] = warp_init_i.mask;
      launch_d[warp_init_i.slot] = warp_init_i.mask;
      exited_d[warp_init_i.slot] = '0;
      active_par_d[warp_init_i.slot] = ^warp_init_i.mask;
      launch_par_d[warp_init_i.slot] = ^warp_init_i.mask;
      exited_par_d[warp_init_i.slot] = 1'b0;
      depth_d[warp_init_i.slot] = '0;
      part_d[warp_init_i.slot] = warp_init_i.part;
      launched_d[warp_init_i.slot] = 1'b1;
      reported_d[warp_init_i.slot] = 1'b0;
      flip_d[warp_init_i.slot] = '0;
      bar_wait_d[warp_init_i.slot] = 1'b0;
    end

    // Flip a stored parity bit on request, after every other update
    for (int s = 0; s < NumSlots; s++) begin
      if (mask_inject_i.valid && mask_inject_i.slot == slot_t'(s) && launched_q[s]) begin
        if (mask_inject_i.on_stack) begin
          for (int e = 0; e < StackDepth; e++) begin
            if (mask_inject_i.entry == EntryIdxW'(e)) begin
              flip_d[s][e] = !flip_d[s][e];
            end
          end
        end else begin
          active_par_d[s] = !active_par_d[s];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Fault events
  // ------------------------------------------------------------------

  // Find warps with a new mask parity error
  logic [NumSlots-1:0] parity_bad;
  logic [NumSlots-1:0] report_now;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      parity_bad[s] = launched_q[s] && !reported_q[s] &&
                      (((^active_q[s]) != active_par_q[s]) ||
                       ((^launch_q[s]) != launch_par_q[s]) ||
                       ((^exited_q[s]) != exited_par_q[s]));
    end
  end

  // Report an execution fault first, else the lowest warp with a new parity error
  always_comb begin
    fault_d = '0;
    report_now = '0;
    if (fsm_fault) begin
      fault_d.valid = 1'b1;
      fault_d.part  = fsm_fault_part;
      fault_d.fault = fsm_fault_class;
    end else begin
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (parity_bad[s]) begin
          fault_d.valid = 1'b1;
          fault_d.part = part_q[s];
          fault_d.fault = FAULT_MASK_PARITY;
          report_now = '0;
          report_now[s] = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      launch_q <= '0;
      exited_q <= '0;
      active_par_q <= '0;
      launch_par_q <= '0;
      exited_par_q <= '0;
      depth_q <= '0;
      part_q <= '0;
      launched_q <= '0;
      reported_q <= '0;
      bar_wait_q <= '0;
      release_q <= '0;
      flip_q <= '0;
      exited_all_q <= '0;
      state_q <= ST_IDLE;
      cur_q <= '0;
      ptr_q <= '0;
      first_q <= 1'b0;
      arrive_q <= '0;
      new_exited_q <= '0;
      done_q <= '0;
      retire_q <= '0;
      bar_arrive_q <= '0;
      fault_q <= '0;
    end else begin
      active_q <= active_d;
      launch_q <= launch_d;
      exited_q <= exited_d;
      active_par_q <= active_par_d;
      launch_par_q <= launch_par_d;
      exited_par_q <= exited_par_d;
      depth_q <= depth_d;
      part_q <= part_d;
      launched_q <= launched_d;
      reported_q <= reported_d | report_now;
      bar_wait_q <= bar_wait_d;
      release_q <= warp_init_i.valid ? (release_d & ~(NumSlots'(1) << warp_init_i.slot)) :
                                       release_d;
      flip_q <= flip_d;
      for (int s = 0; s < NumSlots; s++) begin
        exited_all_q[s] <= launched_d[s] && (exited_d[s] == launch_d[s]);
      end
      state_q <= state_d;
      cur_q <= cur_d;
      ptr_q <= ptr_d;
      first_q <= first_d;
      arrive_q <= arrive_d;
      new_exited_q <= new_exited_d;
      done_q <= done_d;
      retire_q <= retire_d;
      bar_arrive_q <= bar_arrive_d;
      fault_q <= fault_d;
    end
  end

  assign ctrl_done_o = done_q;
  assign retire_o = retire_q;
  assign active_mask_o = active_q;
  assign warp_exited_o = exited_all_q;
  assign bar_arrive_o = bar_arrive_q;
  assign fault_o = fault_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_IF(QueueNeverFull, ctrl_in_i.valid, queue_ready)
  `KSC_ASSERT(QueueCountInRange, queue_count <= (SlotW + 1)'(NumSlots))
  `KSC_ASSERT_IF(PushWithinDepth, ram_wr_en,
                 depth_q[ram_wr_addr[StackAddrW-1:EntryIdxW]] < StackPtrW'(StackDepth))
  `KSC_ASSERT(DepthInRange, depth_q[cur_q.slot] <= StackPtrW'(StackDepth))
  `KSC_ASSERT_IF(DoneAndRetireTogether, retire_q.valid && retire_q.cause != TRAP_NONE,
                 done_q.valid && !done_q.redirect)
  `KSC_ASSERT_IF(ActiveWithinLaunch, upd_en, (upd_active & ~launch_q[upd_slot]) == '0)
  `KSC_ASSERT_IF(ActiveNotExited, upd_en, (upd_active & upd_exited) == '0)
  `KSC_ASSERT_IF(NoReadWriteClash, ram_rd_en && ram_wr_en, ram_rd_addr != ram_wr_addr)
  `KSC_ASSERT_KNOWN(DoneValidKnown, done_q.valid)
  `KSC_ASSERT_KNOWN(RetireValidKnown, retire_q.valid)

endmodule
