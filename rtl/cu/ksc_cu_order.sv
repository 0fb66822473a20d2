// Collector unit order and inherited rank keys

`include "ksc_assert.svh"

module ksc_cu_order
  import ksc_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter  int unsigned Units = NumCu,
    localparam int unsigned UnitW = $clog2(Units)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              alloc_i,
    input  logic       [UnitW-1:0]            alloc_unit_i,
    input  logic       [Units-1:0]            busy_i,
    input  unit_info_t [Units-1:0]            info_i,
    input  operands_t  [Units-1:0]            need_i,
    input  operands_t  [Units-1:0]            wait_i,
    input  key_t       [Units-1:0]            own_key_i,
    output logic       [Units-1:0][Units-1:0] older_o,
    output logic       [Units-1:0]            behind_o,
    output logic       [Units-1:0]            mem_behind_o,
    output logic       [Units-1:0][Units-1:0] beats_o
);

  ksc_age_matrix #(
      .N(Units)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_i),
      .alloc_idx_i  (alloc_unit_i),
      .older_o      (older_o)
  );

  // Relate every pair of busy units, v younger than u
  logic [Units-1:0][Units-1:0] same_warp;
  logic [Units-1:0][Units-1:0] same_mem;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        same_warp[u][v] = (v != u) && busy_i[u] && busy_i[v] && older_o[u][v] &&
                          (info_i[v].meta.slot == info_i[u].meta.slot);
        same_mem[u][v] = (v != u) && busy_i[u] && busy_i[v] && older_o[u][v] &&
                         (info_i[u].pipe == PIPE_MEM) && (info_i[v].pipe == PIPE_MEM) &&
                         (info_i[v].meta.part == info_i[u].meta.part);
      end
    end
  end

  // Find units behind an older unit of the same warp that still reads
  logic [Units-1:0] reads_open;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      reads_open[u] = busy_i[u] && ((need_i[u] != '0) || (wait_i[u] != '0));
    end
    for (int u = 0; u < Units; u++) begin
      behind_o[u] = 1'b0;
      for (int v = 0; v < Units; v++) begin
        if ((v != u) && reads_open[v] && older_o[v][u] && (info_i[v].meta.slot == info_i[u].meta.slot)) begin
          behind_o[u] = 1'b1;
        end
      end
    end
  end

  // Keep memory instructions of a partition in issue order
  always_comb begin
    for (int u = 0; u < Units; u++) begin
      mem_behind_o[u] = 1'b0;
      for (int v = 0; v < Units; v++) begin
        if (same_mem[v][u]) begin
          mem_behind_o[u] = 1'b1;
        end
      end
    end
  end

  // Lend the in-budget class of younger units to the older unit they wait behind
  // The lent bit is registered so the arbitration starts from flops; it is one cycle late, which
  // only delays a change of order between partitions.
  logic [Units-1:0] lent_d, lent_q;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      lent_d[u] = 1'b0;
      for (int v = 0; v < Units; v++) begin
        if ((same_warp[u][v] || same_mem[u][v]) && !info_i[v].meta.reclaimed) begin
          lent_d[u] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_q <= '0;
    end else begin
      lent_q <= lent_d;
    end
  end

  // Rank units by inherited key, then age
  key_t [Units-1:0] key;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      key[u] = own_key_i[u] | {lent_q[u], {PartW{1'b0}}};
    end
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        beats_o[u][v] = (key[u] > key[v]) || ((key[u] == key[v]) && older_o[u][v]);
      end
    end
  end

  for (genvar u = 0; u < Units; u++) begin : g_check
    `KSC_ASSERT_IF(KeyNeverBelowOwn_A, busy_i[u], key[u] >= own_key_i[u])
    `KSC_ASSERT(LentKeyInBudget_A, lent_d[u] |=> !busy_i[u] || key[u][PartW])
  end

endmodule
