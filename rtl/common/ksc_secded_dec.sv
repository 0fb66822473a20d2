// SECDED (39,32) decoder

module ksc_secded_dec
  import ksc_pkg::*;
(
  input  logic [ EccW-1:0] code_i,
  output logic [DataW-1:0] data_o,
  output logic             err_single_o,
  output logic             err_double_o
);

  `include "ksc_assert.svh"

  // Same check rows as the encoder
  localparam logic [EccCheckW-1:0][DataW-1:0] CheckRows = {
    32'hfff00000, 32'hc00ffc00, 32'h3c0f03f0, 32'h2388e38e, 32'h12649a6d, 32'h8952555b, 32'h44b12cb7
  };

  logic [DataW-1:0] data;
  logic [EccCheckW-1:0] check;
  logic [EccCheckW-1:0] syndrome;
  logic [DataW-1:0] flip;
  logic data_hit;
  logic check_hit;

  assign data  = code_i[DataW-1:0];
  assign check = code_i[EccW-1:DataW];

  // Recompute the check bits
  always_comb begin
    for (int i = 0; i < EccCheckW; i++) begin
      syndrome[i] = check[i] ^ (^(data & CheckRows[i]));
    end
  end

  // Match the syndrome against every data column
  always_comb begin
    for (int j = 0; j < DataW; j++) begin
      logic [EccCheckW-1:0] column;
      for (int i = 0; i < EccCheckW; i++) begin
        column[i] = CheckRows[i][j];
      end
      flip[j] = (syndrome == column);
    end
  end

  // A single check-bit error leaves a one-hot syndrome
  assign data_hit = |flip;
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // Any other nonzero syndrome is uncorrectable, including odd weights outside the code
  assign data_o = data ^ flip;
  assign err_single_o = data_hit || check_hit;
  assign err_double_o = (syndrome != '0) && !data_hit && !check_hit;

endmodule
