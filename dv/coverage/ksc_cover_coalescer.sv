// Test-plan cover points of the memory coalescer

module ksc_cover_coalescer
  import ksc_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 start_i,
  input part_t                start_ctx_i,
  input logic                 line_i,
  input part_t                line_ctx_i,
  input logic                 last_line_i
);

  localparam int unsigned CountW = 6;

  // Count the lines of each instruction
  logic [NumParts-1:0][CountW-1:0] lines_q;
  logic [CountW-1:0]               lines;

  assign lines = lines_q[line_ctx_i] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
    end else begin
      if (line_i) begin
        lines_q[line_ctx_i] <= lines;
      end
      if (start_i) begin
        lines_q[start_ctx_i] <= '0;
      end
    end
  end

  lines_one: cover property (@(posedge clk_i) disable iff (!rst_ni)
    line_i && last_line_i && lines == 1);
  lines_several: cover property (@(posedge clk_i) disable iff (!rst_ni)
    line_i && last_line_i && lines > 1 && lines < CountW'(WarpSize));
  lines_warp: cover property (@(posedge clk_i) disable iff (!rst_ni)
    line_i && last_line_i && lines == CountW'(WarpSize));

endmodule
