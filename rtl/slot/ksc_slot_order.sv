// Oldest-first pick among completion records

module ksc_slot_order #(
    parameter int unsigned N = 36,
    localparam int unsigned IdxW = $clog2(N)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] enq_i,
    input  logic [   N-1:0] req_i,
    output logic [IdxW-1:0] pick_idx_o,
    output logic            pick_valid_o
);

  `include "ksc_assert.svh"

  // older_q[i][j]: record i was made before record j
  logic [N-1:0][N-1:0] older_q, older_d;

  // Order new records after every held one, and among themselves by index
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < N; i++) begin
      if (enq_i[i]) begin
        for (int j = 0; j < N; j++) begin
          if (enq_i[j]) begin
            older_d[i][j] = (i < j);
          end else begin
            older_d[i][j] = 1'b0;
            older_d[j][i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // Pick the requester that no other requester precedes
  logic [N-1:0] oldest;

  always_comb begin
    pick_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      oldest[i] = req_i[i];
      for (int j = 0; j < N; j++) begin
        if (req_i[j] && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        pick_idx_o = IdxW'(i);
      end
    end
  end

  assign pick_valid_o = (req_i != '0);

  `KSC_ASSERT(OldestFound, (req_i != '0) |-> (oldest != '0))
  `KSC_ASSERT(OneOldest, $onehot0(oldest))
  `KSC_ASSERT(NoRequestBeforeRecord, (req_i & enq_i) == '0)

endmodule
