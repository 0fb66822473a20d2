// Testbench classes

`include "ksc_tb_config.svh"

package ksc_tb_pkg;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_model_pkg::*;

  // Sub-cores of the core under test
  localparam int TbSubCores = `KSC_SUBCORES;

  `include "ksc_asm.svh"
  `include "ksc_kernel.svh"
  `include "ksc_agents.svh"
  `include "ksc_scoreboard.svh"
  `include "ksc_window_checker.svh"
  `include "ksc_env.svh"
  `include "ksc_top_tests.svh"
  `include "ksc_review_tests.svh"
  `include "ksc_target_tests.svh"
  `include "ksc_corner_tests.svh"
  `include "ksc_isolation_tests.svh"
  `include "ksc_mem_tests.svh"
  `include "ksc_random_tests.svh"
  `include "ksc_fault_tests.svh"
  `include "ksc_meet_tests.svh"
  `include "ksc_release_tests.svh"
  `include "ksc_isa_tests.svh"
  `include "ksc_subcore_tests.svh"
  `include "ksc_subcore_review_tests.svh"
  `include "ksc_share_tests.svh"
  `include "ksc_reclaim_tests.svh"

endpackage
