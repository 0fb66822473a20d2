// Lowest set bit

`include "ksc_assert.svh"

module ksc_mem_first #(
    parameter  int unsigned N    = 64,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] bits_i,
    output logic            any_o,
    output logic [IdxW-1:0] idx_o,
    output logic [   N-1:0] hot_o
);

  // Reduce in a balanced tree, because a priority chain over many bits is too slow
  localparam int unsigned Levels = $clog2(N);
  localparam int unsigned Leaves = 1 << Levels;

  always_comb begin
    logic [Leaves-1:0] any;
    logic [Leaves-1:0][IdxW-1:0] index;
    any = Leaves'(bits_i);
    for (int i = 0; i < Leaves; i++) begin
      index[i] = IdxW'(i);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int i = 0; i < (Leaves >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : index[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    any_o = any[0];
    idx_o = index[0];
  end

  // Mark the lowest set bit too: a bit is the first when no lower sibling subtree on its path
  // holds a set bit
  logic [Levels:0][Leaves-1:0] level_any;

  always_comb begin
    level_any = '0;
    level_any[0] = Leaves'(bits_i);
    for (int level = 0; level < Levels; level++) begin
      for (int i = 0; i < (Leaves >> (level + 1)); i++) begin
        level_any[level+1][i] = level_any[level][2*i] || level_any[level][2*i+1];
      end
    end
    for (int i = 0; i < N; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int level = 0; level < Levels; level++) begin
        if (((i >> level) & 1) != 0) begin
          blocked = blocked || level_any[level][(i>>level)-1];
        end
      end
      hot_o[i] = bits_i[i] && !blocked;
    end
  end

  `KSC_ASSERT_IF(FirstIsSet, any_o, bits_i[idx_o])
  `KSC_ASSERT_IF(NoneBelowFirst, any_o, (bits_i & ((N'(1) << idx_o) - N'(1))) == '0)
  `KSC_ASSERT(HotIsFirst, hot_o == (any_o ? (N'(1) << idx_o) : '0))

endmodule
