// Memory load-data buffer and load-write sender

`include "ksc_assert.svh"

module ksc_mem_ldbuf
  import ksc_pkg::*;
#(
    parameter int unsigned Tags = NumMemTags
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  rank_t                                rank_i,
    input  logic       [NumParts-1:0]            part_flush_i,
    input  logic                                 buf_wr_valid_i,
    input  logic       [ MemTagW-1:0]            buf_wr_tag_i,
    input  mask_t                                buf_wr_mask_i,
    input  warp_data_t                           buf_wr_data_i,
    output logic                                 release_valid_o,
    output logic       [ MemTagW-1:0]            release_tag_o,
    input  logic       [    Tags-1:0]            tag_buffered_i,
    input  logic       [    Tags-1:0]            tag_waiting_i,
    input  part_t      [    Tags-1:0]            tag_part_i,
    input  slot_t      [    Tags-1:0]            tag_slot_i,
    input  logic       [    Tags-1:0][ TrkW-1:0] tag_entry_i,
    input  logic       [    Tags-1:0][BankW-1:0] tag_bank_i,
    input  logic       [    Tags-1:0][ RowW-1:0] tag_row_i,
    input  logic       [    Tags-1:0]            tag_reclaimed_i,
    output ld_wr_t                               ld_wr_o,
    input  logic       [NumBanks-1:0]            ld_wr_free_i,
    input  logic       [NumBanks-1:0]            ld_wr_reclaim_free_i,
    output ld_lend_t   [NumBanks-1:0]            ld_lend_o,
    output logic       [2*NumBanks-1:0]            ld_done_valid_o,
    output slot_t      [2*NumBanks-1:0]            ld_done_slot_o,
    output logic       [2*NumBanks-1:0][ TrkW-1:0] ld_done_entry_o,
    output logic       [2*NumBanks-1:0][DataW-1:0] ld_done_sig_o,
    output logic       [NumParts-1:0]            part_busy_o
);

  localparam int unsigned TagW = (Tags > 1) ? $clog2(Tags) : 1;
  localparam int unsigned NumClass = 2 * NumParts;
  localparam int unsigned ClassW = PartW + 1;
  localparam int unsigned BufW = WarpSize * DataW + WarpSize;
  // The wrapper builds only whole 128-word macros, so the buffer is made that deep and the tags
  // use its lower half.
  localparam int unsigned BufDepth = 2 * Tags;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned RecordW = (LdWrSlots > 1) ? $clog2(LdWrSlots) : 1;

  function automatic logic [DataW-1:0] rotate_left(input logic [DataW-1:0] value,
                                                   input logic [LaneW-1:0] amount);
    return DataW'({value, value} >> (DataW - int'(amount)));
  endfunction

  // Rank by the rank of the cycle before, as the other arbiters of the pipe do
  rank_t rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      rank_q <= rank_i;
    end
  end

  // Pick from the flush of the cycle before, because the flush arrives late. A load picked in the
  // first cycle of a flush is dropped in the next cycle instead of sent. The search reads the copy
  // of each tag below, and flush_q remains for the check of that copy.
  logic [NumParts-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      flush_q <= part_flush_i;
    end
  end

  // Places per bank in the writeback arbiter: ordinary places for in-budget loads and one reclaim
  // place for loads whose own class is reclaimed. A load picked in the cycle before takes its place
  // only now, so while it is on its way every bank keeps one place of its kind back for it, which
  // keeps the picked load's bank off the search. Each tag keeps its own registered copy of whether
  // its bank has a place of its kind for it, loaded from the next place count of the bank the tag
  // had in the cycle before and from whether a load of its kind is picked now, so the search starts
  // without a bank select.
  logic [NumBanks-1:0][LdWrSlotW-1:0] places_q, places_d;
  logic [NumBanks-1:0] reclaim_place_q, reclaim_place_d;
  logic [Tags-1:0] tag_place_q;
  logic pick_q;
  logic pick_dead_q;
  logic pick_reclaimed_q;
  logic [TagW-1:0] pick_tag_q;
  logic [Tags-1:0] pick_hot_q;

  // Keep a copy of the flush of each tag's partition and of whether its class is the best, taken
  // from the part and class the tag had in the cycle before. A tag keeps them from its take until
  // it is free, and it is buffered only several cycles after its take, so the copy of every
  // buffered tag is current and the search does not wait for a select by partition or class.
  logic [Tags-1:0] tag_flush;
  logic [Tags-1:0] tag_flush_q;
  logic [Tags-1:0] tag_best_q;

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      tag_flush[t] = part_flush_i[tag_part_i[t]];
    end
  end

  // Keep the own reclaimed bit of each tag as well, which splits the search by kind
  logic [Tags-1:0] tag_own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_flush_q <= '0;
      tag_own_q <= '0;
    end else begin
      tag_flush_q <= tag_flush;
      tag_own_q <= tag_reclaimed_i;
    end
  end

  // Keep the buffered flag of each tag in a register of this buffer, set by the write of its data and
  // cleared by its release, because the search has no time left for the flags of the table. The copy
  // equals tag_buffered_i in every cycle.
  logic [Tags-1:0] buffered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if (buf_wr_valid_i && (buf_wr_tag_i == MemTagW'(t))) begin
          buffered_q[t] <= 1'b1;
        end else if (release_valid_o && (release_tag_o == MemTagW'(t))) begin
          buffered_q[t] <= 1'b0;
        end
      end
    end
  end

  // Sort the buffered loads into dead ones and ones whose bank has a place, by class and by their
  // own reclaimed bit
  logic [Tags-1:0] dead;
  logic [Tags-1:0] ready;
  logic [Tags-1:0] budget_ready;
  logic [Tags-1:0] reclaim_ready;
  logic [Tags-1:0][ClassW-1:0] tag_class;
  logic [NumClass-1:0] class_any;

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      logic waiting;
      waiting = buffered_q[t] && !pick_hot_q[t];
      dead[t] = waiting && tag_flush_q[t];
      ready[t] = waiting && !tag_flush_q[t] && tag_place_q[t];
      tag_class[t] = {tag_part_i[t], tag_reclaimed_i[t]};
    end
    budget_ready  = ready & ~tag_own_q;
    reclaim_ready = ready & tag_own_q;
    for (int c = 0; c < NumClass; c++) begin
      logic [Tags-1:0] member;
      for (int t = 0; t < Tags; t++) begin
        member[t] = ready[t] && (tag_class[t] == ClassW'(c));
      end
      class_any[c] = |member;
    end
  end

  // Order the classes by the registered rank, beside the search for loads
  logic [NumClass-1:0][NumClass-1:0] class_beats;

  always_comb begin
    for (int c = 0; c < NumClass; c++) begin
      for (int d = 0; d < NumClass; d++) begin
        class_beats[c][d] = (rank_key(rank_q, part_t'(c >> 1), c[0]) >
                             rank_key(rank_q, part_t'(d >> 1), d[0])) ||
            ((rank_key(rank_q, part_t'(c >> 1), c[0]) == rank_key(rank_q, part_t'(d >> 1), d[0])) &&
             (c < d));
      end
    end
  end

  // Take, among the in-budget classes and among the reclaimed classes apart, the class that no
  // other ready class of its kind beats, for the pick of the next cycle, because the search for a
  // tag cannot wait for the class. Hold the class of each kind through cycles without a ready load
  // of that kind, because a bank with one place left is searched only every other cycle. Clearing
  // it in the cycles between would send every pick to the lowest ready tag and starve the higher
  // tags. Reclaimed loads therefore never change the class that in-budget loads are served by.
  logic [NumClass-1:0] class_best;
  logic [NumClass-1:0] class_best_d;
  logic [NumClass-1:0] class_best_q;
  logic [1:0] kind_any;

  always_comb begin
    kind_any = '0;
    for (int c = 0; c < NumClass; c++) begin
      kind_any[c%2] |= class_any[c];
    end
    for (int c = 0; c < NumClass; c++) begin
      class_best[c] = class_any[c];
      for (int d = 0; d < NumClass; d++) begin
        if ((d != c) && (d % 2 == c % 2) && class_any[d] && class_beats[d][c]) begin
          class_best[c] = 1'b0;
        end
      end
      class_best_d[c] = class_best[c] || (class_best_q[c] && !kind_any[c%2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_best_q <= '0;
      tag_best_q   <= '0;
    end else begin
      class_best_q <= class_best_d;
      for (int t = 0; t < Tags; t++) begin
        tag_best_q[t] <= class_best_d[{tag_part_i[t], tag_reclaimed_i[t]}];
      end
    end
  end

  // Serve the in-budget tags of the best class round robin: the first at or after the pointer,
  // else the first. When that class has no ready load left, take the first ready in-budget load of
  // any class. Drop dead in-budget loads first. Reclaimed loads are dropped or sent only in a cycle
  // without any of these, their best class lowest tag first, else the first ready one. The results
  // of the searches are kept as nets, so that the copies of the read select below stay small.
  logic [Tags-1:0] send_req;
  logic [Tags-1:0] rr_mask_q;
  (* keep *) logic above_any;
  (* keep *) logic [TagW-1:0] above_tag;
  (* keep *) logic first_any;
  (* keep *) logic [TagW-1:0] first_tag;
  (* keep *) logic other_any;
  (* keep *) logic [TagW-1:0] other_tag;
  (* keep *) logic budget_drop_any;
  logic [TagW-1:0] budget_drop_tag;
  (* keep *) logic reclaim_first_any;
  (* keep *) logic [TagW-1:0] reclaim_first_tag;
  (* keep *) logic reclaim_other_any;
  (* keep *) logic [TagW-1:0] reclaim_other_tag;
  (* keep *) logic reclaim_drop_any;
  logic [TagW-1:0] reclaim_drop_tag;
  logic [Tags-1:0] above_hot;
  logic [Tags-1:0] first_hot;
  logic [Tags-1:0] other_hot;
  logic [Tags-1:0] budget_drop_hot;
  logic [Tags-1:0] reclaim_first_hot;
  logic [Tags-1:0] reclaim_other_hot;
  logic [Tags-1:0] reclaim_drop_hot;
  logic drop_valid;
  logic [TagW-1:0] drop_tag;
  logic send_valid;
  logic send_budget;
  logic send_reclaim;
  logic drop_reclaim;
  logic [TagW-1:0] send_tag;

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      send_req[t] = ready[t] && tag_best_q[t];
    end
  end

  ksc_mem_first #(
      .N(Tags)
  ) u_first_above (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(send_req & ~tag_own_q & rr_mask_q),
      .any_o (above_any),
      .idx_o (above_tag),
      .hot_o (above_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_send (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(send_req & ~tag_own_q),
      .any_o (first_any),
      .idx_o (first_tag),
      .hot_o (first_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_other (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(budget_ready),
      .any_o (other_any),
      .idx_o (other_tag),
      .hot_o (other_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_dead (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(dead & ~tag_own_q),
      .any_o (budget_drop_any),
      .idx_o (budget_drop_tag),
      .hot_o (budget_drop_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_reclaim (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(send_req & tag_own_q),
      .any_o (reclaim_first_any),
      .idx_o (reclaim_first_tag),
      .hot_o (reclaim_first_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_reclaim_other (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(reclaim_ready),
      .any_o (reclaim_other_any),
      .idx_o (reclaim_other_tag),
      .hot_o (reclaim_other_hot)
  );

  ksc_mem_first #(
      .N(Tags)
  ) u_first_reclaim_dead (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bits_i(dead & tag_own_q),
      .any_o (reclaim_drop_any),
      .idx_o (reclaim_drop_tag),
      .hot_o (reclaim_drop_hot)
  );

  assign send_budget = other_any && !budget_drop_any;
  assign drop_reclaim = reclaim_drop_any && !budget_drop_any && !other_any;
  assign send_reclaim = reclaim_other_any && !budget_drop_any && !other_any && !reclaim_drop_any;
  assign send_valid = send_budget || send_reclaim;
  assign drop_valid = budget_drop_any || drop_reclaim;
  assign drop_tag = budget_drop_any ? budget_drop_tag : reclaim_drop_tag;

  // Move the pointer past a sent in-budget tag one cycle late, from the pick register, to keep the
  // comparison off the search. The picked tag is out of the search in that cycle anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_mask_q <= '1;
    end else if (pick_q && !pick_dead_q && !pick_reclaimed_q) begin
      for (int t = 0; t < Tags; t++) begin
        rr_mask_q[t] <= (t > int'(pick_tag_q));
      end
    end
  end

  // Select the tag to read by one bit per search, formed from the any bits alone. The first ready
  // tag above the pointer lies among the first of the best class, and that among all ready
  // in-budget tags, so at most one bit is set. The tag differs from the picked one only in cycles
  // that read nothing. Each slice of the buffer and the pick register read a copy of their own,
  // because one gate driving the read address of all 17 macros was too slow.
  localparam int unsigned Slices = 4;

  (* dont_touch *) logic [Slices:0][TagW-1:0] read_tag;
  (* dont_touch *) logic [Slices-1:0] read_valid;

  always_comb begin
    for (int c = 0; c <= Slices; c++) begin
      read_tag[c] = ({TagW{above_any}} & above_tag) |
                    ({TagW{first_any && !above_any}} & first_tag) |
                    ({TagW{other_any && !first_any}} & other_tag) |
                    ({TagW{!other_any && reclaim_first_any}} & reclaim_first_tag) |
                    ({TagW{!other_any && !reclaim_first_any}} & reclaim_other_tag);
    end
    for (int c = 0; c < Slices; c++) begin
      read_valid[c] = !budget_drop_any && (other_any || (reclaim_other_any && !reclaim_drop_any));
    end
  end

  assign send_tag = read_tag[Slices];

  // Free the tag in the cycle after its data left the buffer or was dropped. It stays buffered in
  // the table until then and is kept out of the search by the pick register.
  assign release_valid_o = pick_q;
  assign release_tag_o   = MemTagW'(pick_tag_q);

  // Read the picked load in slices of eight lanes, the lane mask in the last slice
  localparam int unsigned SliceW = (WarpSize / Slices) * DataW;
  logic [BufW-1:0] buf_wr;
  logic [BufW-1:0] buf_rd;
  logic [BankW-1:0] pick_bank;
  logic [RowW-1:0] pick_row;
  part_t pick_part;
  slot_t pick_slot;
  logic [TrkW-1:0] pick_entry;
  logic pick_reclaimed;

  assign buf_wr = {buf_wr_mask_i, buf_wr_data_i};

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    localparam int unsigned Low = s * SliceW;
    localparam int unsigned Width = (s == Slices - 1) ? (BufW - Low) : SliceW;

    ksc_ram_1r1w #(
        .Width(Width),
        .Depth(BufDepth)
    ) u_buffer (
        .clk_i    (clk_i),
        .rd_en_i  (read_valid[s]),
        .rd_addr_i(BufAddrW'(read_tag[s])),
        .rd_data_o(buf_rd[Low+:Width]),
        .wr_en_i  (buf_wr_valid_i),
        .wr_addr_i(BufAddrW'(buf_wr_tag_i)),
        .wr_data_i(buf_wr[Low+:Width]),
        .wr_mask_i({Width{1'b1}})
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
      pick_dead_q <= 1'b0;
      pick_reclaimed_q <= 1'b0;
    end else begin
      pick_q <= send_valid || drop_valid;
      pick_dead_q <= drop_valid;
      pick_reclaimed_q <= send_reclaim || drop_reclaim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_valid || drop_valid) begin
      pick_tag_q <= drop_valid ? drop_tag : send_tag;
    end
  end

  // Keep the picked tag as one bit per tag as well, so the search leaves it out without a decode
  // of the pick register at its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_hot_q <= '0;
    end else if (budget_drop_any) begin
      pick_hot_q <= budget_drop_hot;
    end else if (other_any) begin
      pick_hot_q <= above_any ? above_hot : (first_any ? first_hot : other_hot);
    end else if (reclaim_drop_any) begin
      pick_hot_q <= reclaim_drop_hot;
    end else begin
      pick_hot_q <= reclaim_first_any ? reclaim_first_hot : reclaim_other_hot;
    end
  end

  // Look the picked tag up in the cycle after, while the table still holds it as buffered
  assign pick_bank = tag_bank_i[pick_tag_q];
  assign pick_row = tag_row_i[pick_tag_q];
  assign pick_part = tag_part_i[pick_tag_q];
  assign pick_slot = tag_slot_i[pick_tag_q];
  assign pick_entry = tag_entry_i[pick_tag_q];
  assign pick_reclaimed = tag_reclaimed_i[pick_tag_q];

  // Send the load unless its partition was flushed meanwhile, and sign its lanes. The flush is
  // found through the one-hot pick, which is shorter than a select by the picked tag's partition.
  mask_t pick_mask;
  warp_data_t pick_data;
  logic pick_send;
  logic [DataW-1:0] pick_sig;

  assign pick_mask = buf_rd[BufW-1-:WarpSize];
  assign pick_data = buf_rd[WarpSize*DataW-1:0];
  assign pick_send = pick_q && !pick_dead_q && !(|(pick_hot_q & tag_flush));

  always_comb begin
    pick_sig = '0;
    for (int l = 0; l < WarpSize; l++) begin
      if (pick_mask[l]) begin
        pick_sig ^= rotate_left(pick_data[l], LaneW'(l));
      end
    end
  end

  // Lend each bank the best rank of the in-budget loads still waiting for it. A reclaimed class is
  // never lent, so reclaimed loads never change the rank at which a bank is won.
  ld_lend_t [NumBanks-1:0] lend_q, lend_d;

  always_comb begin
    for (int k = 0; k < NumBanks; k++) begin
      logic [NumClass-1:0] want;
      for (int c = 0; c < NumClass; c++) begin
        logic [Tags-1:0] member;
        for (int t = 0; t < Tags; t++) begin
          member[t] = (tag_buffered_i[t] || tag_waiting_i[t]) && (tag_bank_i[t] == BankW'(k)) &&
                      (tag_class[t] == ClassW'(c)) && !tag_reclaimed_i[t];
        end
        want[c] = |member;
      end
      lend_d[k] = '0;
      for (int c = 0; c < NumClass; c++) begin
        logic best;
        best = want[c];
        for (int d = 0; d < NumClass; d++) begin
          if ((d != c) && want[d] && class_beats[d][c]) begin
            best = 1'b0;
          end
        end
        if (best) begin
          lend_d[k].valid = 1'b1;
          lend_d[k].part = part_t'(c >> 1);
          lend_d[k].reclaimed = c[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_q <= '0;
    end else begin
      lend_q <= lend_d;
    end
  end

  assign ld_lend_o = lend_q;

  // Present the load write for one cycle. An in-budget load goes at the better of its own rank and
  // the lent one, a reclaimed load at its own rank toward the bank's reclaim place.
  ld_wr_t ld_wr_q;
  ld_lend_t pick_lend;
  logic pick_lend_better;
  logic pick_send_budget;
  logic pick_send_reclaim;

  assign pick_lend = lend_q[pick_bank];
  assign pick_lend_better = !pick_reclaimed_q && pick_lend.valid && (rank_key(
      rank_q, pick_lend.part, pick_lend.reclaimed
  ) > rank_key(
      rank_q, pick_part, pick_reclaimed
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_wr_q <= '0;
    end else begin
      ld_wr_q.valid <= pick_send;
      if (pick_send) begin
        ld_wr_q.bank <= pick_bank;
        ld_wr_q.row <= pick_row;
        ld_wr_q.mask <= pick_mask;
        ld_wr_q.data <= pick_data;
        ld_wr_q.owner <= pick_part;
        ld_wr_q.part <= pick_lend_better ? pick_lend.part : pick_part;
        ld_wr_q.reclaimed <= pick_lend_better ? pick_lend.reclaimed : pick_reclaimed;
        ld_wr_q.own_reclaimed <= pick_reclaimed_q;
      end
    end
  end

  assign ld_wr_o = ld_wr_q;
  assign pick_send_budget = pick_send && !pick_reclaimed_q;
  assign pick_send_reclaim = pick_send && pick_reclaimed_q;

  // Keep a record of the writes sent to each bank, in the order their places come back
  logic [NumBanks-1:0][LdWrSlots-1:0] rec_used_q;
  logic [NumBanks-1:0][RecordW-1:0] rec_head_q, rec_tail_q;
  part_t [NumBanks-1:0][LdWrSlots-1:0] rec_part_q;
  slot_t [NumBanks-1:0][LdWrSlots-1:0] rec_slot_q;
  logic [NumBanks-1:0][LdWrSlots-1:0][TrkW-1:0] rec_entry_q;
  logic [NumBanks-1:0][LdWrSlots-1:0][DataW-1:0] rec_sig_q;

  function automatic logic [RecordW-1:0] next_record(input logic [RecordW-1:0] index);
    return (index == RecordW'(LdWrSlots - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_used_q <= '0;
      rec_head_q <= '0;
      rec_tail_q <= '0;
      rec_part_q <= '0;
    end else begin
      for (int k = 0; k < NumBanks; k++) begin
        if (ld_wr_free_i[k]) begin
          rec_used_q[k][rec_head_q[k]] <= 1'b0;
          rec_head_q[k] <= next_record(rec_head_q[k]);
        end
        if (pick_send_budget && (pick_bank == BankW'(k))) begin
          rec_used_q[k][rec_tail_q[k]] <= 1'b1;
          rec_part_q[k][rec_tail_q[k]] <= pick_part;
          rec_tail_q[k] <= next_record(rec_tail_q[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_send_budget) begin
      rec_slot_q[pick_bank][rec_tail_q[pick_bank]]  <= pick_slot;
      rec_entry_q[pick_bank][rec_tail_q[pick_bank]] <= pick_entry;
      rec_sig_q[pick_bank][rec_tail_q[pick_bank]]   <= pick_sig;
    end
  end

  // Keep a record of the write sent to each bank's reclaim place
  logic [NumBanks-1:0] reclaim_rec_used_q;
  part_t [NumBanks-1:0] reclaim_rec_part_q;
  slot_t [NumBanks-1:0] reclaim_rec_slot_q;
  logic [NumBanks-1:0][TrkW-1:0] reclaim_rec_entry_q;
  logic [NumBanks-1:0][DataW-1:0] reclaim_rec_sig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reclaim_rec_used_q <= '0;
      reclaim_rec_part_q <= '0;
    end else begin
      for (int k = 0; k < NumBanks; k++) begin
        if (ld_wr_reclaim_free_i[k]) begin
          reclaim_rec_used_q[k] <= 1'b0;
        end
        if (pick_send_reclaim && (pick_bank == BankW'(k))) begin
          reclaim_rec_used_q[k] <= 1'b1;
          reclaim_rec_part_q[k] <= pick_part;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_send_reclaim) begin
      reclaim_rec_slot_q[pick_bank]  <= pick_slot;
      reclaim_rec_entry_q[pick_bank] <= pick_entry;
      reclaim_rec_sig_q[pick_bank]   <= pick_sig;
    end
  end

  // Count a line done when its place comes back, the reclaim places on the upper ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_done_valid_o <= '0;
      ld_done_slot_o  <= '0;
      ld_done_entry_o <= '0;
      ld_done_sig_o   <= '0;
    end else begin
      for (int k = 0; k < NumBanks; k++) begin
        ld_done_valid_o[k] <= ld_wr_free_i[k];
        ld_done_slot_o[k]  <= rec_slot_q[k][rec_head_q[k]];
        ld_done_entry_o[k] <= rec_entry_q[k][rec_head_q[k]];
        ld_done_sig_o[k]   <= rec_sig_q[k][rec_head_q[k]];
        ld_done_valid_o[NumBanks+k] <= ld_wr_reclaim_free_i[k];
        ld_done_slot_o[NumBanks+k]  <= reclaim_rec_slot_q[k];
        ld_done_entry_o[NumBanks+k] <= reclaim_rec_entry_q[k];
        ld_done_sig_o[NumBanks+k]   <= reclaim_rec_sig_q[k];
      end
    end
  end

  // Take a place as the write is sent and give it back when returned. A pick holds the place of its
  // bank in the free check until then, so the search does not wait for the picked bank.
  always_comb begin
    for (int k = 0; k < NumBanks; k++) begin
      places_d[k] = places_q[k] + LdWrSlotW'(ld_wr_free_i[k]) -
                    LdWrSlotW'(pick_send_budget && (pick_bank == BankW'(k)));
      reclaim_place_d[k] = (reclaim_place_q[k] || ld_wr_reclaim_free_i[k]) &&
                           !(pick_send_reclaim && (pick_bank == BankW'(k)));
    end
  end

  // Copy to every tag whether its bank has a place of its kind for it in the next cycle: one
  // ordinary place, or two while an in-budget load picked now is on its way, and the reclaim place
  // unless a reclaimed load picked now is on its way
  logic [NumBanks-1:0] one_free;
  logic [NumBanks-1:0] two_free;

  always_comb begin
    for (int k = 0; k < NumBanks; k++) begin
      one_free[k] = (places_d[k] > LdWrSlotW'(0));
      two_free[k] = (places_d[k] > LdWrSlotW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      places_q    <= '{default: LdWrSlotW'(LdWrSlots)};
      reclaim_place_q <= '1;
      tag_place_q <= '1;
    end else begin
      places_q <= places_d;
      reclaim_place_q <= reclaim_place_d;
      for (int t = 0; t < Tags; t++) begin
        if (tag_reclaimed_i[t]) begin
          tag_place_q[t] <= !send_reclaim && reclaim_place_d[tag_bank_i[t]];
        end else begin
          tag_place_q[t] <= send_budget ? two_free[tag_bank_i[t]] : one_free[tag_bank_i[t]];
        end
      end
    end
  end

  // Report partitions with a picked load or a write whose place has not come back
  always_comb begin
    part_busy_o = '0;
    if (pick_q) begin
      part_busy_o[pick_part] = 1'b1;
    end
    for (int k = 0; k < NumBanks; k++) begin
      for (int i = 0; i < LdWrSlots; i++) begin
        if (rec_used_q[k][i]) begin
          part_busy_o[rec_part_q[k][i]] = 1'b1;
        end
      end
      if (reclaim_rec_used_q[k]) begin
        part_busy_o[reclaim_rec_part_q[k]] = 1'b1;
      end
    end
  end

  // Check the bank places and the buffer
  function automatic int unsigned count_bits(input logic [LdWrSlots-1:0] bits);
    int unsigned count;
    count = 0;
    for (int i = 0; i < LdWrSlots; i++) begin
      count += int'(bits[i]);
    end
    return count;
  endfunction

  `KSC_ASSERT_IF(BufferEntryFree, buf_wr_valid_i, !tag_buffered_i[buf_wr_tag_i])
  `KSC_ASSERT(BufferedCopyMatches, buffered_q == tag_buffered_i)
  `KSC_ASSERT_IF(SendOnlyBuffered, send_valid, tag_buffered_i[send_tag])
  `KSC_ASSERT_IF(SendHasPlace, send_budget,
                 places_q[tag_bank_i[send_tag]] >
                 LdWrSlotW'(pick_q && !pick_dead_q && !pick_reclaimed_q))
  `KSC_ASSERT_IF(SentHasPlace, pick_send_budget, places_q[pick_bank] != '0)
  `KSC_ASSERT_IF(ReclaimSendHasPlace, send_reclaim, reclaim_place_q[tag_bank_i[send_tag]] &&
                 !(pick_q && !pick_dead_q && pick_reclaimed_q))
  `KSC_ASSERT_IF(ReclaimSentHasPlace, pick_send_reclaim, reclaim_place_q[pick_bank])
  `KSC_ASSERT_IF(SendKindMatches, send_valid, tag_reclaimed_i[send_tag] == send_reclaim)
  `KSC_ASSERT_IF(ReclaimedAfterBudget, send_reclaim || drop_reclaim,
                 (budget_ready == '0) && ((dead & ~tag_reclaimed_i) == '0))
  `KSC_ASSERT_IF(WriteKindMatches, ld_wr_q.valid, !ld_wr_q.own_reclaimed ||
                 (ld_wr_q.reclaimed && (ld_wr_q.part == ld_wr_q.owner)))
  `KSC_ASSERT_IF(SendReady, send_valid, ready[send_tag])
  `KSC_ASSERT_IF(ReadTagCopiesMatch, send_valid, read_tag == {(Slices + 1) {send_tag}})
  `KSC_ASSERT(ReadValidCopiesMatch, read_valid == {Slices{send_valid}})
  `KSC_ASSERT(PickHotMatchesTag, pick_hot_q == (pick_q ? (Tags'(1) << pick_tag_q) : '0))
  for (genvar t = 0; t < Tags; t++) begin : g_tag
    `KSC_ASSERT_IF(PlaceFreeMatchesCount, tag_buffered_i[t] && !tag_reclaimed_i[t],
                   tag_place_q[t] == (places_q[tag_bank_i[t]] >
                                      LdWrSlotW'(pick_q && !pick_dead_q && !pick_reclaimed_q)))
    `KSC_ASSERT_IF(ReclaimPlaceMatches, tag_buffered_i[t] && tag_reclaimed_i[t],
                   tag_place_q[t] == (reclaim_place_q[tag_bank_i[t]] &&
                                      !(pick_q && !pick_dead_q && pick_reclaimed_q)))
    `KSC_ASSERT_IF(OwnCopyMatches, tag_buffered_i[t], tag_own_q[t] == tag_reclaimed_i[t])
    `KSC_ASSERT_IF(FlushCopyMatches, tag_buffered_i[t], tag_flush_q[t] == flush_q[tag_part_i[t]])
    `KSC_ASSERT_IF(BestCopyMatches, tag_buffered_i[t], tag_best_q[t] == class_best_q[tag_class[t]])
  end
  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    `KSC_ASSERT(BankPlacesConserved, 32'(places_q[k]) + count_bits(rec_used_q[k]) == LdWrSlots)
    `KSC_ASSERT_IF(FreeHasRecord, ld_wr_free_i[k], rec_used_q[k][rec_head_q[k]])
    `KSC_ASSERT(ReclaimPlaceConserved, reclaim_place_q[k] != reclaim_rec_used_q[k])
    `KSC_ASSERT_IF(ReclaimFreeHasRecord, ld_wr_reclaim_free_i[k], reclaim_rec_used_q[k])
    `KSC_ASSERT_IF(LendNeverReclaimed, ld_lend_o[k].valid, !ld_lend_o[k].reclaimed)
  end

endmodule
