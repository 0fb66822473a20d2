// FMA product and addend reduction

module ksc_fma_sum #(
    parameter int unsigned SigW = 24,
    parameter int unsigned IntW = 32,
    parameter int unsigned ProdLsb = 3,
    parameter int unsigned SumW = 77,
    parameter int unsigned ShiftW = 7,
    parameter int unsigned GroupW = 6,
    localparam int unsigned WideW = SumW + 1,
    localparam int unsigned Groups = WideW / GroupW
) (
    input  logic [  SigW-1:0] sig_a_i,
    input  logic [  SigW-1:0] sig_b_i,
    input  logic [  IntW-1:0] int_i,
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

  // Count the rows left after some levels of 3:2 counters
  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned count;
    count = Rows;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  // Count the levels that leave two rows
  function automatic int unsigned levels_to_two();
    int unsigned level, count;
    level = 0;
    count = Rows;
    while (count > 2) begin
      count = (count / 3) * 2 + count % 3;
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels = levels_to_two();

  logic [WideW-1:0] prod_sum, prod_carry;

  // Form the product rows in the sum field, then reduce three rows to two at each level
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    logic [WideW-1:0] rows[Rows];

    if (l == 0) begin : g_form
      for (genvar r = 0; r < SigW; r++) begin : g_row
        assign rows[r] = WideW'(sig_a_i & {SigW{sig_b_i[r]}}) << (r + ProdLsb);
      end
      assign rows[SigW] = WideW'(int_i) << ProdLsb;
    end else begin : g_reduce
      localparam int unsigned In = rows_at(l - 1);
      localparam int unsigned Triples = In / 3;

      for (genvar g = 0; g < Triples; g++) begin : g_count
        logic [WideW-1:0] x, y, z;
        assign x = g_level[l-1].rows[3*g];
        assign y = g_level[l-1].rows[3*g+1];
        assign z = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = x ^ y ^ z;
        assign rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar r = 3 * Triples; r < In; r++) begin : g_pass
        assign rows[r-Triples] = g_level[l-1].rows[r];
      end
      for (genvar r = rows_at(l); r < Rows; r++) begin : g_idle
        assign rows[r] = '0;
      end
    end
  end

  assign prod_sum   = g_level[Levels].rows[0];
  assign prod_carry = g_level[Levels].rows[1];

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
