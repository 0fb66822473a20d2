// Test-plan cover points of an FMA lane

module ksc_cover_fma
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
#(
  parameter int unsigned Stages = 5
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             live_i,
  input opcode_e          opcode_i,
  input logic             live_o,
  input logic [DataW-1:0] result_o,
  input logic             tie_i,
  input logic             f2i_signed_high_i,
  input logic             f2i_signed_low_i,
  input logic             f2i_unsigned_high_i,
  input logic             f2i_unsigned_low_i
);

  localparam int unsigned ExpLsb = 23;
  localparam logic [7:0] ExpMax = '1;

  // Delay the kind of result alongside the lane
  logic             fp_result;
  logic [Stages-1:0] fp_result_q;

  assign fp_result = (opcode_i == OP_FADD) || (opcode_i == OP_FMUL) || (opcode_i == OP_FFMA) ||
                     (opcode_i == OP_FMIN) || (opcode_i == OP_FMAX) || (opcode_i == OP_I2F);

  always_ff @(posedge clk_i) begin
    fp_result_q <= {fp_result_q[Stages-2:0], live_i && fp_result};
  end

  // Classify FP32 results
  logic             fp_out;
  logic [7:0]       exponent;
  logic [ExpLsb-1:0] fraction;

  assign fp_out = live_o && fp_result_q[Stages-1];
  assign exponent = result_o[DataW-2:ExpLsb];
  assign fraction = result_o[ExpLsb-1:0];

  result_nan: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fp_out && exponent == ExpMax && fraction != '0);
  result_infinite: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fp_out && exponent == ExpMax && fraction == '0);
  result_subnormal: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fp_out && exponent == '0 && fraction != '0);
  result_positive_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fp_out && result_o == 32'h0000_0000);
  result_negative_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fp_out && result_o == 32'h8000_0000);
  result_rounded_on_tie: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tie_i);

  // Saturating conversions to integer
  f2i_signed_saturates_high: cover property (@(posedge clk_i) disable iff (!rst_ni)
    f2i_signed_high_i);
  f2i_signed_saturates_low: cover property (@(posedge clk_i) disable iff (!rst_ni)
    f2i_signed_low_i);
  f2i_unsigned_saturates_high: cover property (@(posedge clk_i) disable iff (!rst_ni)
    f2i_unsigned_high_i);
  f2i_unsigned_saturates_low: cover property (@(posedge clk_i) disable iff (!rst_ni)
    f2i_unsigned_low_i);

endmodule
