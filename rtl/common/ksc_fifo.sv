// Synchronous FIFO

module ksc_fifo #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 2,
  parameter type         data_t = logic [Width-1:0],
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              flush_i,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  data_t             push_data_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output data_t             pop_data_o,
  output logic [CountW-1:0] count_o
);

  `include "ksc_assert.svh"

  data_t [Depth-1:0] mem_q;
  logic [PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [CountW-1:0] count_q, count_d;
  logic push, pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Advance pointers with wrap at Depth
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wr_ptr_d = wr_ptr_q;
    count_d = count_q;
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push) begin
      wr_ptr_d = (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
    end
    case ({push, pop})
      2'b10:   count_d = count_q + 1'b1;
      2'b01:   count_d = count_q - 1'b1;
      default: count_d = count_q;
    endcase
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q <= count_d;
    end
  end

  // Store pushed data
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  `KSC_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `KSC_ASSERT(NoPushWhenFull, push_valid_i && !push_ready_o |-> !push)
  `KSC_ASSERT(PopOnlyWhenValid, pop |-> pop_valid_o)

endmodule
