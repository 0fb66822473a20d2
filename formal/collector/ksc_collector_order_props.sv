// Collector issue order and rank inheritance properties

module ksc_collector_order_props
  import ksc_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter  int unsigned Units = NumCu,
    localparam int unsigned UnitW = $clog2(Units)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 alloc_i,
    input logic       [   UnitW-1:0]            alloc_unit_i,
    input rank_t                                rank_i,
    input logic       [   Units-1:0]            busy_i,
    input unit_info_t [   Units-1:0]            info_i,
    input part_t      [   Units-1:0]            owner_i,
    input operands_t  [   Units-1:0]            need_i,
    input operands_t  [   Units-1:0]            wait_i,
    input read_tag_t  [NumBanks-1:0]            granted_i,
    input logic       [   Units-1:0]            released_i,
    input logic       [   Units-1:0][Units-1:0] older_i,
    input logic       [   Units-1:0][Units-1:0] beats_i,
    input key_t       [   Units-1:0]            own_key_i,
    input logic       [   Units-1:0]            lent_i
);

  // Keep the issue order: a new unit is younger than every other
  logic [Units-1:0][Units-1:0] issued_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_before_q <= '0;
    end else if (alloc_i) begin
      for (int u = 0; u < Units; u++) begin
        issued_before_q[alloc_unit_i][u] <= 1'b0;
        issued_before_q[u][alloc_unit_i] <= (u != int'(alloc_unit_i));
      end
    end
  end

  // Relate busy units of one warp, and memory units of one partition, v issued after u
  logic [Units-1:0][Units-1:0] warp_after;
  logic [Units-1:0][Units-1:0] mem_after;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        warp_after[u][v] = (u != v) && busy_i[u] && busy_i[v] && issued_before_q[u][v] &&
                           (info_i[u].meta.slot == info_i[v].meta.slot);
        mem_after[u][v] = (u != v) && busy_i[u] && busy_i[v] && issued_before_q[u][v] &&
                          (info_i[u].pipe == PIPE_MEM) && (info_i[v].pipe == PIPE_MEM) &&
                          (info_i[u].meta.part == info_i[v].meta.part);
      end
    end
  end

  // Find units that read or leave while an older unit of their warp has a read outstanding
  logic [Units-1:0] reads_open;
  logic [Units-1:0] reading;
  logic order_ok;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      reads_open[u] = (need_i[u] != '0) || (wait_i[u] != '0);
      reading[u] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (granted_i[b].valid && (granted_i[b].unit == UnitIdW'(u))) begin
          reading[u] = 1'b1;
        end
      end
    end
    order_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        if (warp_after[v][u] && reads_open[v] && (reading[u] || released_i[u])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // Work out the inherited key of each unit. A unit lends its in-budget class, one cycle later,
  // to every older unit of its warp and, for memory units, of its partition's memory queue.
  rank_t rank_q;
  logic [Units-1:0] lent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
      lent_q <= '0;
    end else begin
      rank_q <= rank_i;
      for (int u = 0; u < Units; u++) begin
        lent_q[u] <= 1'b0;
        for (int v = 0; v < Units; v++) begin
          if ((warp_after[u][v] || mem_after[u][v]) && !info_i[v].meta.reclaimed) begin
            lent_q[u] <= 1'b1;
          end
        end
      end
    end
  end

  key_t [Units-1:0] inherited;
  logic rank_ok;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      inherited[u] = rank_key(rank_q, info_i[u].meta.part, info_i[u].meta.reclaimed && !lent_q[u]);
    end
    rank_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        if ((u != v) && busy_i[u] && busy_i[v] &&
            (beats_i[u][v] != ((inherited[u] > inherited[v]) ||
                               ((inherited[u] == inherited[v]) && issued_before_q[u][v])))) begin
          rank_ok = 1'b0;
        end
      end
    end
  end

  // Check the supporting invariants: the age matrix is the issue order, and a busy unit's
  // registered owner, own key and lent class follow its partition, the rank and its warp
  logic age_ok;
  logic owner_ok;
  logic key_ok;

  always_comb begin
    age_ok   = (older_i == issued_before_q);
    owner_ok = 1'b1;
    key_ok   = 1'b1;
    for (int u = 0; u < Units; u++) begin
      if (busy_i[u] && (owner_i[u] != info_i[u].meta.part)) begin
        owner_ok = 1'b0;
      end
      if (busy_i[u] && ((own_key_i[u] != rank_key(
              rank_q, info_i[u].meta.part, info_i[u].meta.reclaimed
          )) || (lent_i[u] != lent_q[u]))) begin
        key_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // The proof takes the order and the rank as two tasks
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef CU_ORDER
      assert (order_ok);
      assert (age_ok);
`endif
`ifdef CU_RANK
      assert (rank_ok);
      assert (age_ok);
      assert (owner_ok);
      assert (key_ok);
`endif
    end
  end
`else
  IssueOrderInWarp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  RankInherited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_ok);
  AgeIsIssueOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_ok);
  OwnerIsPartition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_ok);
  KeysFollowRank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_ok);
`endif

endmodule
