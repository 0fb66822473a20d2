// Age matrix order proof

module ksc_age_matrix_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = $clog2(N)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            alloc_valid_i,
    input logic [IdxW-1:0] alloc_idx_i
);

  logic [N-1:0][N-1:0] older;

  ksc_age_matrix #(
      .N(N)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_idx_i  (alloc_idx_i),
      .older_o      (older)
  );

  // Remember allocated entries and the last allocation
  logic [N-1:0] allocated_q;
  logic last_valid_q;
  logic [IdxW-1:0] last_idx_q;
  logic [N-1:0][N-1:0] last_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q  <= '0;
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
      last_older_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        allocated_q[alloc_idx_i] <= 1'b1;
      end
      last_valid_q <= alloc_valid_i;
      last_idx_q   <= alloc_idx_i;
      last_older_q <= older;
    end
  end

  // Form each relation per pair and triple
  logic [N-1:0][N-1:0] irreflexive, antisymmetric, total, youngest, unchanged;
  logic [N-1:0][N-1:0][N-1:0] transitive;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        irreflexive[i][j] = (i != j) || !older[i][j];
        antisymmetric[i][j] = !(older[i][j] && older[j][i]);
        total[i][j] = (i == j) || !allocated_q[i] || !allocated_q[j] || older[i][j] || older[j][i];
        youngest[i][j] = !last_valid_q || (j != int'(last_idx_q)) || (i == j) ||
                         (older[i][j] && !older[j][i]);
        unchanged[i][j] = (last_valid_q && ((i == int'(last_idx_q)) || (j == int'(last_idx_q)))) ||
                          (older[i][j] == last_older_q[i][j]);
        for (int k = 0; k < N; k++) begin
          transitive[i][j][k] = !(allocated_q[i] && allocated_q[j] && allocated_q[k]) ||
                                !(older[i][j] && older[j][k]) || older[i][k];
        end
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Check a strict total order kept by allocation
  always @(posedge clk_i) begin
    if (!init_q) begin
      assert (&irreflexive);
      assert (&antisymmetric);
      assert (&total);
      assert (&transitive);
      assert (&youngest);
      assert (&unchanged);
    end
  end
`else
  OrderIrreflexive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &irreflexive);
  OrderAntisymmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &antisymmetric);
  OrderTotal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &total);
  OrderTransitive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &transitive);
  NewestYoungest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |=> (older[$past(
      alloc_idx_i
  )] == '0) && (&youngest));
  OthersUnchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &unchanged);
`endif

endmodule
