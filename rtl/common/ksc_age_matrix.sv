// Age matrix

module ksc_age_matrix #(
  parameter int unsigned N = 8
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                alloc_valid_i,
  input  logic [$clog2(N)-1:0] alloc_idx_i,
  output logic [N-1:0][N-1:0] older_o
);

  `include "ksc_assert.svh"

  // older_q[i][j]: entry i was allocated before entry j
  logic [N-1:0][N-1:0] older_q, older_d;

  // Make a new entry younger than every other
  always_comb begin
    older_d = older_q;
    if (alloc_valid_i) begin
      for (int i = 0; i < N; i++) begin
        older_d[alloc_idx_i][i] = 1'b0;
        older_d[i][alloc_idx_i] = (i != int'(alloc_idx_i));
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

  assign older_o = older_q;

  // Check two entries are never both older than each other
  for (genvar i = 0; i < N; i++) begin : g_check
    for (genvar j = 0; j < N; j++) begin : g_pair
      if (i != j) begin : g_diff
        `KSC_ASSERT(Antisymmetric, !(older_q[i][j] && older_q[j][i]))
      end
    end
  end

endmodule
