// Memory credit and bank place properties

module ksc_mem_credit_props
  import ksc_pkg::*;
#(
    parameter int unsigned CountW = 2,
    parameter int unsigned PlaceW = 2,
    parameter int unsigned RecordW = 1
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic  [NumParts-1:0][MemCreditW-1:0]          credit_i,
    input logic  [NumParts-1:0][MemCredits-1:0]          used_i,
    input logic  [NumParts-1:0][    PlaceW-1:0]          head_i,
    input logic  [NumParts-1:0][    PlaceW-1:0]          tail_i,
    input logic  [NumParts-1:0][    CountW-1:0]          handing_i,
    input logic                                          issue_mem_i,
    input part_t                                         issue_part_i,
    input logic  [NumParts-1:0]                          part_flush_i,
    input logic  [NumBanks-1:0][ LdWrSlotW-1:0]          places_i,
    input logic  [NumBanks-1:0][ LdWrSlots-1:0]          rec_used_i,
    input logic  [NumBanks-1:0][   RecordW-1:0]          rec_head_i,
    input logic  [NumBanks-1:0][   RecordW-1:0]          rec_tail_i
);

  localparam int unsigned SumW = 8;

  // Add up the places of each partition: free, queued, or issued and not yet handed over
  logic [NumParts-1:0][SumW-1:0] places;
  logic [NumParts-1:0] queue_shape;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [SumW-1:0] queued;
      queued = '0;
      for (int i = 0; i < MemCredits; i++) begin
        queued += SumW'(used_i[p][i]);
      end
      places[p] = SumW'(credit_i[p]) + queued + SumW'(handing_i[p]);
      // The used places run from the head to the tail
      queue_shape[p] = (32'(head_i[p]) < MemCredits) && (32'(tail_i[p]) < MemCredits) &&
                       (32'(tail_i[p]) == (32'(head_i[p]) + 32'(queued)) % MemCredits);
      for (int i = 0; i < MemCredits; i++) begin
        if (used_i[p][i] != (((i + MemCredits - 32'(head_i[p])) % MemCredits) < 32'(queued))) begin
          queue_shape[p] = 1'b0;
        end
      end
    end
  end

  // Add up the places of each bank: free, or sent and not yet returned
  logic [NumBanks-1:0][SumW-1:0] bank_places;
  logic [NumBanks-1:0] record_shape;

  always_comb begin
    for (int k = 0; k < NumBanks; k++) begin
      logic [SumW-1:0] sent;
      sent = '0;
      for (int i = 0; i < LdWrSlots; i++) begin
        sent += SumW'(rec_used_i[k][i]);
      end
      bank_places[k] = SumW'(places_i[k]) + sent;
      record_shape[k] = (32'(rec_tail_i[k]) == (32'(rec_head_i[k]) + 32'(sent)) % LdWrSlots);
      for (int i = 0; i < LdWrSlots; i++) begin
        if (rec_used_i[k][i] != (((i + LdWrSlots - 32'(rec_head_i[k])) % LdWrSlots) < 32'(sent))) begin
          record_shape[k] = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        assert (places[p] == SumW'(MemCredits));
        assert (queue_shape[p]);
      end
      for (int k = 0; k < NumBanks; k++) begin
        assert (bank_places[k] == SumW'(LdWrSlots));
        assert (record_shape[k]);
      end
    end
  end
`else
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    CreditsNeverLost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) places[p] == SumW'(MemCredits));
    QueueInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_shape[p]);
    MemIssueWithinCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem_i && (issue_part_i == part_t'(p)) |-> credit_i[p] != '0);
    FlushEmptiesQueue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_flush_i[p] |=> used_i[p] == '0);
  end
  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    BankPlacesNeverLost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_places[k] == SumW'(LdWrSlots));
    RecordsInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni) record_shape[k]);
  end
`endif

endmodule
