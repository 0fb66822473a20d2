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
    output logic [IdxW-1:0] idx_o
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

  `KSC_ASSERT_IF(FirstIsSet, any_o, bits_i[idx_o])
  `KSC_ASSERT_IF(NoneBelowFirst, any_o, (bits_i & ((N'(1) << idx_o) - N'(1))) == '0)

endmodule
