// Safety manager testbench

module tb_ksc_safety #(
    parameter int unsigned SubCores = 1
);

  import ksc_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam time InputDelay = 1ns;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegScrub = 12'h008;
  localparam logic [11:0] RegOwner0 = 12'h00C;
  localparam logic [11:0] RegOwner1 = 12'h010;
  localparam logic [11:0] RegInjectRf = 12'h014;
  localparam logic [11:0] RegInjectMask = 12'h018;
  localparam logic [11:0] RegUnowned = 12'h01C;
  localparam logic [11:0] RegWindow = 12'h020;
  localparam logic [11:0] RegOwner2 = 12'h024;
  localparam logic [11:0] RegOwner3 = 12'h028;
  localparam logic [11:0] RegCtrl = 12'h00;
  localparam logic [11:0] RegCmd = 12'h04;
  localparam logic [11:0] RegState = 12'h08;
  localparam logic [11:0] RegFault = 12'h0C;
  localparam logic [11:0] RegBudget = 12'h10;
  localparam logic [11:0] RegCuMin = 12'h14;
  localparam logic [11:0] RegTagQuota = 12'h18;
  localparam logic [11:0] RegRegion = 12'h1C;
  localparam logic [11:0] RegWdStarve = 12'h20;
  localparam logic [11:0] RegWdProgress = 12'h24;
  localparam logic [11:0] RegEcc = 12'h28;
  localparam logic [11:0] RegIssued = 12'h2C;
  localparam logic [11:0] RegReclaimed = 12'h30;
  localparam logic [11:0] RegTags = 12'h34;

  localparam int unsigned StDisabled = 0;
  localparam int unsigned StRunning = 1;
  localparam int unsigned StDraining = 2;
  localparam int unsigned StKilling = 3;
  localparam int unsigned StHalting = 4;
  localparam int unsigned StHalted = 5;

  // Fault reporting goal in cycles and the specification's limit
  localparam int unsigned ReportGoal = 2;
  localparam int unsigned ReportLimit = 16;

  // Fields of the second sub-core
  localparam logic [31:0] StatusSubcore1 = (SubCores > 1) ? 32'h2 : 32'h0;
  localparam int unsigned InjectRfSubcore = 28;
  localparam int unsigned InjectMaskSubcore = 10;
  localparam int unsigned StateSubcore = 7;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbStrbW-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  part_cfg_t [NumParts-1:0] part_cfg;
  logic [NumParts-1:0] part_flush;
  core_cfg_t [SubCores-1:0] core_cfg;
  rf_inject_t [SubCores-1:0] rf_inject;
  mask_inject_t [SubCores-1:0] mask_inject;
  logic [SubCores-1:0] rf_init_done;
  logic [SubCores-1:0] inject_busy;
  logic [NumParts-1:0] part_resident;
  logic [NumParts-1:0] part_busy;
  logic [SubCores-1:0][NumParts-1:0] region_zeroed;
  logic [SubCores-1:0][NumParts-1:0] clear_held;
  fault_evt_t [SubCores-1:0][NumFaultSrc-1:0] fault_evt;
  logic [SubCores-1:0][NumParts-1:0] ecc_corrected;
  logic [SubCores-1:0][NumParts-1:0] starve_wd;
  logic [SubCores-1:0][NumParts-1:0] progress_wd;
  logic [SubCores-1:0][NumParts-1:0][BudgetW-1:0] issued;
  logic [SubCores-1:0][NumParts-1:0][BudgetW-1:0] reclaimed;
  logic [NumParts-1:0][TagCountW-1:0] tags_held;
  part_status_t [NumParts-1:0] fault_status;
  logic [NumParts-1:0] irq;

  int errors = 0;
  int checks = 0;

  ksc_safety #(
      .SubCores(SubCores)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .part_cfg_o     (part_cfg),
      .part_flush_o   (part_flush),
      .core_cfg_o     (core_cfg),
      .rf_inject_o    (rf_inject),
      .mask_inject_o  (mask_inject),
      .rf_init_done_i (rf_init_done),
      .inject_busy_i  (inject_busy),
      .part_resident_i(part_resident),
      .part_busy_i    (part_busy),
      .region_zeroed_i(region_zeroed),
      .fault_evt_i    (fault_evt),
      .ecc_corrected_i(ecc_corrected),
      .starve_wd_i    (starve_wd),
      .progress_wd_i  (progress_wd),
      .issued_i       (issued),
      .reclaimed_i    (reclaimed),
      .tags_held_i    (tags_held),
      .fault_status_o (fault_status),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Model each sub-core's region clear, which ends in the second cycle of RUNNING unless the test
  // holds it, and is forgotten once the partition is neither RUNNING nor DRAINING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_zeroed <= '0;
    end else begin
      for (int sc = 0; sc < SubCores; sc++) begin
        for (int p = 0; p < NumParts; p++) begin
          region_zeroed[sc][p] <= (part_cfg[p].state inside {PART_RUNNING, PART_DRAINING}) &&
                                  (region_zeroed[sc][p] || !clear_held[sc][p]);
        end
      end
    end
  end

  // Count injection pulses per sub-core and keep the last payload. A pulse lasts one cycle.
  int rf_pulses[SubCores];
  int mask_pulses[SubCores];
  rf_inject_t rf_last[SubCores];
  mask_inject_t mask_last[SubCores];
  rf_inject_t rf_got[SubCores];
  mask_inject_t mask_got[SubCores];
  int pulse_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int sc = 0; sc < SubCores; sc++) begin
        if (rf_inject[sc].valid === 1'b1) begin
          if (rf_last[sc].valid === 1'b1) begin
            pulse_errors++;
            $error("register-file injection of sub-core %0d high for two cycles", sc);
          end
          rf_pulses[sc]++;
          rf_got[sc] = rf_inject[sc];
        end
        if (mask_inject[sc].valid === 1'b1) begin
          if (mask_last[sc].valid === 1'b1) begin
            pulse_errors++;
            $error("mask injection of sub-core %0d high for two cycles", sc);
          end
          mask_pulses[sc]++;
          mask_got[sc] = mask_inject[sc];
        end
        rf_last[sc]   <= rf_inject[sc];
        mask_last[sc] <= mask_inject[sc];
      end
    end
  end

  // Check the registered flush against the state on every edge
  int flush_errors = 0;
  int flush_cycles = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumParts; p++) begin
        if (part_flush[p] === 1'b1) flush_cycles++;
        if (part_flush[p] !== (part_cfg[p].state inside {PART_KILLING, PART_HALTING})) begin
          flush_errors++;
          $error("partition %0d flush %b in state %0d", p, part_flush[p], part_cfg[p].state);
        end
      end
    end
  end

  // Compare one value
  task automatic check(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %08h, expected %08h", what, got, want);
    end
  endtask

  function automatic logic [11:0] part_reg(int p, logic [11:0] offset);
    return 12'h100 + 12'(p * 'h40) + offset;
  endfunction

  // One APB transfer, returning read data and the error flag
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                     output logic err);
    @(posedge clk);
    #InputDelay;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = prot;
    @(posedge clk);
    #InputDelay;
    penable = 1'b1;
    #InputDelay;
    if (pready !== 1'b1) begin
      errors++;
      $error("PREADY low at %03h", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #InputDelay;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic want_err = 1'b0,
                    logic [3:0] strb = 4'hF, logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, prot, rdata, err);
    check($sformatf("PSLVERR of write %03h", addr), 32'(err), 32'(want_err));
  endtask

  task automatic rd(logic [11:0] addr, logic [31:0] want, logic want_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, 4'h0, 3'b000, rdata, err);
    check($sformatf("PSLVERR of read %03h", addr), 32'(err), 32'(want_err));
    if (!want_err) begin
      check($sformatf("read %03h", addr), rdata, want);
    end
  endtask

  task automatic rd_value(logic [11:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, '0, 4'h0, 3'b000, value, err);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
    #InputDelay;
  endtask

  // Raise one fault event of a sub-core for a cycle
  task automatic pulse_fault(int src, int part, logic unowned, fault_class_e fault, int sc = 0);
    @(posedge clk);
    #InputDelay;
    fault_evt[sc][src].valid = 1'b1;
    fault_evt[sc][src].part = part_t'(part);
    fault_evt[sc][src].unowned = unowned;
    fault_evt[sc][src].fault = fault;
    @(posedge clk);
    #InputDelay;
    fault_evt = '0;
  endtask

  // Reset values of the register map
  task automatic test_reset_values();
    $display("[%0t] reset values", $time);
    rd(RegId, 32'h4B53_4301);
    rd(RegStatus, StatusSubcore1);
    for (int sc = 0; sc < SubCores; sc++) begin
      rf_init_done = '1;
      rf_init_done[sc] = 1'b0;
      rd(RegStatus, StatusSubcore1);
    end
    rf_init_done = '1;
    inject_busy  = '0;
    rd(RegStatus, StatusSubcore1 | 32'h1);
    rd(RegScrub, 32'd256);
    rd(RegOwner0, 32'h5555_0000);
    rd(RegOwner1, 32'hFFFF_AAAA);
    rd(RegUnowned, 32'h0);
    for (int p = 0; p < NumParts; p++) begin
      rd(part_reg(p, RegCtrl), 32'h0);
      rd(part_reg(p, RegCmd), 32'h0);
      rd(part_reg(p, RegState), 32'h0);
      rd(part_reg(p, RegFault), 32'h0);
      rd(part_reg(p, RegBudget), 32'd256);
      rd(part_reg(p, RegCuMin), 32'd2);
      rd(part_reg(p, RegTagQuota), 32'd16);
      rd(part_reg(p, RegRegion), {9'b0, 7'(16 * p + 16), 9'b0, 7'(16 * p)});
      rd(part_reg(p, RegWdStarve), 32'h0);
      rd(part_reg(p, RegWdProgress), 32'h0);
      rd(part_reg(p, RegEcc), 32'h0);
      check("cfg state", 32'(part_cfg[p].state), StDisabled);
    end
    rd(RegInjectRf, 32'h0);
    rd(RegInjectMask, 32'h0);
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int k = 0; k < NumSlots; k++) begin
        check($sformatf("sub-core %0d slot %0d owner", sc, k), 32'(core_cfg[sc].slot_owner[k]),
              k / 8);
      end
      check("scrub interval", 32'(core_cfg[sc].scrub_interval), 256);
    end
  endtask

  // Address decode, privilege and strobes
  task automatic test_access_rules();
    logic [31:0] first;
    logic [31:0] second;
    $display("[%0t] access rules", $time);
    rd(12'h02C, 0, 1'b1);
    rd(12'h0FC, 0, 1'b1);
    rd(part_reg(1, 12'h38), 0, 1'b1);
    rd(12'h200, 0, 1'b1);
    wr(12'h200, 32'h1, 1'b1);
    wr(RegId, 32'h0, 1'b1);
    wr(RegWindow, 32'h0, 1'b1);
    wr(part_reg(0, RegState), 32'h1, 1'b1);
    wr(part_reg(0, RegIssued), 32'h1, 1'b1);
    rd(RegId, 32'h4B53_4301);
    wr(RegScrub, 32'd77, 1'b1, 4'hF, 3'b000);
    rd(RegScrub, 32'd256);
    wr(RegScrub, 32'hFFFF_FF12, 1'b0, 4'b0001);
    rd(RegScrub, 32'h0112);
    wr(RegScrub, 32'hFFFF_34FF, 1'b0, 4'b0010);
    rd(RegScrub, 32'h3412);
    for (int sc = 0; sc < SubCores; sc++) begin
      check("scrub interval out", 32'(core_cfg[sc].scrub_interval), 32'h3412);
    end
    wr(RegScrub, 32'd256);
    wr(part_reg(2, RegCtrl), 32'h0000_0113);
    rd(part_reg(2, RegCtrl), 32'h0000_0113);
    check("level", 32'(part_cfg[2].level), 3);
    check("slack", 32'(part_cfg[2].slack_en), 1);
    wr(part_reg(2, RegCtrl), 32'h0000_0000, 1'b0, 4'b0001);
    rd(part_reg(2, RegCtrl), 32'h0000_0100);
    wr(part_reg(2, RegCtrl), 32'h0);
    wr(part_reg(3, RegWdStarve), 32'hABCD_1234);
    rd(part_reg(3, RegWdStarve), 32'h1234);
    check("starve limit", 32'(part_cfg[3].starve_limit), 32'h1234);
    wr(part_reg(3, RegWdProgress), 32'h0000_0321);
    check("progress limit", 32'(part_cfg[3].progress_limit), 32'h0321);
    issued[0][1] = 11'd300;
    reclaimed[0][1] = 11'd12;
    tags_held[2] = 7'd9;
    rd(part_reg(1, RegIssued), 32'd300);
    rd(part_reg(1, RegReclaimed), 32'd12);
    rd(part_reg(2, RegTags), 32'd9);
    rd_value(RegWindow, first);
    idle(10);
    rd_value(RegWindow, second);
    check("window advance", (second - first) & 32'h3FF, 13);
  endtask

  // Sum and overlap rules
  task automatic test_refusals();
    $display("[%0t] refusal rules", $time);
    wr(part_reg(0, RegBudget), 32'd257, 1'b1);
    rd(part_reg(0, RegBudget), 32'd256);
    wr(part_reg(0, RegBudget), 32'd255);
    wr(part_reg(1, RegBudget), 32'd257);
    wr(part_reg(2, RegBudget), 32'd257, 1'b1);
    wr(part_reg(1, RegBudget), 32'd0, 1'b0, 4'b0010);
    rd(part_reg(1, RegBudget), 32'd1);
    check("budget out", 32'(part_cfg[1].budget), 1);
    wr(part_reg(0, RegBudget), 32'd256);
    wr(part_reg(1, RegBudget), 32'd256);
    wr(part_reg(0, RegCuMin), 32'd3, 1'b1);
    wr(part_reg(0, RegCuMin), 32'd1);
    wr(part_reg(1, RegCuMin), 32'd3);
    check("cu_min out", 32'(part_cfg[1].cu_min), 3);
    wr(part_reg(0, RegCuMin), 32'd2, 1'b1);
    wr(part_reg(1, RegCuMin), 32'd2);
    wr(part_reg(0, RegCuMin), 32'd2);
    wr(part_reg(3, RegTagQuota), 32'd17, 1'b1);
    wr(part_reg(3, RegTagQuota), 32'd10);
    wr(part_reg(2, RegTagQuota), 32'd22);
    check("quota out", 32'(part_cfg[2].tag_quota), 22);
    wr(part_reg(2, RegTagQuota), 32'd16);
    wr(part_reg(3, RegTagQuota), 32'd16);
    wr(part_reg(0, RegRegion), {16'd17, 16'd0}, 1'b1);
    wr(part_reg(0, RegRegion), {16'd4, 16'd5}, 1'b1);
    wr(part_reg(3, RegRegion), {16'd65, 16'd48}, 1'b1);
    wr(part_reg(1, RegRegion), {16'd32, 16'd32});
    wr(part_reg(0, RegRegion), {16'd20, 16'd0});
    check("base out", 32'(part_cfg[0].reg_base), 0);
    check("limit out", 32'(part_cfg[0].reg_limit), 20);
    wr(part_reg(1, RegRegion), {16'd32, 16'd16}, 1'b1);
    wr(part_reg(1, RegRegion), {16'd32, 16'd20});
    wr(part_reg(3, RegRegion), {16'd64, 16'd48});
    rd(part_reg(1, RegRegion), {16'd32, 16'd20});
    wr(part_reg(0, RegRegion), {16'd16, 16'd0});
    wr(part_reg(1, RegRegion), {16'd32, 16'd16});
    wr(RegInjectRf, 32'd39 << 14, 1'b1);
    check("refused injection", 32'(rf_inject[0].valid), 0);
    wr(RegInjectRf, (32'd38 << 14) | (32'd40 << 20), 1'b0);
    wr(RegInjectRf, (32'd1 << 26) | (32'd40 << 20), 1'b1);

    // Refuse an injection while the register file cannot take one
    inject_busy = '1;
    wr(RegInjectRf, 32'd5 << 14, 1'b1);
    check("injection refused while busy", 32'(rf_inject[0].valid), 0);
    inject_busy = '0;
  endtask

  // Two transfers back to back, with an optional fatal fault or residency drop in the
  // setup phase of the second one
  task automatic apb_pair(input logic write0, input logic [11:0] addr0, input logic [31:0] data0,
                          input logic err0, input logic write1, input logic [11:0] addr1,
                          input logic [31:0] data1, input logic err1, input logic [31:0] want1,
                          input int fault_part = -1, input int leave_part = -1);
    @(posedge clk);
    #InputDelay;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write0;
    paddr = addr0;
    pwdata = data0;
    pstrb = 4'hF;
    pprot = 3'b001;
    @(posedge clk);
    #InputDelay;
    penable = 1'b1;
    #InputDelay;
    check($sformatf("PSLVERR of first %03h", addr0), 32'(pslverr), 32'(err0));
    @(posedge clk);
    #InputDelay;
    penable = 1'b0;
    pwrite  = write1;
    paddr   = addr1;
    pwdata  = data1;
    if (fault_part >= 0) begin
      fault_evt[0][FaultSrcDivExec] = '{
          valid: 1'b1,
          part: part_t'(fault_part),
          unowned: 1'b0,
          fault: FAULT_SUBSET
      };
    end
    if (leave_part >= 0) begin
      part_resident[leave_part] = 1'b0;
    end
    @(posedge clk);
    #InputDelay;
    fault_evt = '0;
    penable   = 1'b1;
    #InputDelay;
    check($sformatf("PSLVERR of second %03h", addr1), 32'(pslverr), 32'(err1));
    if (!write1 && !err1) begin
      check($sformatf("back-to-back read %03h", addr1), prdata, want1);
    end
    end_transfer();
  endtask

  // Close an APB transfer at the next edge
  task automatic end_transfer();
    @(posedge clk);
    #InputDelay;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Checks of a transfer that follow a write or a state change one cycle earlier
  task automatic test_back_to_back();
    $display("[%0t] back-to-back transfers", $time);

    // Sums see the write just before
    apb_pair(1'b1, part_reg(0, RegBudget), 32'd200, 1'b0, 1'b1, part_reg(1, RegBudget), 32'd313,
             1'b1, '0);
    apb_pair(1'b1, part_reg(1, RegBudget), 32'd312, 1'b0, 1'b0, part_reg(1, RegBudget), '0, 1'b0,
             32'd312);
    apb_pair(1'b1, part_reg(0, RegBudget), 32'd256, 1'b1, 1'b1, part_reg(1, RegBudget), 32'd256,
             1'b0, '0);
    apb_pair(1'b1, part_reg(0, RegBudget), 32'd256, 1'b0, 1'b0, part_reg(0, RegBudget), '0, 1'b0,
             32'd256);

    // Overlap sees the region written just before
    apb_pair(1'b1, part_reg(0, RegRegion), {16'd12, 16'd0}, 1'b0, 1'b1, part_reg(1, RegRegion), {
             16'd32, 16'd12}, 1'b0, '0);
    apb_pair(1'b1, part_reg(1, RegRegion), {16'd32, 16'd16}, 1'b0, 1'b1, part_reg(0, RegRegion), {
             16'd17, 16'd0}, 1'b1, '0);
    apb_pair(1'b1, part_reg(0, RegRegion), {16'd16, 16'd0}, 1'b0, 1'b0, part_reg(0, RegRegion), '0,
             1'b0, {16'd16, 16'd0});

    // State rules see the command just before
    apb_pair(1'b1, part_reg(0, RegCmd), 32'h1, 1'b0, 1'b1, RegOwner0, 32'h5555_0001, 1'b1, '0);
    apb_pair(1'b1, part_reg(0, RegCmd), 32'h1, 1'b1, 1'b0, part_reg(0, RegState), '0, 1'b0,
             StRunning);

    // A kill that ends between setup and access lets the next write through
    apb_pair(1'b1, part_reg(0, RegCmd), 32'h4, 1'b0, 1'b1, RegOwner0, 32'h5555_0001, 1'b0, '0);
    apb_pair(1'b1, part_reg(0, RegCmd), 32'h1, 1'b0, 1'b1, part_reg(0, RegCmd), 32'h4, 1'b0, '0);
    apb_pair(1'b1, RegOwner0, 32'h5555_0000, 1'b0, 1'b0, RegOwner0, '0, 1'b0, 32'h5555_0000);
    apb_pair(1'b1, RegScrub, 32'd256, 1'b0, 1'b1, part_reg(0, RegCmd), 32'h1, 1'b0, '0);
    apb_pair(1'b1, part_reg(0, RegCmd), 32'h4, 1'b0, 1'b1, part_reg(0, RegCuMin), 32'd2, 1'b0, '0);
    check("killed partition left", 32'(part_cfg[0].state), StDisabled);
    apb_pair(1'b1, RegScrub, 32'd256, 1'b0, 1'b1, part_reg(0, RegCmd), 32'h1, 1'b0, '0);
    check("enabled after kill", 32'(part_cfg[0].state), StRunning);

    // A fatal fault between setup and access refuses the drain
    apb_pair(1'b0, part_reg(0, RegState), '0, 1'b0, 1'b1, part_reg(0, RegCmd), 32'h2, 1'b1, '0, 0);
    check("halted after fault", 32'(part_cfg[0].state), StHalted);
    rd(part_reg(0, RegState), StHalted | 32'h8 | (32'(FAULT_SUBSET) << 4));
    wr(part_reg(0, RegFault), 32'h3FF);
    rd(part_reg(0, RegState), StDisabled);

    // A drain that ends between setup and access lets the owner change through
    part_resident[2] = 1'b1;
    wr(part_reg(2, RegCmd), 32'h1);
    wr(part_reg(2, RegCmd), 32'h2);
    apb_pair(1'b0, part_reg(2, RegState), '0, 1'b0, 1'b1, RegOwner1, 32'hFFFF_AAAB, 1'b0, '0, -1,
             2);
    rd(RegOwner1, 32'hFFFF_AAAB);
    apb_pair(1'b1, RegOwner1, 32'hFFFF_AAAA, 1'b0, 1'b0, RegOwner1, '0, 1'b0, 32'hFFFF_AAAA);
    rd(part_reg(2, RegState), StDisabled);
  endtask

  // State machine and slot owners
  task automatic test_states();
    $display("[%0t] partition states", $time);
    wr(part_reg(0, RegCmd), 32'h2, 1'b1);
    wr(part_reg(0, RegCmd), 32'h4, 1'b1);
    wr(part_reg(0, RegCmd), 32'h3, 1'b1);
    wr(part_reg(0, RegCmd), 32'h0);
    rd(part_reg(0, RegState), StDisabled);
    wr(RegOwner0, 32'h5555_0001);
    check("slot 0 owner", 32'(core_cfg[0].slot_owner[0]), 1);
    wr(part_reg(0, RegCmd), 32'h1);
    rd(part_reg(0, RegState), StRunning);
    check("cfg running", 32'(part_cfg[0].state), StRunning);
    check("status running", 32'(fault_status[0].state), StRunning);
    wr(part_reg(0, RegCmd), 32'h1, 1'b1);
    wr(RegOwner0, 32'h5555_0000, 1'b1);
    wr(RegOwner0, 32'h5555_0002);
    wr(RegOwner0, 32'h5555_000A, 1'b1);
    rd(RegOwner0, 32'h5555_0002);
    wr(part_reg(0, RegCuMin), 32'd1, 1'b1);
    wr(part_reg(0, RegTagQuota), 32'd1, 1'b1);
    wr(part_reg(0, RegRegion), {16'd15, 16'd0}, 1'b1);
    wr(part_reg(0, RegBudget), 32'd100);
    part_resident[0] = 1'b1;
    wr(part_reg(0, RegCmd), 32'h2);
    idle(3);
    rd(part_reg(0, RegState), StDraining);
    part_resident[0] = 1'b0;
    idle(1);
    rd(part_reg(0, RegState), StDisabled);
    wr(RegOwner0, 32'h5555_0000);
    wr(part_reg(0, RegBudget), 32'd256);
    part_resident[2] = 1'b1;
    part_busy[2] = 1'b1;
    wr(part_reg(2, RegCmd), 32'h1);
    wr(part_reg(2, RegCmd), 32'h2);
    wr(part_reg(2, RegCmd), 32'h4);
    part_resident[2] = 1'b0;
    idle(3);
    rd(part_reg(2, RegState), StKilling);
    part_busy[2] = 1'b0;
    idle(1);
    rd(part_reg(2, RegState), StDisabled);
  endtask

  // Fatal fault: status and interrupt within the goal, halt, clear
  task automatic test_fatal();
    int latency;
    $display("[%0t] fatal fault report", $time);
    wr(part_reg(1, RegCtrl), 32'h100);
    wr(part_reg(1, RegCmd), 32'h1);
    part_resident[1] = 1'b1;
    @(posedge clk);
    #InputDelay;
    fault_evt[0][FaultSrcRfRead] = '{
        valid: 1'b1,
        part: 2'd1,
        unowned: 1'b0,
        fault: FAULT_ECC_DOUBLE
    };
    fault_evt[0][FaultSrcDivExec] = '{
        valid: 1'b1,
        part: 2'd1,
        unowned: 1'b0,
        fault: FAULT_SUBSET
    };
    latency = 0;
    @(posedge clk);
    #InputDelay;
    fault_evt = '0;
    latency   = 1;
    while (!irq[1] && latency < ReportLimit) begin
      @(posedge clk);
      #InputDelay;
      latency++;
    end
    $display("[%0t] fatal fault seen on irq_o after %0d cycles", $time, latency);
    check("irq latency within goal", 32'(latency <= ReportGoal), 1);
    check("halting status", 32'(fault_status[1].state), StHalting);
    check("halted flag", 32'(fault_status[1].halted), 1);
    check("first class", 32'(fault_status[1].fault), FAULT_ECC_DOUBLE);
    check("first class from sub-core 0", 32'(fault_status[1].fault_subcore), 0);
    check("other partition untouched", 32'(fault_status[0].state), StDisabled);
    check("no other irq", 32'(irq & 4'b1101), 0);
    rd(part_reg(1, RegState), {25'b0, 3'(FAULT_ECC_DOUBLE), 1'b1, 3'(StHalting)});
    rd(part_reg(1, RegFault), 32'h0000_0009);
    wr(part_reg(1, RegCmd), 32'h4, 1'b1);
    part_resident[1] = 1'b0;
    idle(1);
    rd(part_reg(1, RegState), {25'b0, 3'(FAULT_ECC_DOUBLE), 1'b1, 3'(StHalted)});
    wr(part_reg(1, RegCmd), 32'h1, 1'b1);
    wr(part_reg(1, RegFault), 32'h1);
    rd(part_reg(1, RegState), {25'b0, 3'(FAULT_ECC_DOUBLE), 1'b1, 3'(StHalted)});
    check("irq held", 32'(irq[1]), 1);
    wr(part_reg(1, RegFault), 32'h8);
    idle(1);
    rd(part_reg(1, RegState), StDisabled);
    check("irq cleared", 32'(irq[1]), 0);
    check("class cleared", 32'(fault_status[1].fault), FAULT_NONE);

    // Fatal fault during kill
    wr(part_reg(3, RegCmd), 32'h1);
    part_resident[3] = 1'b1;
    wr(part_reg(3, RegCmd), 32'h4);
    rd(part_reg(3, RegState), StKilling);
    pulse_fault(FaultSrcRegion, 3, 1'b0, FAULT_REGION);
    rd(part_reg(3, RegState), {25'b0, 3'(FAULT_REGION), 1'b1, 3'(StHalting)});
    check("irq masked", 32'(irq[3]), 0);
    part_resident[3] = 1'b0;
    idle(1);
    wr(part_reg(3, RegFault), 32'h10);
    idle(1);
    rd(part_reg(3, RegState), StDisabled);
  endtask

  // Enable partition p with its clear held, release the clear of sub-core sc so that its
  // region_zeroed_i rises in cycle e + hold + 1 (the other sub-core's in e + other_hold + 1, or with
  // sub-core sc when other_hold is negative), and raise one double-bit event of a source of sub-core
  // sc in cycle e + offset, where e is the access phase of the enable. Give the UNOWNED, FAULT and
  // STATE values and whether irq_o rose.
  task automatic enable_with_event(input int p, input int src, input int offset, input int hold,
                                   output logic [31:0] unowned, output logic [31:0] fault,
                                   output logic [31:0] state, output logic irq_seen,
                                   input int sc = 0, input int other_hold = -1);
    int access = 2;
    int holds[SubCores];
    int max_hold = hold;
    int last;
    foreach (holds[k]) begin
      holds[k] = (k == sc || other_hold < 0) ? hold : other_hold;
      if (holds[k] > max_hold) max_hold = holds[k];
    end
    last = access + (offset > max_hold + 4 ? offset : max_hold + 4) + 2;
    irq_seen = 1'b0;
    for (int k = 0; k < SubCores; k++) clear_held[k][p] = 1'b1;
    for (int c = 0; c <= last; c++) begin
      @(posedge clk);
      #InputDelay;
      if (irq[p] === 1'b1) irq_seen = 1'b1;
      psel = c == access - 1 || c == access;
      penable = c == access;
      pwrite = 1'b1;
      paddr = part_reg(p, RegCmd);
      pwdata = 32'h1;
      pstrb = 4'hF;
      pprot = 3'b001;
      fault_evt = '0;
      if (c == access + offset) begin
        fault_evt[sc][src] = '{
            valid: 1'b1,
            part: part_t'(p),
            unowned: 1'b0,
            fault: FAULT_ECC_DOUBLE
        };
      end
      for (int k = 0; k < SubCores; k++) begin
        if (c == access + holds[k]) clear_held[k][p] = 1'b0;
      end
    end
    end_transfer();
    fault_evt = '0;
    if (irq[p] === 1'b1) irq_seen = 1'b1;
    rd_value(RegUnowned, unowned);
    rd_value(part_reg(p, RegFault), fault);
    rd_value(part_reg(p, RegState), state);
    if (irq[p] === 1'b1) irq_seen = 1'b1;
  endtask

  // Return partition p to DISABLED and clear every flag
  task automatic recover(int p);
    logic [31:0] state;
    part_resident[p] = 1'b0;
    rd_value(part_reg(p, RegState), state);
    if (state[2:0] == StRunning) wr(part_reg(p, RegCmd), 32'h2);
    idle(2);
    wr(part_reg(p, RegFault), 32'h3FF);
    wr(RegUnowned, 32'h3);
    idle(1);
    rd(part_reg(p, RegState), StDisabled);
  endtask

  // Scrub and verify events of a DISABLED or clearing partition are unowned, at every cycle from before
  // the enable until the clear is done, and fatal from the second cycle after region_zeroed_i
  task automatic test_region_clear();
    localparam int Hold = 6;
    int sources[2] = '{FaultSrcRfScrub, FaultSrcRfVerify};
    logic [31:0] unowned;
    logic [31:0] fault;
    logic [31:0] state;
    logic irq_seen;
    int trials = 0;
    $display("[%0t] scrub and verify events around an enable", $time);
    wr(part_reg(1, RegCtrl), 32'h100);

    // A DISABLED partition's maintenance events are unowned
    foreach (sources[i]) begin
      pulse_fault(sources[i], 1, 1'b0, FAULT_ECC_DOUBLE);
      rd(RegUnowned, 32'h2);
      rd(part_reg(1, RegFault), 32'h0);
      rd(part_reg(1, RegState), StDisabled);
      check("no irq for a DISABLED partition's scrub or verify event", 32'(irq[1]), 0);
      wr(RegUnowned, 32'h3);
    end

    // Step the event over every cycle of the enable and the clear. region_zeroed_i is high from
    // e + Hold + 1, so the flag falls in e + Hold + 2.
    foreach (sources[i]) begin
      for (int offset = -2; offset <= Hold + 5; offset++) begin
        bit fatal = offset >= Hold + 2;
        string what = $sformatf(
            "source %0d event at e%s%0d",
            sources[i],
            offset < 0 ? "-" : "+",
            offset < 0 ? -offset : offset
        );
        enable_with_event(1, sources[i], offset, Hold, unowned, fault, state, irq_seen);
        check({what, ": UNOWNED"}, unowned, fatal ? 32'h0 : 32'h2);
        check({what, ": FAULT"}, fault, fatal ? 32'h1 : 32'h0);
        check({what, ": state"}, 32'(state[2:0]), fatal ? StHalted : StRunning);
        check({what, ": irq_o"}, 32'(irq_seen), 32'(fatal));
        recover(1);
        trials++;
      end
    end
    $display("[%0t] %0d enables with an event at every cycle from e-2 to e+%0d", $time, trials,
             Hold + 5);

    // A collector read error halts the partition during the clear
    enable_with_event(1, FaultSrcRfRead, 2, Hold, unowned, fault, state, irq_seen);
    check("collector read error during the clear: UNOWNED", unowned, 32'h0);
    check("collector read error during the clear: FAULT", fault, 32'h1);
    check("collector read error during the clear: state", 32'(state[2:0]), StHalted);
    recover(1);

    // A kill during the clear keeps the events unowned until the partition is DISABLED
    for (int k = 0; k < SubCores; k++) clear_held[k][1] = 1'b1;
    wr(part_reg(1, RegCmd), 32'h1);
    part_resident[1] = 1'b1;
    wr(part_reg(1, RegCmd), 32'h4);
    foreach (sources[i]) pulse_fault(sources[i], 1, 1'b0, FAULT_ECC_DOUBLE);
    rd(part_reg(1, RegState), StKilling);
    rd(part_reg(1, RegFault), 32'h0);
    rd(RegUnowned, 32'h2);
    wr(RegUnowned, 32'h2);
    part_resident[1] = 1'b0;
    idle(2);
    rd(part_reg(1, RegState), StDisabled);
    foreach (sources[i]) pulse_fault(sources[i], 1, 1'b0, FAULT_ECC_DOUBLE);
    rd(part_reg(1, RegFault), 32'h0);
    rd(RegUnowned, 32'h2);
    wr(RegUnowned, 32'h2);
    check("no irq after the kill", 32'(irq[1]), 0);

    // Another partition's scrub event while partition 1 clears still counts against it
    wr(part_reg(2, RegCmd), 32'h1);
    idle(4);
    pulse_fault(FaultSrcRfScrub, 2, 1'b0, FAULT_ECC_DOUBLE);
    rd(part_reg(2, RegFault), 32'h1);
    recover(2);
    for (int k = 0; k < SubCores; k++) clear_held[k][1] = 1'b0;
    wr(part_reg(1, RegCtrl), 32'h0);
  endtask

  // Report-only events and counters
  task automatic test_report_only();
    $display("[%0t] report-only events", $time);
    wr(part_reg(2, RegCtrl), 32'h100);
    wr(part_reg(2, RegCmd), 32'h1);
    pulse_fault(FaultSrcMem, 2, 1'b1, FAULT_NONE);
    pulse_fault(FaultSrcRfScrub, 0, 1'b1, FAULT_ECC_DOUBLE);
    rd(RegUnowned, 32'h3);
    check("unowned no state change", 32'(fault_status[2].state), StRunning);
    check("unowned no irq", 32'(irq[2]), 0);
    wr(RegUnowned, 32'h1);
    rd(RegUnowned, 32'h2);
    wr(RegUnowned, 32'h2);
    rd(RegUnowned, 32'h0);
    @(posedge clk);
    #InputDelay;
    starve_wd[0][2] = 1'b1;
    @(posedge clk);
    #InputDelay;
    starve_wd[0][2]   = 1'b0;
    progress_wd[0][2] = 1'b1;
    @(posedge clk);
    #InputDelay;
    progress_wd[0][2] = 1'b0;
    @(posedge clk);
    #InputDelay;
    check("watchdog irq", 32'(irq[2]), 1);
    rd(part_reg(2, RegFault), 32'h300);
    rd(part_reg(2, RegState), StRunning);
    wr(part_reg(2, RegFault), 32'h300);
    idle(1);
    check("watchdog irq cleared", 32'(irq[2]), 0);
    wr(part_reg(2, RegCmd), 32'h4);
    idle(2);
    rd(part_reg(2, RegState), StDisabled);
    @(posedge clk);
    #InputDelay;
    ecc_corrected[0] = 4'b0101;
    repeat (3) @(posedge clk);
    #InputDelay;
    ecc_corrected = '0;
    rd(part_reg(0, RegEcc), 32'd3);
    rd(part_reg(2, RegEcc), 32'd3);
    rd(part_reg(1, RegEcc), 32'd0);
    wr(part_reg(0, RegEcc), 32'h0);
    rd(part_reg(0, RegEcc), 32'd0);
  endtask

  // Class a source reports, from the source list of the package
  function automatic fault_class_e source_class(int src, bit alt);
    if (src >= FaultSrcDivMask) return FAULT_MASK_PARITY;
    case (src)
      FaultSrcRfRead, FaultSrcRfScrub, FaultSrcRfVerify: return FAULT_ECC_DOUBLE;
      FaultSrcPred: return FAULT_PRED_PARITY;
      FaultSrcDivExec: return alt ? FAULT_MASK_PARITY : FAULT_SUBSET;
      FaultSrcRegion: return FAULT_REGION;
      default: return FAULT_NONE;
    endcase
  endfunction

  typedef fault_evt_t [SubCores-1:0][NumFaultSrc-1:0] event_set_t;

  // Events of every partition and sub-core in one cycle: each partition's flags, class, sub-core,
  // state and interrupt in the next cycle, from the register rules. Every partition runs with its
  // clear done, so only the unowned bit of an event makes it unowned. The first fatal event in the
  // order sub-core 0's sources from index 0 up, then sub-core 1's, gives the class and sub-core.
  task automatic all_parts_one_cycle(string what, event_set_t events);
    logic [NumParts-1:0][31:0] want_fault;
    fault_class_e want_class[NumParts];
    int want_subcore[NumParts];
    bit want_mem;
    bit want_ecc;
    int latency[NumParts];
    logic [31:0] value;

    // Expect the flags from the events
    want_mem = 1'b0;
    want_ecc = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      want_fault[p] = '0;
      want_class[p] = FAULT_NONE;
      want_subcore[p] = 0;
      latency[p] = -1;
    end
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int i = 0; i < NumFaultSrc; i++) begin
        if (!events[sc][i].valid) continue;
        if (events[sc][i].unowned) begin
          if (i == FaultSrcMem) want_mem = 1'b1;
          else want_ecc = 1'b1;
        end else if (events[sc][i].fault != FAULT_NONE) begin
          want_fault[events[sc][i].part][int'(events[sc][i].fault)-1] = 1'b1;
          if (want_class[events[sc][i].part] == FAULT_NONE) begin
            want_class[events[sc][i].part]   = events[sc][i].fault;
            want_subcore[events[sc][i].part] = sc;
          end
        end
      end
    end

    // Enable every partition with its interrupt and let the region clears finish
    for (int p = 0; p < NumParts; p++) begin
      wr(part_reg(p, RegCtrl), 32'h100);
      wr(part_reg(p, RegCmd), 32'h1);
    end
    part_resident = '1;
    idle(4);

    // Raise all events in one cycle and wait for every partition's status and interrupt
    @(posedge clk);
    #InputDelay;
    fault_evt = events;
    for (int c = 1; c <= ReportLimit; c++) begin
      @(posedge clk);
      #InputDelay;
      fault_evt = '0;
      for (int p = 0; p < NumParts; p++) begin
        if (latency[p] < 0 && want_fault[p] != '0 && irq[p] === 1'b1 &&
            fault_status[p].fault == want_class[p] &&
            fault_status[p].fault_subcore == subcore_t'(want_subcore[p]) &&
            fault_status[p].state == PART_HALTING) begin
          latency[p] = c;
        end
      end
    end
    $display("[%0t] %s: cycles to status and irq_o of partitions 0 to 3: %0d %0d %0d %0d", $time,
             what, latency[0], latency[1], latency[2], latency[3]);
    for (int p = 0; p < NumParts; p++) begin
      if (want_fault[p] != '0) begin
        check($sformatf("%s: partition %0d reported in the next cycle", what, p), 32'(latency[p]),
              1);
        rd(part_reg(p, RegState),
           (32'(want_subcore[p]) << StateSubcore) | (32'(want_class[p]) << 4) | 32'h8 | StHalting);
      end else begin
        check($sformatf("%s: partition %0d without events keeps running", what, p),
              32'(fault_status[p].state), StRunning);
        check($sformatf("%s: partition %0d without events has no irq", what, p), 32'(irq[p]), 0);
        rd(part_reg(p, RegState), StRunning);
      end
      rd(part_reg(p, RegFault), want_fault[p]);
    end
    rd(RegUnowned, {30'b0, want_ecc, want_mem});

    // Return every partition to DISABLED
    part_resident = '0;
    for (int p = 0; p < NumParts; p++) begin
      rd_value(part_reg(p, RegState), value);
      if (value[2:0] == StRunning) wr(part_reg(p, RegCmd), 32'h4);
    end
    idle(2);
    for (int p = 0; p < NumParts; p++) begin
      wr(part_reg(p, RegFault), 32'h3FF);
      wr(part_reg(p, RegCtrl), 32'h0);
    end
    wr(RegUnowned, 32'h3);
    idle(1);
    for (int p = 0; p < NumParts; p++) rd(part_reg(p, RegState), StDisabled);
  endtask

  // One fatal event of a source of a sub-core
  function automatic fault_evt_t fatal_event(int src, int part, bit alt = 1'b0);
    return '{valid: 1'b1, part: part_t'(part), unowned: 1'b0, fault: source_class(src, alt)};
  endfunction

  // A random set of events over every sub-core. The memory pipe reports only on sub-core 0.
  function automatic event_set_t random_events();
    event_set_t events = '0;
    for (int sc = 0; sc < SubCores; sc++) begin
      for (int i = 0; i < NumFaultSrc; i++) begin
        if (i == FaultSrcMem && sc != 0) continue;
        if ($urandom_range(1, 0) == 1) begin
          events[sc][i].valid = 1'b1;
          events[sc][i].part = (i >= FaultSrcDivMask) ? part_t'(i - FaultSrcDivMask) :
                                                        part_t'($urandom_range(NumParts - 1, 0));
          events[sc][i].unowned = (i == FaultSrcMem);
          events[sc][i].fault = source_class(i, 1'($urandom_range(1, 0)));
        end
      end
    end
    return events;
  endfunction

  // Every partition's events in one cycle reach status and irq_o together
  task automatic test_all_partitions();
    localparam int Trials = 24;
    event_set_t events;
    $display("[%0t] events of all partitions in one cycle", $time);

    // Mask parity of every partition at once on the divergence lanes
    events = '0;
    for (int p = 0; p < NumParts; p++) begin
      events[0][FaultSrcDivMask+p] = '{
          valid: 1'b1,
          part: part_t'(p),
          unowned: 1'b0,
          fault: FAULT_MASK_PARITY
      };
    end
    all_parts_one_cycle("mask lanes of all partitions", events);

    // Every source at once, each partition named by several
    events[0][FaultSrcRfRead] = '{
        valid: 1'b1,
        part: 2'd3,
        unowned: 1'b0,
        fault: FAULT_ECC_DOUBLE
    };
    events[0][FaultSrcRfScrub] = '{
        valid: 1'b1,
        part: 2'd2,
        unowned: 1'b0,
        fault: FAULT_ECC_DOUBLE
    };
    events[0][FaultSrcPred] = '{
        valid: 1'b1,
        part: 2'd1,
        unowned: 1'b0,
        fault: FAULT_PRED_PARITY
    };
    events[0][FaultSrcDivExec] = '{valid: 1'b1, part: 2'd0, unowned: 1'b0, fault: FAULT_SUBSET};
    events[0][FaultSrcRegion] = '{valid: 1'b1, part: 2'd3, unowned: 1'b0, fault: FAULT_REGION};
    events[0][FaultSrcMem] = '{valid: 1'b1, part: 2'd0, unowned: 1'b1, fault: FAULT_NONE};
    events[0][FaultSrcRfVerify] = '{
        valid: 1'b1,
        part: 2'd1,
        unowned: 1'b0,
        fault: FAULT_ECC_DOUBLE
    };
    all_parts_one_cycle("every source", events);

    // Random sets of sources and partitions
    for (int t = 0; t < Trials; t++) begin
      all_parts_one_cycle($sformatf("random set %0d", t), random_events());
    end
  endtask


  // Registers and fields of the second sub-core, or their absence with one
  task automatic test_subcore_registers();
    logic [31:0] want_high;
    int rf_before;
    int mask_before;
    $display("[%0t] sub-core registers and fields with %0d sub-cores", $time, SubCores);
    rd(RegStatus, StatusSubcore1 | 32'h1);
    wr(RegStatus, 32'h0, 1'b1);
    if (SubCores == 1) begin
      rd(RegOwner2, 0, 1'b1);
      rd(RegOwner3, 0, 1'b1);
      wr(RegOwner2, 32'h5555_0000, 1'b1);
      wr(RegOwner3, 32'hFFFF_AAAA, 1'b1);
    end else begin
      rd(RegOwner2, 32'h5555_0000);
      rd(RegOwner3, 32'hFFFF_AAAA);

      // Move a slot of sub-core 1 between DISABLED partitions, leaving sub-core 0 alone
      wr(RegOwner2, 32'h5555_0004);
      rd(RegOwner2, 32'h5555_0004);
      rd(RegOwner0, 32'h5555_0000);
      check("sub-core 1 slot 1 owner", 32'(core_cfg[1].slot_owner[1]), 1);
      check("sub-core 0 slot 1 owner", 32'(core_cfg[0].slot_owner[1]), 0);

      // Strobe the top byte of SLOT_OWNER3 only
      wr(RegOwner3, 32'h0000_0000, 1'b0, 4'b1000);
      rd(RegOwner3, 32'h00FF_AAAA);
      for (int k = 24; k < 32; k++) begin
        check($sformatf("sub-core 1 slot %0d owner after a strobed write", k),
              32'(core_cfg[1].slot_owner[k]), k >= 28 ? 0 : 3);
        check($sformatf("sub-core 0 slot %0d owner after sub-core 1's write", k),
              32'(core_cfg[0].slot_owner[k]), 3);
      end
      wr(RegOwner3, 32'hFFFF_AAAA);

      // Refuse an owner change of sub-core 1 that touches a partition that is not DISABLED
      wr(part_reg(1, RegCmd), 32'h1);
      wr(RegOwner2, 32'h5554_0004, 1'b1);
      wr(RegOwner2, 32'h5555_0000, 1'b1);
      wr(RegOwner0, 32'h5555_0004, 1'b1);
      rd(RegOwner2, 32'h5555_0004);
      check("refused owner change of sub-core 1", 32'(core_cfg[1].slot_owner[8]), 1);
      wr(RegOwner3, 32'hFFFF_AAAB);
      check("owner change between DISABLED partitions", 32'(core_cfg[1].slot_owner[16]), 3);
      wr(RegOwner2, 32'h5555_0004);
      wr(part_reg(1, RegCmd), 32'h4);
      idle(2);
      rd(part_reg(1, RegState), StDisabled);
      wr(RegOwner2, 32'h5555_0000);
      wr(RegOwner3, 32'hFFFF_AAAA);
      for (int k = 0; k < NumSlots; k++) begin
        check($sformatf("sub-core 1 slot %0d owner restored", k), 32'(core_cfg[1].slot_owner[k]),
              k / 8);
      end
    end

    // Counters of the second sub-core in the upper half
    issued[0][3] = 11'd17;
    reclaimed[0][3] = 11'd5;
    if (SubCores > 1) begin
      issued[SubCores-1][3] = 11'h7FF;
      reclaimed[SubCores-1][3] = 11'd300;
    end
    want_high = (SubCores > 1) ? 32'h7FF : 32'h0;
    rd(part_reg(3, RegIssued), (want_high << 16) | 32'd17);
    want_high = (SubCores > 1) ? 32'd300 : 32'h0;
    rd(part_reg(3, RegReclaimed), (want_high << 16) | 32'd5);
    issued = '0;
    reclaimed = '0;
    idle(1);
    rd(part_reg(3, RegIssued), 32'h0);

    // With one sub-core the subcore bits of the injection registers are refused, and a byte with
    // strobe 0 counts as zero
    rf_before   = rf_pulses[0];
    mask_before = mask_pulses[0];
    wr(RegInjectRf, (32'd1 << InjectRfSubcore) | (32'd5 << 14), SubCores == 1);
    wr(RegInjectMask, (32'd1 << InjectMaskSubcore) | 32'd3, SubCores == 1);
    wr(RegInjectRf, (32'd1 << InjectRfSubcore) | (32'd5 << 14), 1'b0, 4'b0111);
    wr(RegInjectMask, (32'd1 << InjectMaskSubcore) | 32'd3, 1'b0, 4'b0001);
    idle(2);
    check("register-file pulses of sub-core 0", rf_pulses[0] - rf_before, 1);
    check("mask pulses of sub-core 0", mask_pulses[0] - mask_before, 1);
    if (SubCores > 1) begin
      check("register-file pulses of sub-core 1", rf_pulses[1], 1);
      check("mask pulses of sub-core 1", mask_pulses[1], 1);
    end
  endtask

  // Each injection reaches only the sub-core it names, and only that sub-core's busy flag refuses it
  task automatic test_inject_routing();
    logic [31:0] rf_value;
    logic [31:0] mask_value;
    int rf_before[SubCores];
    int mask_before[SubCores];
    $display("[%0t] injection routing to %0d sub-cores", $time, SubCores);
    for (int busy = -1; busy < int'(SubCores); busy++) begin
      for (int target = 0; target < SubCores; target++) begin
        bit refuse = (busy == target);
        rf_value = 32'(target) << InjectRfSubcore | 32'd3 | (32'd101 << 2) | (32'(7 + target) << 9) |
                   (32'(30 + busy + 1) << 14) | (32'd38 << 20) | (32'd1 << 26);
        mask_value = 32'(target) << InjectMaskSubcore | 32'(29 - target) | (32'd1 << 5) |
                     (32'(busy + 2) << 6);
        foreach (rf_before[k]) begin
          rf_before[k]   = rf_pulses[k];
          mask_before[k] = mask_pulses[k];
        end
        inject_busy = '0;
        if (busy >= 0) inject_busy[busy] = 1'b1;
        wr(RegInjectRf, rf_value, refuse);
        wr(RegInjectMask, mask_value);
        inject_busy = '0;
        idle(2);
        for (int k = 0; k < SubCores; k++) begin
          check($sformatf(
                "busy %0d, target %0d: register-file pulses of sub-core %0d", busy, target, k),
                rf_pulses[k] - rf_before[k], (k == target && !refuse) ? 1 : 0);
          check($sformatf("busy %0d, target %0d: mask pulses of sub-core %0d", busy, target, k),
                mask_pulses[k] - mask_before[k], (k == target) ? 1 : 0);
        end
        if (!refuse) begin
          check("routed bank", 32'(rf_got[target].bank), 3);
          check("routed row", 32'(rf_got[target].row), 101);
          check("routed word", 32'(rf_got[target].word), 7 + target);
          check("routed bit0", 32'(rf_got[target].bit0), 30 + busy + 1);
          check("routed bit1", 32'(rf_got[target].bit1), 38);
          check("routed two bits", 32'(rf_got[target].two_bits), 1);
          check("routed verify", 32'(rf_got[target].verify), 0);
        end
        check("routed mask slot", 32'(mask_got[target].slot), 29 - target);
        check("routed mask stack", 32'(mask_got[target].on_stack), 1);
        check("routed mask entry", 32'(mask_got[target].entry), busy + 2);
      end
    end
  endtask

  // Events of both sub-cores in one cycle, with the class and sub-core of the first fatal event
  task automatic test_subcore_faults();
    event_set_t events;
    $display("[%0t] events of both sub-cores in one cycle", $time);

    // Sub-core 1 alone on every partition
    events = '0;
    for (int p = 0; p < NumParts; p++) begin
      events[1][FaultSrcDivMask+p] = fatal_event(FaultSrcDivMask + p, p);
    end
    all_parts_one_cycle("mask lanes of sub-core 1", events);

    // Mask lanes split between the sub-cores
    events = '0;
    for (int p = 0; p < NumParts; p++) begin
      events[p/2][FaultSrcDivMask+p] = fatal_event(FaultSrcDivMask + p, p);
    end
    all_parts_one_cycle("mask lanes of partitions 0 and 1 in sub-core 0, 2 and 3 in 1", events);

    // Sub-core 1 on lower sources than sub-core 0 for every partition: sub-core 0 still gives the class
    events = '0;
    for (int p = 0; p < NumParts; p++) begin
      events[0][FaultSrcDivMask+p] = fatal_event(FaultSrcDivMask + p, p);
    end
    events[1][FaultSrcRfRead] = fatal_event(FaultSrcRfRead, 0);
    events[1][FaultSrcPred] = fatal_event(FaultSrcPred, 1);
    events[1][FaultSrcDivExec] = fatal_event(FaultSrcDivExec, 2);
    events[1][FaultSrcRegion] = fatal_event(FaultSrcRegion, 3);
    all_parts_one_cycle("sub-core 1 on lower sources", events);

    // Every source of both sub-cores, the partitions turned between them
    events = '0;
    for (int sc = 0; sc < 2; sc++) begin
      for (int i = 0; i < NumFaultSrc; i++) begin
        if (i == FaultSrcMem) begin
          if (sc == 0)
            events[0][i] = '{valid: 1'b1, part: 2'd1, unowned: 1'b1, fault: FAULT_NONE};
        end else begin
          events[sc][i] = fatal_event(
              i, (i >= FaultSrcDivMask) ? i - FaultSrcDivMask : (i + 3 * sc) % NumParts, 1'(sc));
        end
      end
    end
    all_parts_one_cycle("every source of both sub-cores", events);

    // Sub-core 1 alone on partitions 1 and 3, sub-core 0 alone on partition 2
    events = '0;
    events[1][FaultSrcRfVerify] = fatal_event(FaultSrcRfVerify, 1);
    events[1][FaultSrcRegion] = fatal_event(FaultSrcRegion, 3);
    events[0][FaultSrcPred] = fatal_event(FaultSrcPred, 2);
    events[1][FaultSrcRfRead] = fatal_event(FaultSrcRfRead, 2);
    all_parts_one_cycle("sub-core 1 alone on two partitions", events);

    for (int t = 0; t < 16; t++) begin
      all_parts_one_cycle($sformatf("random set of both sub-cores %0d", t), random_events());
    end
  endtask

  // The first fatal fault keeps its class and sub-core until every fatal flag is clear
  task automatic test_subcore_first();
    int last = SubCores - 1;
    logic [31:0] last_bit = 32'(last) << StateSubcore;
    $display("[%0t] class and sub-core of the first fatal fault", $time);
    wr(part_reg(2, RegCtrl), 32'h100);
    wr(part_reg(2, RegCmd), 32'h1);
    part_resident[2] = 1'b1;
    idle(4);
    pulse_fault(FaultSrcRegion, 2, 1'b0, FAULT_REGION, last);
    check("status sub-core of the first fault", 32'(fault_status[2].fault_subcore), last);
    check("status class of the first fault", 32'(fault_status[2].fault), FAULT_REGION);
    pulse_fault(FaultSrcRfRead, 2, 1'b0, FAULT_ECC_DOUBLE, 0);
    rd(part_reg(2, RegState), last_bit | (32'(FAULT_REGION) << 4) | 32'h8 | StHalting);
    rd(part_reg(2, RegFault), 32'h11);
    part_resident[2] = 1'b0;
    idle(1);
    wr(part_reg(2, RegFault), 32'h10);
    rd(part_reg(2, RegState), last_bit | (32'(FAULT_REGION) << 4) | 32'h8 | StHalted);
    check("status sub-core held while a fatal flag is set", 32'(fault_status[2].fault_subcore),
          last);
    wr(part_reg(2, RegFault), 32'h1);
    rd(part_reg(2, RegState), StDisabled);
    check("status sub-core cleared with the class", 32'(fault_status[2].fault_subcore), 0);
    check("status class cleared", 32'(fault_status[2].fault), FAULT_NONE);

    // A DISABLED partition's fatal event records its class and sub-core
    pulse_fault(FaultSrcDivExec, 2, 1'b0, FAULT_SUBSET, SubCores - 1);
    rd(part_reg(2, RegState), (32'(SubCores - 1) << StateSubcore) | (32'(FAULT_SUBSET) << 4));
    wr(part_reg(2, RegFault), 32'h8);
    rd(part_reg(2, RegState), StDisabled);
    wr(part_reg(2, RegCtrl), 32'h0);
  endtask

  // Each sub-core's clear of the region decides for its own scrub and verify events
  task automatic test_subcore_clear();
    localparam int Long = 6;
    localparam int Short = 1;
    int sources[2] = '{FaultSrcRfScrub, FaultSrcRfVerify};
    logic [31:0] unowned;
    logic [31:0] fault;
    logic [31:0] state;
    logic irq_seen;
    int trials = 0;
    $display("[%0t] region clear of each sub-core", $time);
    wr(part_reg(3, RegCtrl), 32'h100);
    for (int sc = 0; sc < SubCores; sc++) begin
      foreach (sources[i]) begin
        for (int order = 0; order < 2; order++) begin
          int hold = order == 0 ? Long : Short;
          int other = order == 0 ? Short : Long;
          for (int offset = -1; offset <= Long + 4; offset++) begin
            bit fatal = offset >= hold + 2;
            string what = $sformatf(
                "sub-core %0d source %0d, zeroed at e+%0d, other at e+%0d, %s%0d",
                sc,
                sources[i],
                hold + 1,
                other + 1,
                offset < 0 ? "event at e-" : "event at e+",
                offset < 0 ? -offset : offset
            );
            enable_with_event(3, sources[i], offset, hold, unowned, fault, state, irq_seen, sc,
                              other);
            check({what, ": UNOWNED"}, unowned, fatal ? 32'h0 : 32'h2);
            check({what, ": FAULT"}, fault, fatal ? 32'h1 : 32'h0);
            check({what, ": state"}, state,
                  fatal ? ((32'(sc) << StateSubcore) |
                                                     (32'(FAULT_ECC_DOUBLE) << 4) | 32'h8 |
                                                     StHalted) : StRunning);
            check({what, ": irq_o"}, 32'(irq_seen), 32'(fatal));
            recover(3);
            trials++;
          end
        end
      end
    end
    $display("[%0t] %0d enables with one sub-core's clear longer than the other's", $time, trials);

    // Scrub events of both sub-cores in one cycle while only sub-core 1 still clears
    if (SubCores > 1) begin
      clear_held[1][3] = 1'b1;
      wr(part_reg(3, RegCmd), 32'h1);
      part_resident[3] = 1'b1;
      idle(4);
      @(posedge clk);
      #InputDelay;
      fault_evt[0][FaultSrcRfScrub] = fatal_event(FaultSrcRfScrub, 3);
      fault_evt[1][FaultSrcRfScrub] = fatal_event(FaultSrcRfScrub, 3);
      @(posedge clk);
      #InputDelay;
      fault_evt = '0;
      check("owned scrub event beside a clearing sub-core: status", 32'(fault_status[3].state),
            StHalting);
      check("owned scrub event beside a clearing sub-core: sub-core",
            32'(fault_status[3].fault_subcore), 0);
      rd(RegUnowned, 32'h2);
      rd(part_reg(3, RegFault), 32'h1);
      clear_held[1][3] = 1'b0;
      recover(3);
    end
    wr(part_reg(3, RegCtrl), 32'h0);
  endtask

  // Corrected errors of both sub-cores, watchdogs of either
  task automatic test_subcore_counters();
    localparam int ToTop = 32767;
    int per_cycle = SubCores;
    $display("[%0t] corrected errors and watchdogs of %0d sub-cores", $time, SubCores);
    for (int p = 0; p < NumParts; p++) wr(part_reg(p, RegEcc), 32'h0);

    // Count every sub-core's correction, also two in one cycle
    @(posedge clk);
    #InputDelay;
    for (int sc = 0; sc < SubCores; sc++) ecc_corrected[sc] = sc == 0 ? 4'b0011 : 4'b0110;
    repeat (3) @(posedge clk);
    #InputDelay;
    ecc_corrected = '0;
    rd(part_reg(0, RegEcc), 32'd3);
    rd(part_reg(1, RegEcc), 32'(3 * per_cycle));
    rd(part_reg(2, RegEcc), SubCores > 1 ? 32'd3 : 32'd0);
    rd(part_reg(3, RegEcc), 32'd0);

    // Lose the corrections of the cycle of a clearing write, and count those of the next
    fork
      wr(part_reg(1, RegEcc), 32'h0);
      begin
        @(posedge clk);
        @(posedge clk);
        #InputDelay;
        ecc_corrected = '1;
        @(posedge clk);
        #InputDelay;
        ecc_corrected = '0;
        ecc_corrected[0][1] = 1'b1;
        @(posedge clk);
        #InputDelay;
        ecc_corrected = '0;
      end
    join
    rd(part_reg(1, RegEcc), 32'd1);
    wr(part_reg(1, RegEcc), 32'h0);

    // Saturate, with two corrections in the last cycle
    for (int p = 0; p < NumParts; p++) wr(part_reg(p, RegEcc), 32'h0);
    if (SubCores > 1) begin
      @(posedge clk);
      #InputDelay;
      ecc_corrected[0][2] = 1'b1;
      ecc_corrected[1][2] = 1'b1;
      repeat (ToTop) @(posedge clk);
      #InputDelay;
      ecc_corrected = '0;
      rd(part_reg(2, RegEcc), 32'hFFFE);
      @(posedge clk);
      #InputDelay;
      ecc_corrected[0][2] = 1'b1;
      ecc_corrected[1][2] = 1'b1;
      @(posedge clk);
      #InputDelay;
      ecc_corrected = '0;
      rd(part_reg(2, RegEcc), 32'hFFFF);
      @(posedge clk);
      #InputDelay;
      ecc_corrected[1][2] = 1'b1;
      @(posedge clk);
      #InputDelay;
      ecc_corrected = '0;
      rd(part_reg(2, RegEcc), 32'hFFFF);
    end
    for (int p = 0; p < NumParts; p++) wr(part_reg(p, RegEcc), 32'h0);

    // Watchdogs of the last sub-core, alone and with the first in the same cycle
    wr(part_reg(1, RegCtrl), 32'h100);
    @(posedge clk);
    #InputDelay;
    starve_wd[SubCores-1][1] = 1'b1;
    @(posedge clk);
    #InputDelay;
    starve_wd = '0;
    check("starve watchdog of the last sub-core: irq", 32'(irq[1]), 1);
    rd(part_reg(1, RegFault), 32'h100);
    rd(part_reg(1, RegState), StDisabled);
    @(posedge clk);
    #InputDelay;
    progress_wd[0][1] = 1'b1;
    progress_wd[SubCores-1][1] = 1'b1;
    starve_wd[SubCores-1][0] = 1'b1;
    @(posedge clk);
    #InputDelay;
    progress_wd = '0;
    starve_wd   = '0;
    rd(part_reg(1, RegFault), 32'h300);
    rd(part_reg(0, RegFault), 32'h100);
    wr(part_reg(1, RegFault), 32'h300);
    wr(part_reg(0, RegFault), 32'h300);
    wr(part_reg(1, RegCtrl), 32'h0);
    idle(1);
    check("watchdog irq cleared", 32'(irq), 0);
  endtask

  // Injection pulses
  task automatic test_injection();
    logic [31:0] value;
    bit seen_rf;
    bit seen_mask;
    $display("[%0t] injection pulses", $time);
    value = 32'd2 | (32'd77 << 2) | (32'd19 << 9) | (32'd33 << 14) | (32'd5 << 20) |
            (32'd1 << 26) | (32'd1 << 27);
    seen_rf = 1'b0;
    fork
      wr(RegInjectRf, value);
      begin
        repeat (4) begin
          @(posedge clk);
          #InputDelay;
          if (rf_inject[0].valid) begin
            seen_rf = 1'b1;
            check("inject bank", 32'(rf_inject[0].bank), 2);
            check("inject row", 32'(rf_inject[0].row), 77);
            check("inject word", 32'(rf_inject[0].word), 19);
            check("inject bit0", 32'(rf_inject[0].bit0), 33);
            check("inject bit1", 32'(rf_inject[0].bit1), 5);
            check("inject two", 32'(rf_inject[0].two_bits), 1);
            check("inject verify", 32'(rf_inject[0].verify), 1);
            @(posedge clk);
            #InputDelay;
            check("inject one cycle", 32'(rf_inject[0].valid), 0);
            break;
          end
        end
      end
    join
    check("inject seen", 32'(seen_rf), 1);
    seen_mask = 1'b0;
    fork
      wr(RegInjectMask, 32'd17 | (32'd1 << 5) | (32'd11 << 6));
      begin
        repeat (4) begin
          @(posedge clk);
          #InputDelay;
          if (mask_inject[0].valid) begin
            seen_mask = 1'b1;
            check("mask slot", 32'(mask_inject[0].slot), 17);
            check("mask stack", 32'(mask_inject[0].on_stack), 1);
            check("mask entry", 32'(mask_inject[0].entry), 11);
            break;
          end
        end
      end
    join
    check("mask inject seen", 32'(seen_mask), 1);
  endtask

  // Two INJECT_RF writes in back-to-back transfers, with the busy flag raised in one phase of the
  // second. Each accepted write gives one pulse with its own fields, two cycles after the pulse of
  // the first, and the flag is taken in the setup phase only.
  task automatic test_inject_pair();
    logic [31:0] value[2];
    rf_inject_t pulses[$];
    int pulse_cycles[$];
    int now;
    $display("[%0t] injection writes in back-to-back transfers", $time);
    for (int busy_phase = 0; busy_phase < 3; busy_phase++) begin
      for (int order = 0; order < 3; order++) begin
        logic refuse_second;
        refuse_second = (busy_phase == 1);
        value[0] = 32'd1 | (32'd96 << 2) | (32'd5 << 9) | (32'd3 << 14) | (32'(order != 0) << 27);
        value[1] = 32'd1 | (32'd96 << 2) | (32'd5 << 9) | (32'd17 << 14) | (32'(order != 1) << 27);
        pulses.delete();
        pulse_cycles.delete();
        now = 0;
        fork
          begin
            @(posedge clk);
            #InputDelay;
            psel = 1'b1;
            penable = 1'b0;
            pwrite = 1'b1;
            paddr = RegInjectRf;
            pwdata = value[0];
            pstrb = 4'hF;
            pprot = 3'b001;
            @(posedge clk);
            #InputDelay;
            penable = 1'b1;
            #InputDelay;
            check("PSLVERR of the first injection", 32'(pslverr), 0);
            @(posedge clk);
            #InputDelay;
            penable = 1'b0;
            pwdata = value[1];
            inject_busy[0] = (busy_phase == 1);
            @(posedge clk);
            #InputDelay;
            inject_busy[0] = (busy_phase == 2);
            penable = 1'b1;
            #InputDelay;
            check($sformatf("PSLVERR of the second injection, busy in phase %0d", busy_phase),
                  32'(pslverr), 32'(refuse_second));
            end_transfer();
            inject_busy = '0;
          end
          begin
            repeat (10) begin
              @(posedge clk);
              now++;
              if (rf_inject[0].valid) begin
                pulses.push_back(rf_inject[0]);
                pulse_cycles.push_back(now);
              end
            end
          end
        join
        check($sformatf(
              "pulses of two injection writes, order %0d, busy in phase %0d", order, busy_phase),
              32'(pulses.size()), refuse_second ? 1 : 2);
        foreach (pulses[i]) begin
          check("pair pulse bank", 32'(pulses[i].bank), 1);
          check("pair pulse row", 32'(pulses[i].row), 96);
          check("pair pulse word", 32'(pulses[i].word), 5);
          check("pair pulse bit0", 32'(pulses[i].bit0), i == 0 ? 3 : 17);
          check("pair pulse verify", 32'(pulses[i].verify), 32'(value[i][27]));
        end
        if (pulses.size() == 2) begin
          check("cycles between the pulses of back-to-back writes",
                32'(pulse_cycles[1] - pulse_cycles[0]), 2);
        end
      end
    end
  endtask

  initial begin
    $display("tb_ksc_safety with %0d sub-cores", SubCores);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    rf_init_done = 1'b0;
    part_resident = '0;
    part_busy = '0;
    clear_held = '0;
    fault_evt = '0;
    ecc_corrected = '0;
    starve_wd = '0;
    progress_wd = '0;
    issued = '0;
    reclaimed = '0;
    tags_held = '0;
    repeat (3) @(posedge clk);
    #InputDelay;
    rst_n = 1'b1;

    test_reset_values();
    test_access_rules();
    test_refusals();
    test_back_to_back();
    test_states();
    test_fatal();
    test_region_clear();
    test_report_only();
    test_all_partitions();
    test_injection();
    test_inject_pair();
    test_subcore_registers();
    test_inject_routing();
    if (SubCores > 1) test_subcore_faults();
    test_subcore_first();
    test_subcore_clear();
    test_subcore_counters();

    $display("[%0t] flush checked on every edge, high for %0d partition-cycles, %0d mismatches",
             $time, flush_cycles, flush_errors);
    errors += flush_errors + pulse_errors;
    if (flush_cycles == 0) begin
      errors++;
      $error("no partition was ever flushed, so the flush check saw nothing");
    end
    $display("[%0t] %0d checks, %0d errors", $time, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_ksc_safety FAILED");
    end
    $display("tb_ksc_safety PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_ksc_safety timed out");
  end

endmodule
