// Carry-save reduction to two words

module ksc_csa_tree #(
    parameter int unsigned Width = 32,
    parameter int unsigned Rows  = 3
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            carry_o
);

  `include "ksc_assert.svh"

  // Count the rows left after some levels of 3:2 counters
  // Each level turns every three rows into two and passes the rest on.
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = Rows;
    for (int unsigned l = 0; l < levels; l++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  // Count the levels down to two rows
  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    for (int unsigned count = Rows; count > 2; count = count - count / 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  // Take the rows, then reduce three rows to two at each level
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    logic [Width-1:0] rows[Rows];

    if (l == 0) begin : g_take
      for (genvar r = 0; r < Rows; r++) begin : g_row
        assign rows[r] = rows_i[r];
      end
    end else begin : g_reduce
      localparam int unsigned In = rows_after(l - 1);
      localparam int unsigned Triples = In / 3;

      for (genvar g = 0; g < Triples; g++) begin : g_count
        logic [Width-1:0] x, y, z;
        assign x = g_level[l-1].rows[3*g];
        assign y = g_level[l-1].rows[3*g+1];
        assign z = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = x ^ y ^ z;
        assign rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar r = 3 * Triples; r < In; r++) begin : g_pass
        assign rows[r-Triples] = g_level[l-1].rows[r];
      end
      for (genvar r = rows_after(l); r < Rows; r++) begin : g_idle
        assign rows[r] = '0;
      end
    end
  end

  assign sum_o   = g_level[Levels].rows[0];
  assign carry_o = g_level[Levels].rows[1];

endmodule
