// Scoreboard testbench

module tb_ksc_scoreboard;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned RandomCycles = 4000;

  logic                                     clk;
  logic                                     rst_n;
  issue_t                                   issue;
  sb_clr_t     [NumSbClr-1:0]               clr;
  warp_init_t                               warp_init;
  dec_t        [NumSlots-1:0]               head_next;
  dec_t        [NumSlots-1:0]               head_after_pop;
  logic        [NumSlots-1:0]               hazard_free;

  // Head that each warp shows in this cycle, as the scoreboard must have taken it
  dec_t        [NumSlots-1:0]               head;

  // Reference pending bits
  bit          [NumSlots-1:0][ MaxRegs-1:0] ref_reg;
  bit          [NumSlots-1:0][NumPreds-1:0] ref_pred;

  int unsigned                              errors;
  int unsigned                              checks;
  int unsigned                              hazards_seen;
  int unsigned                              free_seen;
  int unsigned                              kind_seen    [8];

  ksc_scoreboard u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .issue_i      (issue),
      .clr_i        (clr),
      .warp_init_i  (warp_init),
      .head_next_i     (head_next),
      .head_after_pop_i(head_after_pop),
      .hazard_free_o   (hazard_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expected hazard of one head against the reference bits
  function automatic bit expect_free(int w, dec_t h, output int kind);
    kind = 0;
    if (h.reads_a && ref_reg[w][h.ra]) kind = 1;
    else if (h.reads_b && ref_reg[w][h.rb]) kind = 2;
    else if (h.reads_c && ref_reg[w][h.rc]) kind = 3;
    else if (h.guard_en && ref_pred[w][h.guard_pred]) kind = 4;
    else if (h.reads_pa && ref_pred[w][h.pa]) kind = 5;
    else if (h.reads_pb && ref_pred[w][h.pb]) kind = 6;
    else if (h.wr_kind == WR_REG && ref_reg[w][h.rd]) kind = 7;
    else if (h.wr_kind == WR_PRED && ref_pred[w][h.rd[1:0]]) kind = 7;
    return kind == 0;
  endfunction

  // Random head that mostly touches low registers so hazards are frequent
  function automatic dec_t random_head();
    dec_t h;
    h            = '0;
    h.reads_a    = 1'($urandom);
    h.reads_b    = 1'($urandom);
    h.reads_c    = ($urandom_range(0, 3) == 0);
    h.reads_pa   = ($urandom_range(0, 3) == 0);
    h.reads_pb   = ($urandom_range(0, 3) == 0);
    h.guard_en   = 1'($urandom);
    h.guard_pred = 2'($urandom);
    h.pa         = 2'($urandom);
    h.pb         = 2'($urandom);
    h.ra         = 6'($urandom_range(0, 11));
    h.rb         = 6'($urandom_range(0, 11));
    h.rc         = 6'($urandom_range(0, 11));
    h.rd         = 6'($urandom_range(0, 11));
    h.wr_kind    = wr_kind_e'($urandom_range(0, 2));
    h.imm        = $urandom;
    return h;
  endfunction

  // Compare every warp's hazard output with the reference
  task automatic check_all(input string what);
    int kind;
    bit want;
    for (int w = 0; w < NumSlots; w++) begin
      want = expect_free(w, head[w], kind);
      checks++;
      kind_seen[kind]++;
      if (want) free_seen++;
      else hazards_seen++;
      if (hazard_free[w] !== want) begin
        errors++;
        if (errors <= 10) begin
          $error("%s: warp %0d hazard_free %b, expected %b (kind %0d)", what, w, hazard_free[w],
                 want, kind);
        end
      end
    end
  endtask

  // Drive nothing for one cycle
  task automatic idle_inputs();
    issue     = '0;
    clr       = '0;
    warp_init = '0;
  endtask

  // Apply the inputs of this cycle to the reference at the clock edge
  task automatic step();
    @(posedge clk);
    for (int w = 0; w < NumSlots; w++) begin
      head[w] = (issue.valid && issue.slot == slot_t'(w)) ? head_after_pop[w] : head_next[w];
    end
    for (int k = 0; k < NumSbClr; k++) begin
      if (clr[k].valid && clr[k].kind == WR_REG) ref_reg[clr[k].slot][clr[k].idx] = 0;
      if (clr[k].valid && clr[k].kind == WR_PRED) ref_pred[clr[k].slot][clr[k].idx[1:0]] = 0;
    end
    if (issue.valid && issue.inst.wr_kind == WR_REG) ref_reg[issue.slot][issue.inst.rd] = 1;
    if (issue.valid && issue.inst.wr_kind == WR_PRED) ref_pred[issue.slot][issue.inst.rd[1:0]] = 1;
    if (warp_init.valid) begin
      ref_reg[warp_init.slot]  = '0;
      ref_pred[warp_init.slot] = '0;
    end
    @(negedge clk);
  endtask

  // Show a new head in one warp from the next cycle on, with nothing else going on
  task automatic show(input int w, input dec_t h);
    idle_inputs();
    head_next[w]      = h;
    head_after_pop[w] = h;
    step();
  endtask

  // Directed check of one warp's hazard by hand
  task automatic expect_w(input int w, input bit want, input string what);
    #1;
    checks++;
    if (hazard_free[w] !== want) begin
      errors++;
      $error("%s: warp %0d hazard_free %b, expected %b", what, w, hazard_free[w], want);
    end
  endtask

  initial begin
    dec_t h;
    int   slot;
    int   cnt;
    bit   used [NumSlots][MaxRegs + NumPreds];

    errors = 0;
    checks = 0;
    hazards_seen = 0;
    free_seen = 0;
    ref_reg = '0;
    ref_pred = '0;
    head = '0;
    head_next = '0;
    head_after_pop = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    #1;
    check_all("after reset");

    // Directed: a register destination blocks its readers and writers
    $display("tb_ksc_scoreboard: directed register and predicate hazards");
    issue = '0;
    issue.valid = 1'b1;
    issue.slot = 5'd3;
    issue.inst.wr_kind = WR_REG;
    issue.inst.rd = 6'd17;
    h = '0;
    h.reads_c = 1'b1;
    h.rc = 6'd17;
    head_after_pop[3] = h;
    step();
    expect_w(3, 0, "reads rc=R17 pending, head after the issue");
    h.rc = 6'd16;
    show(3, h);
    expect_w(3, 1, "reads rc=R16 free");
    h.wr_kind = WR_REG;
    h.rd = 6'd17;
    show(3, h);
    expect_w(3, 0, "writes R17 pending");
    show(4, h);
    expect_w(4, 1, "other warp unaffected");

    // Directed: a predicate destination blocks guard and predicate sources
    issue.valid = 1'b1;
    issue.slot = 5'd3;
    issue.inst = '0;
    issue.inst.wr_kind = WR_PRED;
    issue.inst.rd = 6'd6;
    h = '0;
    h.guard_en = 1'b1;
    h.guard_pred = 2'd2;
    head_after_pop[3] = h;
    step();
    expect_w(3, 0, "guard P2 pending");
    h.guard_en = 1'b0;
    show(3, h);
    expect_w(3, 1, "guard off");
    h.reads_pb = 1'b1;
    h.pb = 2'd2;
    show(3, h);
    expect_w(3, 0, "pb P2 pending");

    // Directed: a release on any port frees the bit
    clr[2].valid = 1'b1;
    clr[2].slot  = 5'd3;
    clr[2].kind  = WR_PRED;
    clr[2].idx   = 6'd2;
    step();
    idle_inputs();
    expect_w(3, 1, "P2 released");
    h = '0;
    h.reads_a = 1'b1;
    h.ra = 6'd17;
    show(3, h);
    expect_w(3, 0, "R17 still pending");
    warp_init.valid = 1'b1;
    warp_init.slot  = 5'd3;
    step();
    idle_inputs();
    expect_w(3, 1, "launch clears R17");
    ref_reg  = '0;
    ref_pred = '0;

    // Random issue, release and launch traffic
    $display("tb_ksc_scoreboard: %0d random cycles", RandomCycles);
    for (int c = 0; c < RandomCycles; c++) begin
      #1;
      check_all("random");
      idle_inputs();
      for (int w = 0; w < NumSlots; w++) begin
        head_next[w]      = random_head();
        head_after_pop[w] = random_head();
      end

      // Issue a destination that is not pending
      if ($urandom_range(0, 1) == 0) begin
        h = random_head();
        slot = $urandom_range(0, 7);
        if ((h.wr_kind == WR_REG && !ref_reg[slot][h.rd])
            || (h.wr_kind == WR_PRED && !ref_pred[slot][h.rd[1:0]])
            || h.wr_kind == WR_NONE) begin
          issue.valid = 1'b1;
          issue.slot  = slot_t'(slot);
          issue.inst  = h;
        end
      end

      // Release up to three distinct pending bits
      used = '{default: 0};
      for (int k = 0; k < NumSbClr; k++) begin
        if ($urandom_range(0, 2) != 0) begin
          slot = $urandom_range(0, 7);
          cnt  = $urandom_range(0, 11 + NumPreds);
          if (cnt < 12 && ref_reg[slot][cnt] && !used[slot][cnt]) begin
            clr[k].valid = 1'b1;
            clr[k].slot = slot_t'(slot);
            clr[k].kind = WR_REG;
            clr[k].idx = 6'(cnt);
            used[slot][cnt] = 1;
          end else if (cnt >= 12 && ref_pred[slot][cnt-12] && !used[slot][MaxRegs+cnt-12]) begin
            clr[k].valid = 1'b1;
            clr[k].slot = slot_t'(slot);
            clr[k].kind = WR_PRED;
            clr[k].idx = 6'(cnt - 12) | 6'h3C;
            used[slot][MaxRegs+cnt-12] = 1;
          end
        end
      end

      // Launch into a slot that nothing else touches this cycle
      if ($urandom_range(0, 63) == 0) begin
        slot = $urandom_range(0, 7);
        if (!(issue.valid && issue.slot == slot_t'(slot))) begin
          warp_init.valid = 1'b1;
          warp_init.slot  = slot_t'(slot);
          for (int k = 0; k < NumSbClr; k++) begin
            if (clr[k].slot == slot_t'(slot)) clr[k].valid = 1'b0;
          end
        end
      end
      step();
    end

    $display("tb_ksc_scoreboard: %0d checks, %0d hazards, %0d free", checks, hazards_seen,
             free_seen);
    for (int k = 1; k < 8; k++) begin
      if (kind_seen[k] == 0) begin
        errors++;
        $error("hazard kind %0d never exercised", k);
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_ksc_scoreboard: FAIL, %0d errors", errors);
    end
    $display("tb_ksc_scoreboard: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    #1000000;
    $fatal(1, "tb_ksc_scoreboard: watchdog expired");
  end

endmodule
