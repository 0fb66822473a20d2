// Memory credit and bank place properties

module ksc_mem_credit_props
  import ksc_pkg::*;
#(
    parameter int unsigned CountW   = 2,
    parameter int unsigned PlaceW   = 2,
    parameter int unsigned RecordW  = 1,
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic     [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] credit_i,
    input logic     [SubCores-1:0][NumParts-1:0][MemCredits-1:0] used_i,
    input logic     [SubCores-1:0][NumParts-1:0][    PlaceW-1:0] head_i,
    input logic     [SubCores-1:0][NumParts-1:0][    PlaceW-1:0] tail_i,
    input logic     [SubCores-1:0][NumParts-1:0][    CountW-1:0] handing_i,
    input logic     [SubCores-1:0]                            issue_mem_i,
    input part_t    [SubCores-1:0]                            issue_part_i,
    input logic     [NumParts-1:0]                            part_flush_i,
    input logic     [SubCores-1:0][NumBanks-1:0][ LdWrSlotW-1:0] places_i,
    input logic     [    Tags-1:0][           1:0]            tag_state_i,
    input logic     [    Tags-1:0][     BankW-1:0]            tag_bank_i,
    input subcore_t [    Tags-1:0]                            tag_sub_i,
    input logic     [SubCores-1:0][    Tags-1:0]              tag_place_i,
    input logic     [    Tags-1:0]                            tag_reclaimed_i,
    input logic     [SubCores-1:0][    Tags-1:0]              tag_own_i,
    input logic     [SubCores-1:0][    Tags-1:0]              buffered_i,
    input logic                                               req_valid_i,
    input logic     [ MemTagW-1:0]                            req_tag_i,
    input logic                                               r_valid_i,
    input logic                                               r_owned_i,
    input logic     [ MemTagW-1:0]                            r_tag_i,
    input subcore_t                                           r_sub_i,
    input logic     [SubCores-1:0]                            pick_i,
    input logic     [SubCores-1:0][ MemTagW-1:0]              pick_tag_i,
    input logic     [SubCores-1:0][    Tags-1:0]              pick_hot_i,
    input logic     [SubCores-1:0]                            send_i,
    input logic     [SubCores-1:0][   BankW-1:0]              send_bank_i,
    input logic     [SubCores-1:0][NumBanks-1:0][ LdWrSlots-1:0] rec_used_i,
    input logic     [SubCores-1:0][NumBanks-1:0][   RecordW-1:0] rec_head_i,
    input logic     [SubCores-1:0][NumBanks-1:0][   RecordW-1:0] rec_tail_i,
    input logic     [SubCores-1:0][NumBanks-1:0]              reclaim_place_i,
    input logic     [SubCores-1:0][NumBanks-1:0]              reclaim_used_i,
    input logic     [SubCores-1:0]                            reclaim_send_i
);

  localparam int unsigned SumW = 8;

  localparam int unsigned RingMax = 8;

  // Count the used places of a ring and check that they run in order from the head to the tail
  function automatic logic [SumW:0] ring_count(input logic [RingMax-1:0] used,
                                               input int unsigned head, input int unsigned tail,
                                               input int unsigned depth);
    logic [SumW-1:0] count;
    logic in_order;
    count = '0;
    for (int i = 0; i < depth; i++) begin
      count += SumW'(used[i]);
    end
    in_order = (head < depth) && (tail < depth) && (tail == (head + 32'(count)) % depth);
    for (int i = 0; i < depth; i++) begin
      if (used[i] != (((i + depth - head) % depth) < 32'(count))) begin
        in_order = 1'b0;
      end
    end
    return {in_order, count};
  endfunction

  // Add up the places of each sub-core and partition: free, queued, or issued and not yet handed
  // over
  logic [SubCores-1:0][NumParts-1:0][SumW-1:0] places;
  logic [SubCores-1:0][NumParts-1:0] queue_shape;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        logic [SumW:0] queued;
        queued = ring_count(RingMax'(used_i[s][p]), head_i[s][p], tail_i[s][p], MemCredits);
        places[s][p] = SumW'(credit_i[s][p]) + queued[SumW-1:0] + SumW'(handing_i[s][p]);
        queue_shape[s][p] = queued[SumW];
      end
    end
  end

  // Add up the places of each bank of each sub-core: free, or sent and not yet returned. A write
  // on its way has a place of its kind left in its bank, and each bank's reclaim place is either
  // free or holds the record of one write.
  logic [SubCores-1:0] send_has_place;
  logic [SubCores-1:0] reclaim_send_has_place;
  logic [SubCores-1:0][NumBanks-1:0] reclaim_place_kept;
  logic [SubCores-1:0][NumBanks-1:0][SumW-1:0] bank_places;
  logic [SubCores-1:0][NumBanks-1:0] record_shape;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      send_has_place[s] = !send_i[s] || (places_i[s][send_bank_i[s]] != '0);
      reclaim_send_has_place[s] = !reclaim_send_i[s] || reclaim_place_i[s][send_bank_i[s]];
      for (int k = 0; k < NumBanks; k++) begin
        reclaim_place_kept[s][k] = (reclaim_place_i[s][k] != reclaim_used_i[s][k]);
      end
    end
  end

  // Check the registered copy of each tag's bank places against the bank, and of its own reclaimed
  // bit against the table, for every tag accepted by the memory. Such a tag kept its bank and class
  // in the cycle before.
  // A tag keeps its bank while it is not free. Keep the states of the tags that the request
  // register, the response register and the sender hold, because only those tags change state.
  localparam logic [1:0] TablePresented = 2'd1;
  localparam logic [1:0] TableOutstanding = 2'd2;
  localparam logic [1:0] TableBuffered = 2'd3;

  logic [SubCores-1:0][Tags-1:0] free_follows;
  logic [SubCores-1:0][Tags-1:0] own_follows;
  logic [SubCores-1:0][Tags-1:0] buffered_follows;
  logic req_held, rsp_held;
  logic [SubCores-1:0] pick_held;

  assign req_held = !req_valid_i ||
                    ((32'(req_tag_i) < Tags) && (tag_state_i[req_tag_i] == TablePresented));
  assign rsp_held = !(r_valid_i && r_owned_i) ||
                    ((32'(r_tag_i) < Tags) && (tag_state_i[r_tag_i] == TableOutstanding));
  // The response register names the sub-core of its tag, which the buffer write follows
  logic rsp_sub_held;

  assign rsp_sub_held = !(r_valid_i && r_owned_i) ||
                        ((32'(r_tag_i) < Tags) && (r_sub_i == tag_sub_i[r_tag_i]));

  // Each sender's pick is a buffered tag of its own sub-core, also kept as one bit per tag, and its
  // own buffered flags follow the table. Every sender keeps a copy of the place count for every tag,
  // whatever its sub-core.
  logic [SubCores-1:0] hot_follows;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      pick_held[s] = !pick_i[s] ||
                     ((32'(pick_tag_i[s]) < Tags) && (tag_state_i[pick_tag_i[s]] == TableBuffered) &&
                      (tag_sub_i[pick_tag_i[s]] == subcore_t'(s)));
      hot_follows[s] = (pick_hot_i[s] == (pick_i[s] ? (Tags'(1) << pick_tag_i[s]) : '0));
      for (int t = 0; t < Tags; t++) begin
        buffered_follows[s][t] =
            (buffered_i[s][t] ==
             ((tag_state_i[t] == TableBuffered) && (tag_sub_i[t] == subcore_t'(s))));
        own_follows[s][t] =
            ((tag_state_i[t] != TableOutstanding) && (tag_state_i[t] != TableBuffered)) ||
            (tag_own_i[s][t] == tag_reclaimed_i[t]);
        free_follows[s][t] =
            ((tag_state_i[t] != TableOutstanding) && (tag_state_i[t] != TableBuffered)) ||
            (tag_reclaimed_i[t] ?
             (tag_place_i[s][t] == (reclaim_place_i[s][tag_bank_i[t]] && !reclaim_send_i[s])) :
             (tag_place_i[s][t] == (places_i[s][tag_bank_i[t]] > LdWrSlotW'(send_i[s]))));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int k = 0; k < NumBanks; k++) begin
        logic [SumW:0] sent;
        sent = ring_count(RingMax'(rec_used_i[s][k]), rec_head_i[s][k], rec_tail_i[s][k],
                          LdWrSlots);
        bank_places[s][k] = SumW'(places_i[s][k]) + sent[SumW-1:0];
        record_shape[s][k] = sent[SumW];
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < SubCores; s++) begin
        for (int p = 0; p < NumParts; p++) begin
          assert (places[s][p] == SumW'(MemCredits));
          assert (queue_shape[s][p]);
        end
        for (int k = 0; k < NumBanks; k++) begin
          assert (bank_places[s][k] == SumW'(LdWrSlots));
          assert (record_shape[s][k]);
        end
      end
      assert (req_held);
      assert (rsp_held);
      assert (rsp_sub_held);
      assert (&pick_held);
      assert (&hot_follows);
      assert (&free_follows);
      assert (&own_follows);
      assert (&buffered_follows);
      assert (&send_has_place);
      assert (&reclaim_send_has_place);
      assert (&reclaim_place_kept);
    end
  end
`else
  for (genvar s = 0; s < SubCores; s++) begin : g_sub
    for (genvar p = 0; p < NumParts; p++) begin : g_part
      CreditsNeverLost :
      assert property (@(posedge clk_i) disable iff (!rst_ni) places[s][p] == SumW'(MemCredits));
      QueueInOrder :
      assert property (@(posedge clk_i) disable iff (!rst_ni) queue_shape[s][p]);
      MemIssueWithinCredit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_mem_i[s] && (issue_part_i[s] == part_t'(p)) |-> credit_i[s][p] != '0);
      FlushEmptiesQueue :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        part_flush_i[p] |=> used_i[s][p] == '0);
    end
    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      BankPlacesNeverLost :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_places[s][k] == SumW'(LdWrSlots));
      RecordsInOrder :
      assert property (@(posedge clk_i) disable iff (!rst_ni) record_shape[s][k]);
    end
  end
  RequestTagPresented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_held);
  ResponseTagOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_held);
  ResponseSubCoreHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_sub_held);
  PickedTagBuffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &pick_held);
  PickedTagOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &hot_follows);
  PlaceFreeFollowsPlaces :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &free_follows);
  OwnCopyFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &own_follows);
  BufferedCopyFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &buffered_follows);
  SendFindsPlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &send_has_place);
  ReclaimSendFindsPlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &reclaim_send_has_place);
  ReclaimPlaceNeverLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &reclaim_place_kept);
`endif

endmodule
