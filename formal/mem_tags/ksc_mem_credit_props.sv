// Memory credit properties

module ksc_mem_credit_props
  import ksc_pkg::*;
#(
    parameter int unsigned PendCountW = 3
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic  [NumParts-1:0][MemCreditW-1:0] credit_i,
    input logic  [NumParts-1:0]                 hold_i,
    input logic  [NumSlots-1:0][PendCountW-1:0] pend_count_i,
    input part_t [NumSlots-1:0]                 warp_part_i,
    input logic                                 issue_mem_i,
    input part_t                                issue_part_i,
    input logic  [NumParts-1:0]                 part_flush_i
);

  localparam int unsigned SumW = 8;

  // Add up the places of each partition: free, waiting for operands, or coalescing
  logic [NumParts-1:0][SumW-1:0] places;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      places[p] = SumW'(credit_i[p]) + SumW'(hold_i[p]);
      for (int w = 0; w < NumSlots; w++) begin
        if (warp_part_i[w] == part_t'(p)) begin
          places[p] = places[p] + SumW'(pend_count_i[w]);
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        assert (places[p] == SumW'(MemCredits));
      end
    end
  end
`else
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    CreditsNeverLost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) places[p] == SumW'(MemCredits));
    MemIssueWithinCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem_i && (issue_part_i == part_t'(p)) |-> credit_i[p] != '0);
    FlushReturnsCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_flush_i[p] |=> credit_i[p] == MemCreditW'(MemCredits));
  end
`endif

endmodule
