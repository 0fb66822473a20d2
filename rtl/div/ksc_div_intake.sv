// Divergence intake and rank pick

module ksc_div_intake
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // The active mask of ctrl_in is not needed, the unit keeps its own
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctrl_in_t                 ctrl_in_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  rank_t                    rank_i,
  input  logic                     walk_valid_i,
  input  slot_t                    walk_slot_i,
  input  part_t                    walk_part_i,
  input  logic                     walk_reclaimed_i,
  input  logic      [NumSlots-1:0] bar_done_i,
  input  logic      [NumSlots-1:0] bar_reclaimed_i,
  input  logic                     hold_i,
  output logic                     bar_take_o,
  output slot_t                    bar_take_slot_o,
  output div_pick_t                pick_o,
  output div_cmd_t                 cmd_o
);

  `include "ksc_assert.svh"

  localparam int unsigned CmdW = $bits(div_cmd_t);
  localparam int unsigned StoreW = CmdW - PartW - WinTagW;
  localparam int unsigned SlotAddrW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountW = $clog2(Slots + 1);

  // Command store, whose partition field is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  div_cmd_t in_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [StoreW-1:0] store_data;
  win_t store_win;
  logic store_rd_en;
  slot_t store_rd_slot;

  always_comb begin
    in_cmd.part = ctrl_in_i.meta.part;
    in_cmd.seq = ctrl_in_i.meta.seq;
    in_cmd.pc = ctrl_in_i.meta.pc;
    in_cmd.reclaimed = ctrl_in_i.meta.reclaimed;
    in_cmd.win = ctrl_in_i.meta.win;
    in_cmd.trap = ctrl_in_i.meta.trap;
    in_cmd.opcode = ctrl_in_i.opcode;
    in_cmd.imm = ctrl_in_i.imm;
    in_cmd.exec = ctrl_in_i.exec;
  end

  // Hold each warp's one control instruction at the warp's own address. Leave out the partition,
  // the first field, which the queue gives, and keep the issue window, the second, in a store of
  // its own, so each store stays within the flop array limit.
  ksc_ram_1r1w #(
    .Width(StoreW),
    .Depth(Slots)
  ) u_store (
    .clk_i    (clk_i),
    .rd_en_i  (store_rd_en),
    .rd_addr_i(store_rd_slot[SlotAddrW-1:0]),
    .rd_data_o(store_data),
    .wr_en_i  (ctrl_in_i.valid),
    .wr_addr_i(ctrl_in_i.meta.slot[SlotAddrW-1:0]),
    .wr_data_i(in_cmd[StoreW-1:0]),
    .wr_mask_i('1)
  );

  ksc_ram_1r1w #(
    .Width(WinTagW),
    .Depth(Slots)
  ) u_win_store (
    .clk_i    (clk_i),
    .rd_en_i  (store_rd_en),
    .rd_addr_i(store_rd_slot[SlotAddrW-1:0]),
    .rd_data_o(store_win),
    .wr_en_i  (ctrl_in_i.valid),
    .wr_addr_i(ctrl_in_i.meta.slot[SlotAddrW-1:0]),
    .wr_data_i(in_cmd.win),
    .wr_mask_i('1)
  );

  // Partition queues
  logic [NumParts-1:0] head_valid;
  div_ticket_t [NumParts-1:0] head;
  logic [NumParts-1:0] pop;
  logic [NumParts-1:0][CountW-1:0] count;

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    div_ticket_t walk_ticket;
    div_ticket_t in_ticket;

    assign walk_ticket.slot = walk_slot_i;
    assign walk_ticket.reclaimed = walk_reclaimed_i;
    assign in_ticket.slot = ctrl_in_i.meta.slot;
    assign in_ticket.reclaimed = ctrl_in_i.meta.reclaimed;

    ksc_div_queue #(
      .Depth(Slots)
    ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .older_valid_i(walk_valid_i && (walk_part_i == PartW'(p))),
      .older_i      (walk_ticket),
      .newer_valid_i(ctrl_in_i.valid && (ctrl_in_i.meta.part == PartW'(p))),
      .newer_i      (in_ticket),
      .head_valid_o (head_valid[p]),
      .head_o       (head[p]),
      .pop_i        (pop[p]),
      .count_o      (count[p])
    );
  end

  // Rank the queue heads, in-budget first, then by partition rank
  logic [NumParts-1:0][PartW:0] key;
  logic [NumParts-1:0] win;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      key[p] = rank_key(rank_i, PartW'(p), head[p].reclaimed);
    end
    for (int p = 0; p < NumParts; p++) begin
      win[p] = head_valid[p];
      for (int q = 0; q < NumParts; q++) begin
        if (q != p && head_valid[q] && ((key[q] > key[p]) || ((key[q] == key[p]) && (q < p)))) begin
          win[p] = 1'b0;
        end
      end
    end
  end

  // Find the lowest warp with a barrier completion due, of each class
  logic  [NumSlots-1:0] bar_due_high;
  logic  [NumSlots-1:0] bar_due_low;
  logic  bar_high, bar_low;
  slot_t bar_high_slot, bar_low_slot;

  assign bar_due_high = bar_done_i & ~bar_reclaimed_i;
  assign bar_due_low  = bar_done_i & bar_reclaimed_i;

  always_comb begin
    bar_high      = 1'b0;
    bar_low       = 1'b0;
    bar_high_slot = '0;
    bar_low_slot  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (bar_due_high[s]) begin
        bar_high      = 1'b1;
        bar_high_slot = slot_t'(s);
      end
      if (bar_due_low[s]) begin
        bar_low      = 1'b1;
        bar_low_slot = slot_t'(s);
      end
    end
  end

  // Order the work of a cycle: in-budget barrier completions, the winning queue when its head is
  // in budget, reclaimed barrier completions, then a reclaimed head. Nothing is picked while the
  // stack read port is wanted in the next cycle.
  logic queue_any;
  logic queue_high;
  logic bar_take;
  slot_t bar_slot;

  always_comb begin
    queue_any  = 1'b0;
    queue_high = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      queue_any  |= win[p];
      queue_high |= win[p] && !head[p].reclaimed;
    end
    bar_take = !hold_i && (bar_high || (bar_low && !queue_high));
    bar_slot = bar_high ? bar_high_slot : bar_low_slot;
  end

  div_pick_t pick_d;
  div_pick_t pick_q;
  part_t pick_part_d, pick_part_q;

  always_comb begin
    pick_d = '0;
    pick_part_d = '0;
    pop = '0;
    store_rd_en = 1'b0;
    store_rd_slot = '0;
    if (bar_take) begin
      pick_d.valid = 1'b1;
      pick_d.bar_done = 1'b1;
      pick_d.slot = bar_slot;
    end else if (!hold_i) begin
      for (int p = 0; p < NumParts; p++) begin
        if (win[p]) begin
          pick_d.valid = 1'b1;
          pick_d.slot = head[p].slot;
          pick_part_d = part_t'(p);
          pop[p] = 1'b1;
        end
      end
      store_rd_en   = pick_d.valid;
      store_rd_slot = pick_d.slot;
    end
  end

  assign bar_take_o = bar_take;
  assign bar_take_slot_o = bar_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      pick_part_q <= '0;
    end else begin
      pick_q <= pick_d;
      pick_part_q <= pick_part_d;
    end
  end

  assign pick_o = pick_q;
  assign cmd_o = {pick_part_q, store_win, store_data};

  // Check the queues never hold more than one ticket per warp
  logic [CountW+1:0] queued;

  always_comb begin
    queued = '0;
    for (int p = 0; p < NumParts; p++) begin
      queued += (CountW + 2)'(count[p]);
    end
  end

  `KSC_ASSERT(QueuedWithinSlots, queued <= (CountW + 2)'(Slots))
  `KSC_ASSERT(OneWinner, $onehot0(win))
  `KSC_ASSERT_IF(WinnerWhenWaiting, head_valid != '0, win != '0)
  `KSC_ASSERT(OnePop, $onehot0(pop))
  `KSC_ASSERT_IF(NothingPickedOnHold, hold_i, !pick_d.valid && (pop == '0) && !bar_take_o)
  `KSC_ASSERT_IF(ReclaimedAfterInBudget, pick_d.valid && (bar_take ? bar_reclaimed_i[bar_slot] :
                                                          head[pick_part_d].reclaimed),
                 !bar_high && !queue_high)
  `KSC_ASSERT_IF(PickWhenWorkWaits, !hold_i && (queue_any || (bar_done_i != '0)), pick_d.valid)
  `KSC_ASSERT_IF(WalkNotWithArrival, walk_valid_i && ctrl_in_i.valid,
                 walk_slot_i != ctrl_in_i.meta.slot)

endmodule
