// Top-level testbench

`include "ksc_tb_config.svh"

module ksc_tb;

  import ksc_pkg::*;
  import ksc_tb_pkg::*;

  logic clk = 0;

  // Run a 10 ns clock
  always #5 clk = ~clk;

  ksc_core_if bus (.clk(clk));

  // Leave out the parameter for a synthesized netlist, which has none and holds two sub-cores
`ifdef KSC_GATE_LEVEL
  `define KSC_DUT_PARAMS
`else
  `define KSC_DUT_PARAMS #(.SubCores(TbSubCores))
`endif

  ksc_core `KSC_DUT_PARAMS dut (
    .clk_i             (clk),
    .rst_ni            (bus.rst_n),
    .launch_valid_i    (bus.launch_valid),
    .launch_i          (bus.launch),
    .launch_ready_o    (bus.launch_ready),
    .done_valid_o      (bus.done_valid),
    .done_o            (bus.done),
    .done_ready_i      (bus.done_ready),
    .icache_req_valid_o(bus.icache_req_valid),
    .icache_req_o      (bus.icache_req),
    .icache_req_ready_i(bus.icache_req_ready),
    .icache_rsp_valid_i(bus.icache_rsp_valid),
    .icache_rsp_i      (bus.icache_rsp),
    .icache_rsp_ready_o(bus.icache_rsp_ready),
    .icache_idle_i     (bus.icache_idle),
    .mem_req_valid_o   (bus.mem_req_valid),
    .mem_req_o         (bus.mem_req),
    .mem_req_ready_i   (bus.mem_req_ready),
    .mem_rsp_valid_i   (bus.mem_rsp_valid),
    .mem_rsp_i         (bus.mem_rsp),
    .mem_rsp_ready_o   (bus.mem_rsp_ready),
    .mem_idle_i        (bus.mem_idle),
    .psel_i            (bus.psel),
    .penable_i         (bus.penable),
    .pwrite_i          (bus.pwrite),
    .paddr_i           (bus.paddr),
    .pwdata_i          (bus.pwdata),
    .pstrb_i           (bus.pstrb),
    .pprot_i           (bus.pprot),
    .prdata_o          (bus.prdata),
    .pready_o          (bus.pready),
    .pslverr_o         (bus.pslverr),
    .fault_status_o    (bus.fault_status),
    .irq_o             (bus.irq),
    .retire_o          (bus.retire)
  );

  initial begin
    automatic string name = "smoke";
    int      seed;
    ksc_env  env;
    ksc_test test;
    bit      passed;

    void'($value$plusargs("TEST=%s", name));
    seed = $urandom();
    void'($value$plusargs("SEED=%d", seed));
    $display("[tb] test %s, stimulus seed %0d, %0d sub-cores", name, seed, TbSubCores);
    env = new(bus, seed);
    case (name)
      "smoke": begin
        automatic ksc_smoke_test t = new(env);
        test = t;
      end
      "random": begin
        automatic ksc_random_test t = new(env);
        test = t;
      end
      "reset": begin
        automatic ksc_reset_test t = new(env);
        test = t;
      end
      "traps": begin
        automatic ksc_traps_test t = new(env);
        test = t;
      end
      "barrier": begin
        automatic ksc_barrier_test t = new(env);
        test = t;
      end
      "apb": begin
        automatic ksc_apb_test t = new(env);
        test = t;
      end
      "throughput": begin
        automatic ksc_throughput_test t = new(env);
        test = t;
      end
      default: begin
        test = review_test(name, env);
        if (test == null) test = fault_test(name, env);
        if (test == null) test = meet_test(name, env);
        if (test == null) test = release_test(name, env);
        if (test == null) test = random_test(name, env);
        if (test == null) test = isa_test(name, env);
        if (test == null) test = subcore_test(name, env);
        if (test == null) test = subcore_review_test(name, env);
        if (test == null) test = share_test(name, env);
        if (test == null) test = reclaim_test(name, env);
        if (test == null) $fatal(1, "unknown test %s", name);
      end
    endcase
    test.run();
    passed = test.report();
    if (!passed) $error("test %s failed", name);
    $finish;
  end

endmodule
