// Test-plan cover points of the deep random tests

module ksc_cover_random
  import ksc_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         mem_req_valid_i,
  input logic                         mem_req_ready_i,
  input mem_req_t                     mem_req_i,
  input logic                         mem_rsp_valid_i,
  input logic                         mem_rsp_ready_i,
  input mem_rsp_t                     mem_rsp_i,
  input logic                         icache_req_valid_i,
  input logic                         icache_req_ready_i,
  input logic                         done_valid_i,
  input logic                         done_ready_i,
  input logic        [NumParts-1:0]   launch_ready_i,
  input int unsigned                  quota_i[NumParts],
  input int unsigned                  depth_i,
  input int unsigned                  resident_i,
  input int unsigned                  lines_one_i,
  input int unsigned                  lines_warp_i,
  input int unsigned                  kills_i,
  input int unsigned                  drains_i,
  input int unsigned                  single_i,
  input int unsigned                  double_i,
  input int unsigned                  mask_i,
  input int unsigned                  resets_i,
  input int unsigned                  icache_gaps_i
);

  localparam int unsigned LongLatency = 400;
  localparam int unsigned ResidentMin = 24;

  // Count memory tags held, from the port handshakes alone
  logic        [NumMemTags-1:0] held_q;
  part_t       [NumMemTags-1:0] owner_q;
  longint                       taken_q [NumMemTags];
  longint                       cycle_q;
  int unsigned                  held;
  int unsigned                  held_by[NumParts];
  logic                         take;
  logic                         answer;
  longint                       latency;

  assign take = mem_req_valid_i && mem_req_ready_i;
  assign answer = mem_rsp_valid_i && mem_rsp_ready_i && held_q[mem_rsp_i.tag];
  assign latency = cycle_q - taken_q[mem_rsp_i.tag];

  always_comb begin
    held = 0;
    for (int p = 0; p < NumParts; p++) held_by[p] = 0;
    for (int t = 0; t < NumMemTags; t++)
      if (held_q[t]) begin
        held++;
        held_by[owner_q[t]]++;
      end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      owner_q <= '0;
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (answer) held_q[mem_rsp_i.tag] <= 1'b0;
      if (take) begin
        held_q[mem_req_i.tag]  <= 1'b1;
        owner_q[mem_req_i.tag] <= mem_req_i.part;
        taken_q[mem_req_i.tag] <= cycle_q;
      end
    end
  end

  // Tags and quotas
  tags_all: cover property (@(posedge clk_i) disable iff (!rst_ni) held == NumMemTags);
  quota_part0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    quota_i[0] != 0 && held_by[0] == quota_i[0]);
  quota_part1: cover property (@(posedge clk_i) disable iff (!rst_ni)
    quota_i[1] != 0 && held_by[1] == quota_i[1]);
  quota_part2: cover property (@(posedge clk_i) disable iff (!rst_ni)
    quota_i[2] != 0 && held_by[2] == quota_i[2]);
  quota_part3: cover property (@(posedge clk_i) disable iff (!rst_ni)
    quota_i[3] != 0 && held_by[3] == quota_i[3]);

  // Latencies at both ends of the range. A response that the memory presents in the cycle after it took
  // the request meets its handshake two edges after the request's
  latency_one: cover property (@(posedge clk_i) disable iff (!rst_ni) answer && latency == 2);
  latency_long: cover property (@(posedge clk_i) disable iff (!rst_ni) answer && latency >= LongLatency);

  // Backpressure seen at each port
  icache_req_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    icache_req_valid_i && !icache_req_ready_i);
  icache_rsp_gap: cover property (@(posedge clk_i) disable iff (!rst_ni) icache_gaps_i > 0);
  mem_req_held: cover property (@(posedge clk_i) disable iff (!rst_ni) mem_req_valid_i && !mem_req_ready_i);
  mem_rsp_held: cover property (@(posedge clk_i) disable iff (!rst_ni) mem_rsp_valid_i && !mem_rsp_ready_i);
  done_held: cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i && !done_ready_i);
  all_parts_ready: cover property (@(posedge clk_i) disable iff (!rst_ni) launch_ready_i == '1);

  // Ranges counted by the testbench from the retire trace
  depth_full: cover property (@(posedge clk_i) disable iff (!rst_ni) depth_i == StackDepth);
  resident_many: cover property (@(posedge clk_i) disable iff (!rst_ni) resident_i >= ResidentMin);
  lines_one: cover property (@(posedge clk_i) disable iff (!rst_ni) lines_one_i > 0);
  lines_warp: cover property (@(posedge clk_i) disable iff (!rst_ni) lines_warp_i > 0);

  // Events in mid-traffic
  kill_done: cover property (@(posedge clk_i) disable iff (!rst_ni) kills_i > 0);
  drain_done: cover property (@(posedge clk_i) disable iff (!rst_ni) drains_i > 0);
  single_injected: cover property (@(posedge clk_i) disable iff (!rst_ni) single_i > 0);
  double_injected: cover property (@(posedge clk_i) disable iff (!rst_ni) double_i > 0);
  mask_injected: cover property (@(posedge clk_i) disable iff (!rst_ni) mask_i > 0);
  core_reset: cover property (@(posedge clk_i) disable iff (!rst_ni) resets_i > 0);

endmodule
