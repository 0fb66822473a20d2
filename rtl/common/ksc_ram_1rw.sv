// Single-port RAM wrapper

module ksc_ram_1rw #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 128,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] wmask_i,
  output logic [Width-1:0] rdata_o
);

  `include "ksc_assert.svh"

  // Map onto the two-port wrapper, one access per cycle
  ksc_ram_1r1w #(
    .Width(Width),
    .Depth(Depth)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (en_i && !we_i),
    .rd_addr_i(addr_i),
    .rd_data_o(rdata_o),
    .wr_en_i  (en_i && we_i),
    .wr_addr_i(addr_i),
    .wr_data_i(wdata_i),
    .wr_mask_i(wmask_i)
  );

  `KSC_ASSERT_ALWAYS(WriteEnableKnown, en_i |-> !$isunknown(we_i))

endmodule
