// Age matrix property run with random stimulus

module tb_ksc_age_matrix_formal;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alloc_valid;
  logic [1:0] alloc_idx;

  ksc_age_matrix_formal #(
      .N(4)
  ) u_props (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_valid_i(alloc_valid),
      .alloc_idx_i  (alloc_idx)
  );

  always #5 clk = ~clk;

  // Allocate random entries, sometimes back to back on one index
  initial begin
    alloc_valid = 1'b0;
    alloc_idx   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("age matrix properties: %0d random cycles at N = 4", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      alloc_valid = ($urandom_range(2) != 0);
      if ($urandom_range(3) != 0) begin
        alloc_idx = 2'($urandom);
      end
    end
    $display("age matrix properties: done");
    $finish;
  end

endmodule
