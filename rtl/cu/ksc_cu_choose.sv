// Collector best-ranked grant

`include "ksc_assert.svh"

module ksc_cu_choose
  import ksc_pkg::*;
#(
    parameter int unsigned Units = NumCu
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Units-1:0]            req_i,
    input  logic [Units-1:0][Units-1:0] wins_i,
    output logic [Units-1:0]            grant_o
);

  // Grant each requester that beats every other requester
  always_comb begin
    for (int u = 0; u < Units; u++) begin
      grant_o[u] = req_i[u];
      for (int v = 0; v < Units; v++) begin
        if ((v != u) && req_i[v] && !wins_i[u][v]) begin
          grant_o[u] = 1'b0;
        end
      end
    end
  end

`ifdef KSC_ASSERTIONS_ON
  // Find a pair of units that each beat the other
  // Two requesters are granted together only when each beats the other, so the one-hot check is
  // made whenever no such pair exists. A strict order never has one.
  logic strict;

  always_comb begin
    strict = 1'b1;
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        if ((v != u) && wins_i[u][v] && wins_i[v][u]) begin
          strict = 1'b0;
        end
      end
    end
  end

  `KSC_ASSERT(GrantRequested_A, (grant_o & ~req_i) == '0)
  `KSC_ASSERT_IF(OneGrantInOrder_A, strict, $onehot0(grant_o))
`endif

endmodule
