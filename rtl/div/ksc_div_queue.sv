// Divergence partition queue

module ksc_div_queue
  import ksc_pkg::*;
#(
    parameter  int unsigned Depth  = NumSlots,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     older_valid_i,
  input  div_ticket_t              older_i,
  input  logic                     newer_valid_i,
  input  div_ticket_t              newer_i,
  output logic                     head_valid_o,
  output div_ticket_t              head_o,
  input  logic                     pop_i,
  output logic        [CountW-1:0] count_o
);

  `include "ksc_assert.svh"

div_ticket_t [Depth-1:0] mem_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [1:0] push_count;
  logic pop;
  div_ticket_t first;
  logic [PtrW-1:0] second_ptr;

  assign head_valid_o = (count_q != '0);
  assign head_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign pop = pop_i && head_valid_o;
  assign push_count = 2'(older_valid_i) + 2'(newer_valid_i);
  assign first = older_valid_i ? older_i : newer_i;
  assign second_ptr = wr_ptr_q + 1'b1;

  // Advance the pointers, which wrap at the power-of-two depth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
      count_q  <= count_q + CountW'(push_count) - CountW'(pop);
    end
  end

  // Store the returning walk ahead of the new arrival
  always_ff @(posedge clk_i) begin
    if (older_valid_i || newer_valid_i) begin
      mem_q[wr_ptr_q] <= first;
    end
    if (older_valid_i && newer_valid_i) begin
      mem_q[second_ptr] <= newer_i;
    end
  end

  `KSC_ASSERT(DepthPowerOfTwo, (1 << PtrW) == Depth)
  `KSC_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `KSC_ASSERT(NoOverflow, (32'(count_q) + 32'(push_count) - 32'(pop)) <= Depth)
  `KSC_ASSERT_IF(PopOnlyWhenValid, pop_i, head_valid_o)

endmodule
