// FMA product and addend reduction

module ksc_fma_sum
  import ksc_pkg::DataW;
#(
    // Binary32 significand, the sum field of the lane and its carry groups
    localparam int unsigned SigW = 24,
    localparam int unsigned ProdLsb = 3,
    localparam int unsigned SumW = 77,
    localparam int unsigned ShiftW = 7,
    localparam int unsigned GroupW = 6,
    localparam int unsigned WideW = SumW + 1,
    localparam int unsigned Groups = WideW / GroupW
) (
    input  logic [  SigW-1:0] sig_a_i,
    input  logic [  SigW-1:0] sig_b_i,
    input  logic [ DataW-1:0] int_i,
    input  logic [  SigW-1:0] shift_sig_i,
    input  logic [ShiftW-1:0] shift_i,
    input  logic              sub_i,
    output logic [ WideW-1:0] half_sum_o,
    output logic [ WideW-1:0] carry_gen_o,
    output logic [Groups-1:0] group_gen_o,
    output logic [Groups-1:0] group_prop_o
);

  localparam int unsigned AlignW = SumW + SigW;

  // Product rows: one per significand bit of b and the integer source of a conversion
  localparam int unsigned Rows = SigW + 1;

  logic [Rows-1:0][WideW-1:0] rows;
  logic [WideW-1:0] prod_sum, prod_carry;

  // Form the product rows in the sum field, then reduce them to two words
  for (genvar r = 0; r < SigW; r++) begin : g_row
    assign rows[r] = WideW'(sig_a_i & {SigW{sig_b_i[r]}}) << (r + ProdLsb);
  end
  assign rows[SigW] = WideW'(int_i) << ProdLsb;

  ksc_csa_tree #(
      .Width(WideW),
      .Rows (Rows)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  // Shift the addend or the converted significand right
  logic [AlignW-1:0] aligned;
  logic [  SumW-1:0] add_field;
  logic [ WideW-1:0] add_word;

  assign aligned   = {shift_sig_i, SumW'(0)} >> shift_i;

  // Fold the dropped addend bits into the lowest bit
  assign add_field = {aligned[AlignW-1-:SumW-1], aligned[SigW] | (|aligned[SigW-1:0])};

  // Complement the addend of a subtraction, whose missing one the adder adds back
  assign add_word  = sub_i ? {1'b0, ~add_field} : {1'b0, add_field};

  // Reduce product and addend to two words
  logic [WideW-1:0] sum_word, carry_word;

  assign sum_word = prod_sum ^ prod_carry ^ add_word;
  assign carry_word = ((prod_sum & prod_carry) | (prod_sum & add_word) | (prod_carry & add_word)) << 1;

  // Form the carry generate and propagate of each group
  // The adder then carries across 13 groups instead of 78 bits.
  always_comb begin
    for (int unsigned k = 0; k < Groups; k++) begin
      group_gen_o[k]  = 1'b0;
      group_prop_o[k] = 1'b1;
      for (int unsigned j = k * GroupW; j < (k + 1) * GroupW; j++) begin
        group_gen_o[k] = (sum_word[j] & carry_word[j]) |
                         ((sum_word[j] ^ carry_word[j]) & group_gen_o[k]);
        group_prop_o[k] = group_prop_o[k] & (sum_word[j] ^ carry_word[j]);
      end
    end
  end

  assign half_sum_o  = sum_word ^ carry_word;
  assign carry_gen_o = sum_word & carry_word;

endmodule
