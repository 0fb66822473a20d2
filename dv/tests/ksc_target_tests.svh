// Scrubbing target tests

localparam int ScrubResetInterval = 256;
localparam int ScrubVisitLimit = 65_536;
localparam real ScrubLossLimit = 2.0;
localparam int ScrubWindowLength = 1024;

// Throughput mix with the scrubber off, then after a reset with it at its reset interval
class ksc_scrub_loss_test extends ksc_throughput_test;
  int unsigned     min_windows = 4;
  int unsigned     second_interval = ScrubResetInterval;
  bit              second_run;
  ksc_launch_item  first_items[$];
  real             run_ipc[2][TbSubCores];
  bit              run_measured[2];

  function new(ksc_env env);
    super.new(env);
    name = "scrub_loss";
    gen.body_length = 960;
    void'($value$plusargs("BODY=%d", gen.body_length));
    void'($value$plusargs("MIN_WINDOWS=%d", min_windows));
    void'($value$plusargs("SCRUB_SECOND=%d", second_interval));
  endfunction

  // Stop the scrubber for the first run, and leave or set it for the second
  virtual task configure();
    if (!second_run) env.apb.write(RegScrubInterval, 0);
    else if (second_interval == ScrubResetInterval)
      env.apb.check(RegScrubInterval, ScrubResetInterval, 32'hFFFF);
    else env.apb.write(RegScrubInterval, second_interval);
    super.configure();
  endtask

  // Launch new kernels in the first run and the same kernels again in the second
  task launch_same();
    if (!second_run) begin
      for (int w = 0; w < warps; w++) begin
        ksc_kernel kernel = gen.generate_kernel($sformatf("random_%0d", w),
                                                32'h0001_0000 * (w + 1), reg_min);
        ksc_launch_item item = env.make_launch(kernel, 0, reg_min);
        first_items.push_back(item);
        env.launch(item);
      end
    end else begin
      foreach (first_items[w]) begin
        ksc_launch_item item = env.make_launch(first_items[w].kernel, 0, reg_min);
        item.launch.cta = first_items[w].launch.cta;
        env.launch(item);
      end
    end
  endtask

  // Count retires over whole windows from the first window boundary after the last launch to
  // the last boundary before the first completion
  task measure_windows(int run_index);
    int unsigned accepted_base = env.launcher.accepted_count;
    int unsigned completed_base = env.sb.completed;
    longint      boundary;
    longint      start_cycle = -1;
    longint      start_retires[TbSubCores];
    longint      end_cycle;
    longint      end_retires[TbSubCores];
    int unsigned windows = 0;
    word_t       window;
    string       label = run_index == 0 ? "scrubber off" : "scrubber on";

    while (env.launcher.accepted_count < accepted_base + warps &&
           env.sb.completed == completed_base)
      @(posedge env.vif.clk);
    if (env.sb.completed != completed_base) begin
      env.sb.fail($sformatf("%s: a warp completed before all %0d were launched", label, warps));
      return;
    end

    // Locate the next window boundary through WINDOW
    env.apb.read(RegWindow, window);
    boundary = ksc_clock::cycle + (ScrubWindowLength - window[9:0]);
    $display("[test] %s: %s, last launch by cycle %0d, WINDOW %0d, next boundary at cycle %0d",
             name, label, ksc_clock::cycle, window[9:0], boundary);

    // Close a window at each boundary while no warp has completed
    while (env.sb.completed == completed_base) begin
      if (ksc_clock::cycle >= boundary) begin
        if (start_cycle < 0) begin
          start_cycle = ksc_clock::cycle;
          start_retires = env.monitor.retires_of;
        end else begin
          windows++;
          end_cycle = ksc_clock::cycle;
          end_retires = env.monitor.retires_of;
        end
        boundary += ScrubWindowLength;
      end
      @(posedge env.vif.clk);
    end
    $display("[test] %s: %s, first completion at cycle %0d, %0d whole windows measured", name,
             label, ksc_clock::cycle, windows);
    if (windows < min_windows) begin
      env.sb.fail($sformatf("%s: only %0d whole windows with every warp resident, %0d needed",
                            label, windows, min_windows));
      return;
    end
    run_measured[run_index] = 1;
    for (int sc = 0; sc < TbSubCores; sc++) begin
      run_ipc[run_index][sc] = real'(end_retires[sc] - start_retires[sc]) / real'(end_cycle - start_cycle);
      $display("[test] %s: %s, sub-core %0d, %0d retires in %0d cycles from cycle %0d, ipc %0.4f", name, label,
               sc, end_retires[sc] - start_retires[sc], end_cycle - start_cycle, start_cycle,
               run_ipc[run_index][sc]);
    end
  endtask

  task one_run(int run_index);
    env.wait_init();
    configure();
    $display("[test] %s: run %0d configured at cycle %0d", name, run_index, ksc_clock::cycle);
    fork
      measure_windows(run_index);
      begin
        launch_same();
        env.wait_done();
      end
    join
    env.wait_ports_idle();
    $display("[test] %s: run %0d completed at cycle %0d", name, run_index, ksc_clock::cycle);
  endtask

  virtual task run();
    real loss;
    int  worst;
    env.start();
    env.reset(10);
    env.apb.check(RegId, IdValue);
    one_run(0);

    // Reset the core between the runs so both start from the same state
    second_run = 1;
    env.reset(10);
    one_run(1);
    env.final_checks();

    if (!run_measured[0] || !run_measured[1]) begin
      env.sb.fail("scrub loss was not measured in both runs");
      return;
    end
    // Judge the loss in every sub-core, since each has its own scrubber
    for (int sc = 0; sc < TbSubCores; sc++) begin
      real here = 100.0 * (run_ipc[0][sc] - run_ipc[1][sc]) / run_ipc[0][sc];
      if (sc == 0 || here > loss) begin
        loss = here;
        worst = sc;
      end
    end
    $display("SCRUB loss=%0.2f%% ipc_off=%0.4f ipc_on=%0.4f interval=%0d limit=%0.1f%% subcore=%0d result=%s",
             loss, run_ipc[0][worst], run_ipc[1][worst], second_interval, ScrubLossLimit, worst,
             loss <= ScrubLossLimit ? "MET" : "MISSED");
    if (loss > ScrubLossLimit)
      env.sb.fail($sformatf("scrub loss %0.2f%% in sub-core %0d above the %0.1f%% limit", loss, worst,
                            ScrubLossLimit));
  endtask
endclass

// Latent single-bit errors spread over every bank, each found once within the visit limit
class ksc_scrub_visit_test extends ksc_review_test;
  localparam int ReadCycles = 2 * NumParts;
  int unsigned poll_cycles = 256;
  int unsigned inject_gap = 0;
  int unsigned refusals = 0;
  bit refused_now;
  word_t read_back;

  typedef struct {
    int bank;
    int row;
    int subcore;
  } site_t;

  function new(ksc_env env, string name);
    super.new(name, env);
    void'($value$plusargs("POLL=%d", poll_cycles));
    void'($value$plusargs("INJECT_GAP=%d", inject_gap));
  endfunction

  // Give the four partitions regions that cover all 64 blocks and enable them
  virtual task configure();
    longint start = ksc_clock::cycle;
    env.apb.check(RegScrubInterval, ScrubResetInterval, 32'hFFFF);
    for (int p = 0; p < NumParts; p++) begin
      env.set_region(p, 16 * p, 16 * p + 16);
      watch_part[p] = 1;
    end
    for (int p = 0; p < NumParts; p++) env.enable(p);

    // Wait for the region clears, so they cannot overwrite an injected error
    while (env.vif.launch_ready !== 4'hF && ksc_clock::cycle - start < 2000) @(posedge env.vif.clk);
    if (env.vif.launch_ready !== 4'hF)
      env.sb.fail($sformatf("launch_ready_o %b 2000 cycles after enable", env.vif.launch_ready));
  endtask

  // Rows 8k + bank of each bank, and its first and last rows, in every sub-core's register file
  function void pick_sites(output site_t sites[$]);
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int bank = 0; bank < 4; bank++) begin
        for (int row = bank; row < 128; row += 8) sites.push_back('{bank, row, sc});
        if (bank != 0) sites.push_back('{bank, 0, sc});
        sites.push_back('{bank, 127, sc});
      end
  endfunction

  task read_counts(output int unsigned counts[NumParts]);
    word_t data;
    for (int p = 0; p < NumParts; p++) begin
      env.apb.read(part_reg(p, PartEccCorrected), data);
      counts[p] = data[15:0];
    end
  endtask

  virtual task stimulus();
    site_t       sites[$];
    int unsigned expected[NumParts];
    int unsigned counts[NumParts];
    int unsigned last_counts[NumParts];
    int unsigned visited;
    longint      first_write = -1;
    longint      elapsed;
    longint      all_seen = -1;
    longint      next_report = 8192;
    bit          over;
    bit          flags_clear = 1;
    word_t       data;

    // Check no correction is counted before the injections
    read_counts(counts);
    foreach (counts[p])
      if (counts[p] != 0) env.sb.fail($sformatf("partition %0d ECC_CORRECTED %0d before injection",
                                               p, counts[p]));

    // Flip one bit of one word in each chosen row without verify, so the error stays latent
    pick_sites(sites);
    foreach (sites[i]) begin
      int word = (sites[i].row * 7 + sites[i].bank * 3) % 32;
      int bit_index = (sites[i].row + 5 * sites[i].bank) % 39;
      expected[sites[i].row / 32]++;
      if (first_write < 0) first_write = ksc_clock::cycle;
      // Retry a write that the register file refuses while it cannot take another injection
      refused_now = 1;
      while (refused_now) begin
        env.apb.access(1, RegInjectRf, inject_rf(sites[i].bank, sites[i].row, word, bit_index, 0, 0, 0,
                                                 sites[i].subcore),
                       4'hF, 3'b001, read_back, refused_now);
        if (refused_now) refusals++;
      end
      repeat (inject_gap) @(posedge env.vif.clk);
    end
    $display("[test] %s: %0d errors injected in %0d cycles, %0d writes refused as busy, per partition %0d %0d %0d %0d",
             name, sites.size(), ksc_clock::cycle - first_write, refusals, expected[0], expected[1],
             expected[2], expected[3]);

    // Poll the counts, and time the last read to end at the limit
    do begin
      repeat (poll_cycles) @(posedge env.vif.clk);
      read_counts(counts);
      elapsed = ksc_clock::cycle - first_write;
      foreach (counts[p]) begin
        if (counts[p] > expected[p]) over = 1;
        if (env.sb.verbose && counts[p] != last_counts[p])
          $display("[test] %s: %0d cycles, partition %0d corrected %0d", name, elapsed, p,
                   counts[p]);
      end
      last_counts = counts;
      if (all_seen < 0 && counts == expected) all_seen = elapsed;
      if (elapsed >= next_report) begin
        $display("[test] %s: %0d cycles, corrected %0d %0d %0d %0d", name, elapsed, counts[0],
                 counts[1], counts[2], counts[3]);
        next_report += 8192;
      end
    end while (elapsed + poll_cycles + 2 * ReadCycles < ScrubVisitLimit);
    repeat (ScrubVisitLimit - ReadCycles - elapsed) @(posedge env.vif.clk);
    read_counts(counts);
    elapsed = ksc_clock::cycle - first_write;

    // Check each partition counted exactly its own errors
    visited = 0;
    foreach (counts[p]) begin
      visited += counts[p] < expected[p] ? counts[p] : expected[p];
      if (counts[p] > expected[p]) over = 1;
      if (counts[p] != expected[p])
        env.sb.fail($sformatf("partition %0d ECC_CORRECTED %0d after %0d cycles, expected %0d", p,
                              counts[p], elapsed, expected[p]));
    end
    if (over) env.sb.fail("a correction was counted more than once");
    if (elapsed > ScrubVisitLimit)
      env.sb.fail($sformatf("final read ended %0d cycles after the first injection", elapsed));

    // Check nothing was reported as a fault or as unowned
    for (int p = 0; p < NumParts; p++) begin
      env.apb.read(part_reg(p, PartFault), data);
      if (data != 0) begin
        flags_clear = 0;
        env.sb.fail($sformatf("partition %0d FAULT %08h after single-bit errors", p, data));
      end
      expect_state(p, PART_RUNNING, "after the scrub pass");
    end
    env.apb.read(RegUnowned, data);
    if (data != 0) begin
      flags_clear = 0;
      env.sb.fail($sformatf("UNOWNED %08h after single-bit errors", data));
    end

    $display("SCRUB visited=%0d/%0d counted=%0d cycles=%0d limit=%0d result=%s", visited,
             sites.size(), counts.sum(), all_seen < 0 ? elapsed : all_seen, ScrubVisitLimit,
             visited == sites.size() && !over && flags_clear && elapsed <= ScrubVisitLimit ?
             "MET" : "MISSED");
  endtask
endclass

// Throughput of a mix in which every second FMA-pipe pick is packed FP16 or FDOT2 and every second
// INT-pipe pick is IDP4
class ksc_throughput_packed_test extends ksc_throughput_test;
  localparam int PrologueLength = 10;

  int unsigned fma_body;
  int unsigned packed_body;
  int unsigned int_body;
  int unsigned idp4_body;
  int unsigned fma_all;
  int unsigned packed_all;
  int unsigned int_all;
  int unsigned idp4_all;

  function new(ksc_env env);
    super.new(env);
    name = "throughput_packed";
    gen.weight_int = 50;
    gen.weight_const = 0;
    gen.weight_fp = 50;
    gen.packed_alternate = 1;
  endfunction

  // Count the FMA-pipe and INT-pipe instructions of a kernel, in its random body and in all of it
  function void count_mix(ksc_kernel kernel);
    int body_end = kernel.words.size() - 1 - reg_min;
    foreach (kernel.words[i]) begin
      bit [5:0] op = kernel.words[i][63:58];
      bit in_body = i >= PrologueLength && i < body_end;
      if (op inside {[OP_FADD : OP_FDOT2]}) begin
        fma_all++;
        if (in_body) fma_body++;
        if (op >= OP_HADD2) begin
          packed_all++;
          if (in_body) packed_body++;
        end
      end else if (op <= OP_IDP4) begin
        int_all++;
        if (in_body) int_body++;
        if (op == OP_IDP4) begin
          idp4_all++;
          if (in_body) idp4_body++;
        end
      end
    end
  endfunction

  virtual task stimulus();
    fork
      measure();
    join_none
    for (int w = 0; w < warps; w++) begin
      ksc_kernel kernel = gen.generate_kernel($sformatf("random_%0d", w), 32'h0001_0000 * (w + 1),
                                              reg_min);
      count_mix(kernel);
      env.launch(env.make_launch(kernel, 0, reg_min));
    end
  endtask

  function real share(int unsigned part, int unsigned whole);
    return whole == 0 ? 0.0 : real'(part) / real'(whole);
  endfunction

  virtual task run();
    real packed_share;
    real idp4_share;
    super.run();
    packed_share = share(packed_body, fma_body);
    idp4_share = share(idp4_body, int_body);
    $display("[test] %s: body %0d FMA-pipe with %0d packed, %0d INT-pipe with %0d IDP4", name,
             fma_body, packed_body, int_body, idp4_body);
    $display("[test] %s: whole kernels %0d FMA-pipe with %0d packed, %0d INT-pipe with %0d IDP4", name,
             fma_all, packed_all, int_all, idp4_all);
    $display("THROUGHPUT_PACKED ipc=%0.3f target=%0.2f packed_share=%0.3f idp4_share=%0.3f whole_packed_share=%0.3f whole_idp4_share=%0.3f result=%s",
             measured_ipc, target, packed_share, idp4_share, share(packed_all, fma_all),
             share(idp4_all, int_all), measured && measured_ipc >= target ? "MET" : "MISSED");

    // Alternation gives half of each pipe's body instructions, within one per kernel
    if (packed_share < 0.49 || packed_share > 0.51 || idp4_share < 0.49 || idp4_share > 0.51)
      env.sb.fail($sformatf("mix not half packed: %0.3f of FMA-pipe and %0.3f of INT-pipe %s",
                            packed_share, idp4_share, "body instructions"));
  endtask
endclass

// Build a target test by name, or return null
function automatic ksc_test target_test(string name, ksc_env env);
  case (name)
    "scrub_loss": begin
      automatic ksc_scrub_loss_test t = new(env);
      return t;
    end
    "scrub_visit", "scrub_visit_spaced": begin
      automatic ksc_scrub_visit_test t = new(env, name);
      return t;
    end
    "throughput_packed": begin
      automatic ksc_throughput_packed_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
