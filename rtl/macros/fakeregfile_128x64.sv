// Register-file macro model

module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  `include "ksc_assert.svh"

  localparam int unsigned Words = 128;
  localparam int unsigned Bits = 64;

  logic [Bits-1:0] mem_q[Words];

  // Read on the rising read clock, hold otherwise
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // Write the masked bits on the rising write clock
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  `KSC_ASSERT_ALWAYS(ReadAddrKnown, ren_in |-> !$isunknown(raddr_in), rclk)
  `KSC_ASSERT_ALWAYS(WriteAddrKnown, wen_in |-> !$isunknown(waddr_in), wclk)

endmodule
