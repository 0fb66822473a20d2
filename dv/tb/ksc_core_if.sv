// Signals of the core under test

`include "ksc_tb_config.svh"

interface ksc_core_if
  import ksc_pkg::*;
(
  input logic clk
);

  localparam int unsigned SubCores = `KSC_SUBCORES;

  logic                            rst_n;
  int unsigned                     assert_failures;

  // Launch
  logic                            launch_valid;
  launch_t                         launch;
  logic         [NumParts-1:0]     launch_ready;

  // Completion
  logic                            done_valid;
  done_t                           done;
  logic                            done_ready;

  // Instruction cache, one port per sub-core
  logic         [SubCores-1:0]     icache_req_valid;
  icache_req_t  [SubCores-1:0]     icache_req;
  logic         [SubCores-1:0]     icache_req_ready;
  logic         [SubCores-1:0]     icache_rsp_valid;
  icache_rsp_t  [SubCores-1:0]     icache_rsp;
  logic         [SubCores-1:0]     icache_rsp_ready;
  logic         [SubCores-1:0]     icache_idle;

  // Memory
  logic                            mem_req_valid;
  mem_req_t                        mem_req;
  logic                            mem_req_ready;
  logic                            mem_rsp_valid;
  mem_rsp_t                        mem_rsp;
  logic                            mem_rsp_ready;
  logic                            mem_idle;

  // Configuration
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic         [ApbAddrW-1:0]     paddr;
  logic         [ApbDataW-1:0]     pwdata;
  logic         [ApbStrbW-1:0]     pstrb;
  logic         [2:0]              pprot;
  logic         [ApbDataW-1:0]     prdata;
  logic                            pready;
  logic                            pslverr;

  // Faults and trace
  part_status_t [NumParts-1:0]     fault_status;
  logic         [NumParts-1:0]     irq;
  retire_t      [SubCores-1:0][NumRetire-1:0] retire;

  // Totals that the random tests publish for their cover points
  int unsigned                     stat_quota[NumParts];
  int unsigned                     stat_depth;
  int unsigned                     stat_resident;
  int unsigned                     stat_lines_one;
  int unsigned                     stat_lines_warp;
  int unsigned                     stat_kills;
  int unsigned                     stat_drains;
  int unsigned                     stat_single;
  int unsigned                     stat_double;
  int unsigned                     stat_mask;
  int unsigned                     stat_resets;
  int unsigned                     stat_icache_gaps;

  // Hold every output request until it is taken
  done_held: assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_ready |=> done_valid && $stable(done))
    else begin
      assert_failures++;
      $error("done_valid_o dropped or done_o changed before done_ready_i");
    end

  for (genvar s = 0; s < SubCores; s++) begin : g_icache
    icache_req_held: assert property (@(posedge clk) disable iff (!rst_n)
      icache_req_valid[s] && !icache_req_ready[s] |=> icache_req_valid[s] && $stable(icache_req[s]))
      else begin
        assert_failures++;
        $error("icache request of sub-core %0d dropped or changed before it was taken", s);
      end

    retire_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({retire[s][0].valid, retire[s][1].valid, retire[s][2].valid, retire[s][3].valid}))
      else begin
        assert_failures++;
        $error("a retire valid of sub-core %0d is unknown", s);
      end
  end

  mem_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(mem_req))
    else begin
      assert_failures++;
      $error("memory request dropped or changed before it was taken");
    end

  // Keep control outputs known outside reset
  outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({launch_ready, done_valid, icache_req_valid, icache_rsp_ready, mem_req_valid,
                 mem_rsp_ready, pready, irq, fault_status}))
    else begin
      assert_failures++;
      $error("a control output is unknown");
    end

  // Refuse transfers while in reset
  idle_in_reset: assert property (@(posedge clk)
    !rst_n |-> launch_ready == '0 && !done_valid && icache_req_valid == '0 && !mem_req_valid)
    else begin
      assert_failures++;
      $error("a port offers a transfer during reset at %0t: launch_ready %b done %b icache %b mem %b", $time,
             $sampled(launch_ready), $sampled(done_valid), $sampled(icache_req_valid),
             $sampled(mem_req_valid));
    end

  // Check the asynchronous reset acts before the next clock edge
  always @(negedge rst_n) begin
    #1;
    if (!rst_n && (launch_ready !== '0 || done_valid !== 1'b0 || icache_req_valid !== '0 ||
                   mem_req_valid !== 1'b0)) begin
      assert_failures++;
      $error("outputs not idle 1 ns after rst_ni fell at %0t: launch_ready %b done %b icache %b mem %b",
             $time - 1, launch_ready, done_valid, icache_req_valid, mem_req_valid);
    end
  end

  // Count edges until the core's reset release (two synchronizer stages and one unit stage) is seen
  // at a sampling edge
  int unsigned release_edges;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 4) release_edges <= release_edges + 1;
  end

  // Take a memory response in every cycle from the first one after the units' release edge
  mem_rsp_always_ready: assert property (@(posedge clk) disable iff (!rst_n)
    release_edges >= 3 |-> mem_rsp_ready === 1'b1)
    else begin
      assert_failures++;
      $error("mem_rsp_ready_o low at %0t, after the memory pipe left reset", $time);
    end

  // Answer every APB access at once once the core is out of reset
  apb_no_wait: assert property (@(posedge clk) disable iff (!rst_n || release_edges < 4)
    psel && penable |-> pready)
    else begin
      assert_failures++;
      $error("pready_o low in an access phase");
    end

endinterface
