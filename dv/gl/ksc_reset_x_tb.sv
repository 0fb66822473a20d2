// Reset from unknown values

module ksc_reset_x_tb;

  import ksc_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 200;

  // The netlist is synthesized with the core's default sub-core count
  localparam int unsigned SubCores = 2;

  logic clk = 1'b0;
  logic rst_n;

  // Run a 10 ns clock
  always #5 clk = ~clk;

  // Idle inputs
  logic                                launch_valid = 1'b0;
  launch_t                             launch = '0;
  logic                                done_ready = 1'b1;
  logic         [SubCores-1:0]         icache_req_ready = '1;
  logic         [SubCores-1:0]         icache_rsp_valid = '0;
  icache_rsp_t  [SubCores-1:0]         icache_rsp = '0;
  logic         [SubCores-1:0]         icache_idle = '1;
  logic                                mem_req_ready = 1'b1;
  logic                                mem_rsp_valid = 1'b0;
  mem_rsp_t                            mem_rsp = '0;
  logic                                mem_idle = 1'b1;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic         [ApbAddrW-1:0]         paddr = '0;
  logic         [ApbDataW-1:0]         pwdata = '0;
  logic         [ApbStrbW-1:0]         pstrb = '0;
  logic         [2:0]                  pprot = '0;

  // Outputs
  logic         [NumParts-1:0]         launch_ready;
  logic                                done_valid;
  done_t                               done;
  logic         [SubCores-1:0]         icache_req_valid;
  icache_req_t  [SubCores-1:0]         icache_req;
  logic         [SubCores-1:0]         icache_rsp_ready;
  logic                                mem_req_valid;
  mem_req_t                            mem_req;
  logic                                mem_rsp_ready;
  logic         [ApbDataW-1:0]         prdata;
  logic                                pready;
  logic                                pslverr;
  part_status_t [NumParts-1:0]         fault_status;
  logic         [NumParts-1:0]         irq;
  retire_t      [SubCores-1:0][NumRetire-1:0] retire;

  ksc_core dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .launch_valid_i    (launch_valid),
    .launch_i          (launch),
    .launch_ready_o    (launch_ready),
    .done_valid_o      (done_valid),
    .done_o            (done),
    .done_ready_i      (done_ready),
    .icache_req_valid_o(icache_req_valid),
    .icache_req_o      (icache_req),
    .icache_req_ready_i(icache_req_ready),
    .icache_rsp_valid_i(icache_rsp_valid),
    .icache_rsp_i      (icache_rsp),
    .icache_rsp_ready_o(icache_rsp_ready),
    .icache_idle_i     (icache_idle),
    .mem_req_valid_o   (mem_req_valid),
    .mem_req_o         (mem_req),
    .mem_req_ready_i   (mem_req_ready),
    .mem_rsp_valid_i   (mem_rsp_valid),
    .mem_rsp_i         (mem_rsp),
    .mem_rsp_ready_o   (mem_rsp_ready),
    .mem_idle_i        (mem_idle),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (pprot),
    .prdata_o          (prdata),
    .pready_o          (pready),
    .pslverr_o         (pslverr),
    .fault_status_o    (fault_status),
    .irq_o             (irq),
    .retire_o          (retire)
  );

  int unsigned errors = 0;

  // Report one control output that holds an unknown bit
  task automatic check(string name, logic [1023:0] value, int unsigned cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("[reset_x] cycle %0d after reset: %s is %0b", cycle, name, value);
    end
  endtask

  initial begin
    // Assert the reset from time zero, with every register unknown
    rst_n = 1'b0;
    $display("[reset_x] reset asserted for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[reset_x] reset released, checking control outputs for %0d cycles", CheckCycles);

    // Sample every control output in the middle of each cycle
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      check("launch_ready_o", 1024'(launch_ready), cycle);
      check("done_valid_o", 1024'(done_valid), cycle);
      check("icache_req_valid_o", 1024'(icache_req_valid), cycle);
      check("icache_rsp_ready_o", 1024'(icache_rsp_ready), cycle);
      check("mem_req_valid_o", 1024'(mem_req_valid), cycle);
      check("mem_rsp_ready_o", 1024'(mem_rsp_ready), cycle);
      check("pready_o", 1024'(pready), cycle);
      check("pslverr_o", 1024'(pslverr), cycle);
      check("fault_status_o", 1024'(fault_status), cycle);
      check("irq_o", 1024'(irq), cycle);
      for (int s = 0; s < SubCores; s++) begin
        for (int i = 0; i < NumRetire; i++) begin
          check($sformatf("retire_o[%0d][%0d].valid", s, i), 1024'(retire[s][i].valid), cycle);
        end
      end
      @(negedge clk);
    end

    if (errors == 0) $display("TEST reset_x PASSED");
    else $error("TEST reset_x FAILED: %0d unknown control samples", errors);
    $finish;
  end

endmodule
