// FIFO ordering and count proof

module ksc_fifo_formal #(
    parameter  int unsigned Width  = 2,
    parameter  int unsigned Depth  = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i,
    input logic             track_i
);

  logic              push_ready;
  logic              pop_valid;
  logic [ Width-1:0] pop_data;
  logic [CountW-1:0] count;

  ksc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic push, pop;
  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  // Count accepted entries
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push) - CountW'(pop);
    end
  end

  // Follow one chosen entry from its push to its pop. A push in a flush cycle is dropped
  // with the rest, so it is never chosen.
  logic              tracked_q;
  logic [ Width-1:0] track_data_q;
  logic [CountW-1:0] ahead_q;
  logic              track_start;
  logic              track_pop;

  assign track_start = track_i && push && !flush_i && (!tracked_q || track_pop);
  assign track_pop   = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q    <= 1'b0;
      track_data_q <= '0;
      ahead_q      <= '0;
    end else if (flush_i) begin
      tracked_q <= 1'b0;
    end else if (track_start) begin
      tracked_q    <= 1'b1;
      track_data_q <= push_data_i;
      ahead_q      <= held_q - CountW'(pop);
    end else if (track_pop) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Check count, flags and the order of the chosen entry
  always @(posedge clk_i) begin
    if (!init_q) begin
      assert (count == held_q);
      assert (push_ready == (held_q != CountW'(Depth)));
      assert (pop_valid == (held_q != '0));
      assert (!tracked_q || (ahead_q < held_q));
      assert (!(tracked_q && ahead_q == '0) || (pop_data == track_data_q));
    end
  end
`else
  CountMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == held_q);
  ReadyWhenNotFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready == (held_q != CountW'(Depth)));
  ValidWhenNotEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid == (held_q != '0));
  TrackedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_q |-> ahead_q < held_q);
  TrackedLeavesInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_q && ahead_q == '0 |-> pop_data == track_data_q);
`endif

endmodule
