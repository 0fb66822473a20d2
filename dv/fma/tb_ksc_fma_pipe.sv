// FMA pipe testbench

module tb_ksc_fma_pipe;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  // Idle cycles in percent, mismatches printed in full, cycles per vector before a hang
  localparam int unsigned IdlePercent = 20;
  localparam int unsigned ShownMismatches = 8;
  localparam int unsigned ProgressStep = 10000;
  localparam int unsigned WatchdogSlack = 1000;

  // One lane of one vector file line
  class fma_vector;
    int unsigned             index;
    opcode_e                 opcode;
    logic        [  RmW-1:0] rm;
    logic        [FuncW-1:0] func;
    logic                    neg_a;
    logic                    neg_c;
    logic        [DataW-1:0] a;
    logic        [DataW-1:0] b;
    logic        [DataW-1:0] c;
    logic        [DataW-1:0] result;
    logic                    pred;

    // Check that two vectors can share one half-warp
    function bit same_controls(fma_vector other);
      return opcode == other.opcode && rm == other.rm && func == other.func &&
             neg_a == other.neg_a && neg_c == other.neg_c;
    endfunction

    function string describe();
      return $sformatf(
          "vector %0d %s rm %0d func %0d neg_a %0d neg_c %0d a %08h b %08h c %08h",
          index,
          opcode.name(),
          rm,
          func,
          neg_a,
          neg_c,
          a,
          b,
          c
      );
    endfunction
  endclass

  // Vector file reader
  class fma_vector_file;
    fma_vector vectors[$];

    function void load(string path);
      int fd, items;
      logic [7:0] opcode;
      fma_vector v;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "tb_ksc_fma_pipe: cannot open vector file '%s'", path);
      end
      while (!$feof(
          fd
      )) begin
        v = new();
        items = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h\n",
            opcode,
            v.rm,
            v.func,
            v.neg_a,
            v.neg_c,
            v.a,
            v.b,
            v.c,
            v.result,
            v.pred
        );
        if (items == -1) begin
          break;
        end
        if (items != 10) begin
          $fatal(1, "tb_ksc_fma_pipe: line %0d of '%s' has %0d fields, 10 expected",
                 vectors.size() + 1, path, items);
        end
        v.opcode = opcode_e'(opcode[OpcodeW-1:0]);
        v.index  = vectors.size();
        vectors.push_back(v);
      end
      $fclose(fd);
    endfunction
  endclass

  // One half-warp in flight
  class fma_half_warp;
    pipe_req_t req;
    fma_vector lane[HalfLanes];
    longint unsigned issue_cycle;
  endclass

  // Expected responses and the checks on them
  class fma_scoreboard;
    fma_half_warp pending[$];
    int unsigned checked;
    int unsigned idle_lanes;
    int unsigned mismatches;
    int unsigned wrong_vectors;
    int unsigned responses;
    int unsigned checked_by_opcode[1<<OpcodeW];
    int unsigned wrong_by_opcode[1<<OpcodeW];

    function void report(string what);
      mismatches++;
      if (mismatches <= ShownMismatches) begin
        $display("tb_ksc_fma_pipe: MISMATCH %s", what);
      end
    endfunction

    // Compare one response against the oldest half-warp in flight
    function void check(pipe_rsp_t rsp, longint unsigned cycle);
      fma_half_warp hw;
      fma_vector v;
      logic [DataW-1:0] seen;
      if (pending.size() != 0 && cycle > pending[0].issue_cycle + longint'(FmaStages)) begin
        report($sformatf("half-warp issued at cycle %0d never came back", pending[0].issue_cycle));
        void'(pending.pop_front());
      end
      if (!rsp.valid) begin
        return;
      end
      responses++;
      if (pending.size() == 0) begin
        report($sformatf("response at cycle %0d with nothing in flight", cycle));
        return;
      end
      hw = pending.pop_front();
      if (cycle != hw.issue_cycle + longint'(FmaStages)) begin
        report($sformatf(
               "response at cycle %0d for half-warp issued at %0d, latency %0d expected",
               cycle,
               hw.issue_cycle,
               FmaStages
               ));
      end
      if (rsp.half !== hw.req.half || rsp.meta !== hw.req.meta || rsp.mask !== hw.req.mask) begin
        report($sformatf(
               "envelope at cycle %0d: half %0b meta %h mask %h, expected %0b %h %h",
               cycle,
               rsp.half,
               rsp.meta,
               rsp.mask,
               hw.req.half,
               hw.req.meta,
               hw.req.mask
               ));
      end
      for (int l = 0; l < HalfLanes; l++) begin
        seen = rsp.result[l];
        v = hw.lane[l];
        if (v == null) begin
          idle_lanes++;
          if (seen !== '0 || rsp.pred[l] !== 1'b0) begin
            report($sformatf(
                   "idle lane %0d at cycle %0d: result %h pred %b, zero expected",
                   l,
                   cycle,
                   seen,
                   rsp.pred[l]
                   ));
          end
        end else begin
          checked++;
          checked_by_opcode[v.opcode]++;
          if (seen !== v.result || rsp.pred[l] !== v.pred) begin
            wrong_vectors++;
            wrong_by_opcode[v.opcode]++;
            report($sformatf(
                   "%s lane %0d: expected %08h pred %0b, seen %08h pred %0b",
                   v.describe(),
                   l,
                   v.result,
                   v.pred,
                   seen,
                   rsp.pred[l]
                   ));
          end
          if (checked % ProgressStep == 0) begin
            $display("tb_ksc_fma_pipe: %0d vectors checked, %0d mismatches", checked, mismatches);
          end
        end
      end
    endfunction
  endclass

  // Name of an opcode for the summary
  function automatic string opcode_name(int op);
    opcode_e code;
    code = opcode_e'(op);
    return code.name();
  endfunction

  // Pack consecutive vectors that share controls into one half-warp
  class fma_stimulus;
    fma_vector_file file;
    int unsigned next;

    function new(fma_vector_file file);
      this.file = file;
      next = 0;
    endfunction

    function bit done();
      return next >= file.vectors.size();
    endfunction

    function half_mask_t pick_mask();
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 60) begin
        return '1;
      end else if (choice < 70) begin
        return half_mask_t'(1) << $urandom_range(HalfLanes - 1);
      end else if (choice < 73) begin
        return '0;
      end
      return half_mask_t'($urandom);
    endfunction

    function fma_half_warp build(longint unsigned cycle);
      fma_half_warp hw;
      fma_vector first;
      logic [$bits(meta_t)-1:0] meta_bits;
      hw             = new();
      first          = file.vectors[next];
      hw.issue_cycle = cycle;
      hw.req         = 'x;
      hw.req.valid   = 1'b1;
      hw.req.half    = 1'($urandom);
      meta_bits      = $bits(meta_t)'({$urandom, $urandom, $urandom});
      hw.req.meta    = meta_t'(meta_bits);
      hw.req.opcode  = first.opcode;
      hw.req.rm      = first.rm;
      hw.req.func    = first.func;
      hw.req.neg_a   = first.neg_a;
      hw.req.neg_c   = first.neg_c;
      hw.req.mask    = pick_mask();
      hw.req.pa      = half_mask_t'($urandom);
      hw.req.pb      = half_mask_t'($urandom);
      for (int l = 0; l < HalfLanes; l++) begin
        hw.lane[l] = null;
        if (hw.req.mask[l] && !done() && file.vectors[next].same_controls(first)) begin
          hw.lane[l]  = file.vectors[next];
          hw.req.a[l] = hw.lane[l].a;
          hw.req.b[l] = hw.lane[l].b;
          hw.req.c[l] = hw.lane[l].c;
          next++;
        end else begin
          // Idle lanes carry unknown or random operands
          hw.req.mask[l] = 1'b0;
          if ($urandom_range(1) == 0) begin
            hw.req.a[l] = $urandom;
            hw.req.b[l] = $urandom;
            hw.req.c[l] = $urandom;
          end
        end
      end
      return hw;
    endfunction
  endclass

  // Clock, reset and the unit
  logic clk;
  logic rst_n;
  pipe_req_t req;
  pipe_rsp_t rsp;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ksc_fma_pipe u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  // End a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $fatal(1, "tb_ksc_fma_pipe: watchdog expired after %0d cycles", cycle);
    end
  end

  // Drive half-warps and check responses on the falling edge
  initial begin
    fma_vector_file file;
    fma_stimulus stimulus;
    fma_scoreboard scoreboard;
    fma_half_warp hw;
    string path;
    int unsigned sent;
    int unsigned idle_cycles;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_ksc_fma_pipe: +vectors=PATH is required");
    end
    file = new();
    file.load(path);
    $display("tb_ksc_fma_pipe: read %0d vectors from %s", file.vectors.size(), path);
    if (file.vectors.size() == 0) begin
      $fatal(1, "tb_ksc_fma_pipe: no vectors read");
    end
    stimulus = new(file);
    scoreboard = new();
    watchdog_limit = 2 * longint'(file.vectors.size()) + longint'(WatchdogSlack);
    sent = 0;
    idle_cycles = 0;

    // Reset
    rst_n = 1'b0;
    req = 'x;
    req.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Send every vector
    while (!stimulus.done()) begin
      @(negedge clk);
      scoreboard.check(rsp, cycle);
      if ($urandom_range(99) < IdlePercent) begin
        req = 'x;
        req.valid = 1'b0;
        idle_cycles++;
      end else begin
        hw  = stimulus.build(cycle);
        req = hw.req;
        scoreboard.pending.push_back(hw);
        sent++;
      end
    end

    // Drain
    @(negedge clk);
    scoreboard.check(rsp, cycle);
    req = 'x;
    req.valid = 1'b0;
    while (scoreboard.pending.size() != 0) begin
      @(negedge clk);
      scoreboard.check(rsp, cycle);
    end
    repeat (FmaStages + 1) begin
      @(negedge clk);
      scoreboard.check(rsp, cycle);
    end

    $display(
        "tb_ksc_fma_pipe: %0d half-warps, %0d idle cycles, %0d responses, %0d idle lanes checked",
        sent, idle_cycles, scoreboard.responses, scoreboard.idle_lanes);
    $display("tb_ksc_fma_pipe: %0d of %0d vectors checked, %0d mismatches", scoreboard.checked,
             file.vectors.size(), scoreboard.mismatches);

    // Report each opcode's tally
    for (int op = 0; op < (1 << OpcodeW); op++) begin
      if (scoreboard.checked_by_opcode[op] != 0) begin
        $display("tb_ksc_fma_pipe: %s %0d vectors, %0d wrong", opcode_name(op),
                 scoreboard.checked_by_opcode[op], scoreboard.wrong_by_opcode[op]);
      end
    end
    if (scoreboard.mismatches != 0 || scoreboard.checked != file.vectors.size() ||
        scoreboard.responses != sent) begin
      $display("FMA: %0d passed, %0d failed", scoreboard.checked - scoreboard.wrong_vectors,
               file.vectors.size() - scoreboard.checked + scoreboard.mismatches);
      $fatal(1, "tb_ksc_fma_pipe: FAILED");
    end
    $display("FMA: %0d passed, 0 failed", scoreboard.checked);
    $finish;
  end

endmodule
