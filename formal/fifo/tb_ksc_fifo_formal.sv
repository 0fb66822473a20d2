// FIFO property run with random stimulus

module tb_ksc_fifo_formal;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush, push_valid, pop_ready, track;
  logic [1:0] push_data;
  logic [1:0] push_data4;
  logic flush4, push_valid4, pop_ready4, track4;

  ksc_fifo_formal #(
      .Width(2),
      .Depth(3)
  ) u_depth3 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .pop_ready_i (pop_ready),
      .track_i     (track)
  );

  ksc_fifo_formal #(
      .Width(2),
      .Depth(4)
  ) u_depth4 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush4),
      .push_valid_i(push_valid4),
      .push_data_i (push_data4),
      .pop_ready_i (pop_ready4),
      .track_i     (track4)
  );

  always #5 clk = ~clk;

  // Drive random traffic, with rare flushes and bursts of either side
  initial begin
    {flush, push_valid, pop_ready, track, push_data} = '0;
    {flush4, push_valid4, pop_ready4, track4, push_data4} = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("fifo properties: %0d random cycles at depths 3 and 4", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      flush       = ($urandom_range(99) == 0);
      push_valid  = ($urandom_range(3) != 0) ^ (c[9:8] == 2'd1);
      pop_ready   = ($urandom_range(3) != 0) ^ (c[9:8] == 2'd2);
      track       = $urandom_range(1);
      push_data   = 2'($urandom);
      flush4      = ($urandom_range(199) == 0);
      push_valid4 = $urandom_range(1);
      pop_ready4  = $urandom_range(1);
      track4      = $urandom_range(1);
      push_data4  = 2'($urandom);
    end
    $display("fifo properties: done");
    $finish;
  end

endmodule
