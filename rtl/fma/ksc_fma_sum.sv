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

  // Rows left after each level of 3:2 counters, down to the two words
  // Each level turns every three rows into two and passes the rest on.
  localparam int unsigned Levels = 7;
  localparam int unsigned RowsAt[Levels+1] = '{25, 17, 12, 8, 6, 4, 3, 2};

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
      localparam int unsigned In = RowsAt[l-1];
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
      for (genvar r = RowsAt[l]; r < Rows; r++) begin : g_idle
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
