// SECDED (39,32) encoder

module ksc_secded_enc
  import ksc_pkg::*;
(
  input  logic [DataW-1:0] data_i,
  output logic [ EccW-1:0] code_o
);

  `include "ksc_assert.svh"

  // Data bit j is covered by the check bits set in the j-th weight-3 pattern of seven bits,
  // counting in increasing value. Row i lists the data bits that feed check bit i.
  localparam logic [EccCheckW-1:0][DataW-1:0] CheckRows = {
    32'hfff00000, 32'hc00ffc00, 32'h3c0f03f0, 32'h2388e38e, 32'h12649a6d, 32'h8952555b, 32'h44b12cb7
  };

  logic [EccCheckW-1:0] check;

  // Form each check bit
  always_comb begin
    for (int i = 0; i < EccCheckW; i++) begin
      check[i] = ^(data_i & CheckRows[i]);
    end
  end

  assign code_o = {check, data_i};

endmodule
