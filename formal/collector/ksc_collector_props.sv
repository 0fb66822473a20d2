// Collector unit ownership properties

module ksc_collector_props
  import ksc_pkg::*;
#(
    parameter  int unsigned Units = Units,
    parameter  int unsigned Ordinary = Units,
    localparam int unsigned UnitW = $clog2(Units)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              alloc_i,
    input logic  [UnitW-1:0] alloc_unit_i,
    input part_t             alloc_part_i,
    input logic              alloc_reclaimed_i,
    input logic  [Units-1:0] busy_i,
    input logic  [Units-1:0] released_i,
    input part_t [Units-1:0] owner_i
);

  // Remember the last cycle
  logic last_alloc_q;
  part_t last_part_q;
  logic [Units-1:0] last_busy_q;
  logic [Units-1:0] taken;
  logic taken_one;
  logic new_owner_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alloc_q <= 1'b0;
      last_part_q  <= '0;
      last_busy_q  <= '0;
    end else begin
      last_alloc_q <= alloc_i;
      last_part_q  <= alloc_part_i;
      last_busy_q  <= busy_i;
    end
  end

  // Check that a reclaimed issue takes a reclaim unit and an in-budget issue an ordinary one
  logic class_ok;

  assign class_ok = !alloc_i || ((int'(alloc_unit_i) >= int'(Ordinary)) == alloc_reclaimed_i);

  // Find units that became busy, and check each is owned by the issuing partition
  assign taken = busy_i & ~last_busy_q;
  assign taken_one = (taken != '0) && ((taken & (taken - 1'b1)) == '0);

  always_comb begin
    new_owner_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      if (taken[u] && (owner_i[u] != last_part_q)) begin
        new_owner_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!alloc_i || !busy_i[alloc_unit_i]);
      assert (last_alloc_q ? taken_one : (taken == '0));
      assert (new_owner_ok);
      assert ((released_i & ~busy_i) == '0);
      assert (class_ok);
    end
  end
`else
  AllocOnlyFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !busy_i[alloc_unit_i]);
  OneUnitPerIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |=> $onehot(
      taken
  ) && new_owner_ok);
  NoUnitWithoutIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i |=> taken == '0);
  UnitOfOwnClass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) class_ok);
`endif

endmodule
