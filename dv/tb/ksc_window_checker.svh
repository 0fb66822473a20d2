// Scheduler window checker

localparam int WindowCycles = 1024;
localparam int WindowSlots = 1024;
localparam bit [11:0] PartReclaimed = 12'h30;
localparam int LongestSpan = 16;

// One retired instruction and the cycles in which it can have issued
typedef struct {
  int     seq;
  int     lane;
  longint retired;
  bit     reclaimed;
  bit     trapped;
  word_t  pc;
  longint lo;
  longint hi;
  longint estimate;
} ksc_issue_t;

// One completed APB access
typedef struct {
  longint    at;
  bit        write;
  bit [11:0] addr;
  word_t     data;
  bit [3:0]  strb;
  bit        error;
} ksc_apb_access_t;

// Issues of one partition in one window
typedef struct {
  int certain;
  int estimate;
  int possible;
  int reclaimed_certain;
  int reclaimed_estimate;
  int reclaimed_possible;
} ksc_window_count_t;

// Configuration that the scheduler latched for one window
typedef struct {
  int budget;
  bit slack;
  bit unsure;
} ksc_window_cfg_t;

class ksc_warp_trace;
  int         part;
  longint     launched;
  ksc_issue_t issues[int];
endclass

// Everything seen between two resets
class ksc_trace_epoch;
  longint            origin;
  longint            last = -1;
  ksc_warp_trace     warps[int];
  ksc_apb_access_t   accesses[$];
  int                windows;
  ksc_window_count_t counts[NumParts][$];
  ksc_window_cfg_t   cfg[NumParts][$];
  ksc_issue_t        flat[NumParts][$];

  // Issues by the windows they can belong to: one, two neighbours, or more (by window number)
  int                single[NumParts][$];
  int                single_plain[NumParts][$];
  int                paired[NumParts][$];
  int                paired_plain[NumParts][$];
  ksc_issue_t        wide[NumParts][$];
endclass

class ksc_window_checker;
  ksc_vif_t          vif;
  ksc_code_image     code;
  ksc_mem_model      memory;
  ksc_trace_epoch    epochs[$];
  ksc_trace_epoch    now;
  longint            edge_count;
  longint            launch_seen[int];

  // The units leave reset on the third edge after rst_ni rises, and WINDOW is 0 in their first cycle
  int                origin_delay = 3;

  // Fewest cycles from issue to retire on each lane without register reads, and after a trap
  int                min_latency[NumRetire] = '{11, 12, 5, 5};
  int                min_trap_latency = 4;

  // Register reads delay the collector hand-off from the second cycle after issue to the fourth
  int                read_delay = 2;

  // Let a waiting issue follow its producer's retire by one cycle, which allows the trace to lag the
  // scoreboard or control release by up to two cycles
  int                release_gap = 1;

  int unsigned       errors;
  int unsigned       checks;
  int unsigned       register_checks;
  int unsigned       register_estimates;
  int unsigned       register_reports;
  int unsigned       unsure_windows;
  bit                evaluated;

  function new(ksc_vif_t vif, ksc_code_image code, ksc_mem_model memory);
    this.vif = vif;
    this.code = code;
    this.memory = memory;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $error("[window] %s", text);
  endfunction

  function int window_of(ksc_trace_epoch epoch, longint at);
    longint offset = at - epoch.origin;
    if (offset < 0) return -1;
    return int'(offset / WindowCycles);
  endfunction

  function int position_of(ksc_trace_epoch epoch, longint at);
    longint offset = at - epoch.origin;
    if (offset < 0) return -1;
    return int'(offset % WindowCycles);
  endfunction

  // Window that holds the current cycle, for tests that note what they measured
  function int current_window();
    if (now == null) return -1;
    return window_of(now, edge_count);
  endfunction

  function int current_position();
    if (now == null) return -1;
    return position_of(now, edge_count);
  endfunction

  task run();
    bit in_reset = 1;
    forever begin
      @(posedge vif.clk);
      edge_count++;

      // Close the epoch at reset and open a new one at the release
      if (vif.rst_n !== 1'b1) begin
        if (!in_reset && now != null) now.last = edge_count - 1;
        in_reset = 1;
        continue;
      end
      if (in_reset) begin
        in_reset = 0;
        now = new();
        now.origin = edge_count + origin_delay;
        epochs.push_back(now);
      end

      // Note launches, retires and APB accesses of this cycle
      if (vif.launch_valid === 1'b1 && vif.launch_ready[vif.launch.part] === 1'b1)
        launch_seen[int'(vif.launch.launch_id)] = edge_count;
      for (int l = 0; l < NumRetire; l++)
        if (vif.retire[l].valid === 1'b1) record_retire(l, vif.retire[l]);
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
        ksc_apb_access_t access;
        access.at = edge_count;
        access.write = vif.pwrite;
        access.addr = vif.paddr;
        access.data = vif.pwrite ? vif.pwdata : vif.prdata;
        access.strb = vif.pstrb;
        access.error = vif.pslverr;
        now.accesses.push_back(access);
        if (!access.write && access.addr == RegWindow && !access.error) check_window_read(access);
      end
    end
  endtask

  function void record_retire(int lane, retire_t r);
    ksc_warp_trace warp;
    ksc_issue_t    issue;
    int            id = int'(r.launch_id);
    if (!now.warps.exists(id)) begin
      warp = new();
      warp.part = r.part;
      warp.launched = launch_seen.exists(id) ? launch_seen[id] : now.origin;
      now.warps[id] = warp;
    end
    warp = now.warps[id];
    issue.seq = r.seq;
    issue.lane = lane;
    issue.retired = edge_count;
    issue.reclaimed = r.reclaimed;
    issue.trapped = r.cause != TRAP_NONE;
    issue.pc = r.pc;
    if (warp.issues.exists(issue.seq))
      fail($sformatf("launch %0d retires seq %0d twice", id, issue.seq));
    warp.issues[issue.seq] = issue;
  endfunction

  // Compare the WINDOW register with the own count
  function void check_window_read(ksc_apb_access_t access);
    int position = position_of(now, access.at);
    register_checks++;
    if (position < 0 || access.data[9:0] != position[9:0])
      fail($sformatf("WINDOW read %0d in cycle %0d, own count %0d", access.data[9:0], access.at,
                     position));
  endfunction

  // Bound the issue cycle of every instruction of a warp
  function void bound_warp(ksc_trace_epoch epoch, ksc_warp_trace warp, int id);
    longint release_reg[64];
    longint release_pred[4];
    longint previous_lo;
    longint previous_ctrl;
    longint later_hi;
    int     seqs[$];
    foreach (warp.issues[seq]) seqs.push_back(seq);
    foreach (release_reg[r]) release_reg[r] = -1;
    foreach (release_pred[p]) release_pred[p] = -1;
    previous_lo = warp.launched - 2;
    previous_ctrl = -1;

    // Earliest issue: three cycles after the previous issue and after every release it waits for
    foreach (seqs[i]) begin
      ksc_issue_t issue = warp.issues[seqs[i]];
      ksc_inst    inst = new(code.get(issue.pc));
      bit [63:0]  reads = inst.reads();
      bit [3:0]   preds = inst.reads_preds();
      longint     lo = previous_lo + 3 * (i == 0 ? 1 : seqs[i] - seqs[i-1]);
      if (previous_ctrl >= 0 && lo < previous_ctrl + release_gap) lo = previous_ctrl + release_gap;

      // Skip the operands of a trapped instruction, since decode may have dropped them
      if (issue.trapped) begin
        reads = '0;
        preds = '0;
      end
      for (int r = 0; r < 64; r++)
        if ((reads[r] || (inst.writes_reg() && inst.rd == r && !issue.trapped)) && release_reg[r] >= 0 &&
            lo < release_reg[r] + release_gap)
          lo = release_reg[r] + release_gap;
      // Take no guard dependency for SSY, SYNC and BAR, whose guard is ignored and not read
      if (inst.guard_en && !issue.trapped && !(inst.opcode inside {OP_SSY, OP_SYNC, OP_BAR}))
        preds[inst.guard_pred] = 1;
      if (inst.writes_pred() && !issue.trapped) preds[inst.rd[1:0]] = 1;
      for (int p = 0; p < 4; p++)
        if (preds[p] && release_pred[p] >= 0 && lo < release_pred[p] + release_gap)
          lo = release_pred[p] + release_gap;
      issue.lo = lo;
      previous_lo = lo;
      previous_ctrl = issue.lane == RetireCtrl ? issue.retired : -1;
      if (!issue.trapped && inst.writes_reg()) release_reg[inst.rd] = issue.retired;
      if (!issue.trapped && inst.writes_pred()) release_pred[inst.rd[1:0]] = issue.retired;
      warp.issues[seqs[i]] = issue;
    end

    // Latest issue: the minimum latency before the retire, and three cycles before the next issue
    later_hi = -1;
    for (int i = seqs.size() - 1; i >= 0; i--) begin
      ksc_issue_t issue = warp.issues[seqs[i]];
      ksc_inst    inst = new(code.get(issue.pc));
      longint hi = issue.retired - (issue.trapped ? min_trap_latency : min_latency[issue.lane]);
      longint typical;
      if (!issue.trapped && issue.lane inside {RetireInt, RetireFma} && inst.reads() != 0)
        hi -= read_delay;
      typical = hi;
      if (later_hi >= 0 && hi > later_hi - 3 * (seqs[i+1] - seqs[i])) hi = later_hi - 3 * (seqs[i+1] - seqs[i]);
      issue.hi = hi;
      later_hi = hi;

      // Estimate the memory latency from the memory model's shortest answer
      if (issue.lane == RetireMem && !issue.trapped) typical -= memory.latency_min;
      issue.estimate = typical < issue.lo ? issue.lo : typical > hi ? hi : typical;
      if (issue.lo > issue.hi)
        fail($sformatf("launch %0d seq %0d (pc %08h, lane %0d, retired %0d): earliest issue %0d after latest %0d",
                       id, issue.seq, issue.pc, issue.lane, issue.retired, issue.lo, issue.hi));
      warp.issues[seqs[i]] = issue;
      epoch.flat[warp.part].push_back(issue);
    end
  endfunction

  // Replay the configuration writes to find what each window latched
  function void window_config(ksc_trace_epoch epoch);
    int    budget[NumParts];
    word_t ctrl[NumParts];
    int    next = 0;
    for (int p = 0; p < NumParts; p++) begin
      budget[p] = 256;
      ctrl[p] = '0;
      epoch.cfg[p].delete();
    end
    for (int k = 0; k < epoch.windows; k++) begin
      ksc_window_cfg_t cfg[NumParts];
      longint sample = epoch.origin + longint'(WindowCycles) * (k - 1) + 1021;
      for (int p = 0; p < NumParts; p++) cfg[p].unsure = 0;

      // A write up to three cycles from the sample may or may not be latched
      if (k > 0) begin
        while (next < epoch.accesses.size() && epoch.accesses[next].at <= sample + 2) begin
          ksc_apb_access_t a = epoch.accesses[next];
          next++;
          if (!a.write || a.error || a.addr < PartBase || a.addr >= PartBase + NumParts * PartStride)
            continue;
          begin
            int         p = (a.addr - PartBase) / PartStride;
            bit [11:0]  offset = (a.addr - PartBase) % PartStride;
            word_t      value = offset == PartCtrl ? ctrl[p] : word_t'(budget[p]);
            if (offset != PartCtrl && offset != PartBudget) continue;
            for (int b = 0; b < 4; b++) if (a.strb[b]) value[8*b +: 8] = a.data[8*b +: 8];
            if (a.at > sample - 4) cfg[p].unsure = 1;
            if (offset == PartCtrl) ctrl[p] = value;
            else budget[p] = value[10:0];
          end
        end
      end
      for (int p = 0; p < NumParts; p++) begin
        cfg[p].budget = k == 0 ? 256 : budget[p];
        cfg[p].slack = k == 0 ? 0 : ctrl[p][4];
        epoch.cfg[p].push_back(cfg[p]);
        if (cfg[p].unsure) unsure_windows++;
      end
    end
  endfunction

  function void count_windows(ksc_trace_epoch epoch);
    ksc_window_count_t zero = '{default: 0};
    for (int p = 0; p < NumParts; p++) begin
      epoch.counts[p].delete();
      epoch.wide[p].delete();
      for (int k = 0; k < epoch.windows; k++) begin
        epoch.counts[p].push_back(zero);
        epoch.single[p].push_back(0);
        epoch.single_plain[p].push_back(0);
        epoch.paired[p].push_back(0);
        epoch.paired_plain[p].push_back(0);
      end
      for (int i = 0; i < epoch.flat[p].size(); i++) begin
        ksc_issue_t issue = epoch.flat[p][i];
        int first = window_of(epoch, issue.lo < epoch.origin ? epoch.origin : issue.lo);
        int final_window = window_of(epoch, issue.hi < epoch.origin ? epoch.origin : issue.hi);
        int guess = window_of(epoch, issue.estimate < epoch.origin ? epoch.origin : issue.estimate);
        if (final_window < epoch.windows) begin
          if (first == final_window) begin
            epoch.single[p][first]++;
            if (!issue.reclaimed) epoch.single_plain[p][first]++;
          end else if (final_window == first + 1) begin
            epoch.paired[p][first]++;
            if (!issue.reclaimed) epoch.paired_plain[p][first]++;
          end else begin
            ksc_issue_t span = issue;
            span.lo = first;
            span.hi = final_window;
            epoch.wide[p].push_back(span);
          end
        end
        for (int k = first; k <= final_window && k < epoch.windows; k++) begin
          epoch.counts[p][k].possible++;
          if (issue.reclaimed) epoch.counts[p][k].reclaimed_possible++;
          if (first == final_window) begin
            epoch.counts[p][k].certain++;
            if (issue.reclaimed) epoch.counts[p][k].reclaimed_certain++;
          end
        end
        if (guess < epoch.windows) begin
          epoch.counts[p][guess].estimate++;
          if (issue.reclaimed) epoch.counts[p][guess].reclaimed_estimate++;
        end
      end
    end
  endfunction

  // Count issues whose whole range lies in windows first to last
  function int issues_within(ksc_trace_epoch epoch, int part, int first, int last, bit plain_only);
    int count = 0;
    for (int k = first; k <= last; k++) begin
      count += plain_only ? epoch.single_plain[part][k] : epoch.single[part][k];
      if (k < last) count += plain_only ? epoch.paired_plain[part][k] : epoch.paired[part][k];
    end
    for (int i = 0; i < epoch.wide[part].size(); i++)
      if (epoch.wide[part][i].lo >= first && epoch.wide[part][i].hi <= last &&
          !(plain_only && epoch.wide[part][i].reclaimed))
        count++;
    return count;
  endfunction

  function void check_budgets(ksc_trace_epoch epoch, int index);
    for (int k = 0; k < epoch.windows; k++) begin
      int certain_sum = 0;
      for (int p = 0; p < NumParts; p++) certain_sum += epoch.counts[p][k].certain;
      checks++;
      if (certain_sum > WindowSlots)
        fail($sformatf("epoch %0d window %0d: %0d issues certain in %0d slots", index, k,
                       certain_sum, WindowSlots));
      for (int p = 0; p < NumParts; p++) begin
        ksc_window_count_t c = epoch.counts[p][k];
        ksc_window_cfg_t   cfg = epoch.cfg[p][k];
        int plain_certain = c.certain - c.reclaimed_certain;
        int plain_possible = c.possible - c.reclaimed_certain;
        int unused = WindowSlots;
        if (cfg.unsure) continue;
        checks += 3;

        // Stay within the budget, apart from reclaimed issues
        if (plain_certain > cfg.budget)
          fail($sformatf("epoch %0d window %0d: partition %0d made %0d issues without reclaim, budget %0d",
                         index, k, p, plain_certain, cfg.budget));
        if (!cfg.slack && c.certain > cfg.budget)
          fail($sformatf("epoch %0d window %0d: partition %0d made %0d issues with slack reclaim off, budget %0d",
                         index, k, p, c.certain, cfg.budget));

        // Reclaim only once the budget is spent
        if (c.reclaimed_certain > 0 && plain_possible < cfg.budget)
          fail($sformatf("epoch %0d window %0d: partition %0d reclaimed %0d slots after at most %0d of its %0d",
                         index, k, p, c.reclaimed_certain, plain_possible, cfg.budget));

        // Take no more above the budget than the others left unused
        for (int q = 0; q < NumParts; q++) unused -= q == p ? cfg.budget : epoch.counts[q][k].certain;
        if (c.certain - cfg.budget > unused)
          fail($sformatf("epoch %0d window %0d: partition %0d issued %0d above its budget, others left %0d",
                         index, k, p, c.certain - cfg.budget, unused));
      end
    end

    // Check runs of up to 16 windows and each whole run, where only the outer edges are uncertain
    for (int p = 0; p < NumParts; p++) begin
      int first = 0;
      while (first < epoch.windows) begin
        int last = first;
        int budget_sum;
        if (epoch.cfg[p][first].unsure) begin
          first++;
          continue;
        end
        while (last + 1 < epoch.windows && !epoch.cfg[p][last + 1].unsure &&
               epoch.cfg[p][last + 1].slack == epoch.cfg[p][first].slack)
          last++;
        for (int a = first; a <= last; a++)
          for (int b = a + 1; b <= last; b = b < a + LongestSpan || b == last ? b + 1 : last) begin
            int plain = issues_within(epoch, p, a, b, 1);
            int total = issues_within(epoch, p, a, b, 0);
            budget_sum = 0;
            for (int k = a; k <= b; k++) budget_sum += epoch.cfg[p][k].budget;
            checks++;
            if (plain > budget_sum || (!epoch.cfg[p][first].slack && total > budget_sum))
              fail($sformatf("epoch %0d windows %0d to %0d: partition %0d made %0d issues (%0d without reclaim), budgets %0d",
                             index, a, b, p, total, plain, budget_sum));
          end
        first = last + 1;
      end
    end

    // A reclaimed issue needs slack reclaim in every window it can belong to
    for (int p = 0; p < NumParts; p++)
      for (int i = 0; i < epoch.flat[p].size(); i++) begin
        ksc_issue_t issue = epoch.flat[p][i];
        bit allowed = 0;
        bit known = 1;
        if (!issue.reclaimed) continue;
        for (int k = window_of(epoch, issue.lo); k <= window_of(epoch, issue.hi); k++) begin
          if (k < 0 || k >= epoch.windows || epoch.cfg[p][k].unsure) known = 0;
          else if (epoch.cfg[p][k].slack) allowed = 1;
        end
        checks++;
        if (known && !allowed)
          fail($sformatf("epoch %0d: partition %0d seq %0d pc %08h retired reclaimed with slack reclaim off",
                         index, p, issue.seq, issue.pc));
      end
  endfunction

  // Compare every ISSUED and RECLAIMED read with the own count of the window it reports
  function void check_registers(ksc_trace_epoch epoch, int index);
    foreach (epoch.accesses[i]) begin
      ksc_apb_access_t a = epoch.accesses[i];
      int p;
      bit [11:0] offset;
      int window;
      int position;
      bit matched = 0;
      string seen = "";
      if (a.write || a.error || a.addr < PartBase || a.addr >= PartBase + NumParts * PartStride)
        continue;
      p = (a.addr - PartBase) / PartStride;
      offset = (a.addr - PartBase) % PartStride;
      if (offset != PartIssued && offset != PartReclaimed) continue;
      window = window_of(epoch, a.at) - 1;
      position = position_of(epoch, a.at);
      if (window < 0 || window >= epoch.windows) continue;

      // Near position 0 the register may still show the window before
      for (int w = window; w >= window - 1 && w >= 0; w--) begin
        ksc_window_count_t c = epoch.counts[p][w];
        int lo = offset == PartIssued ? c.certain : c.reclaimed_certain;
        int hi = offset == PartIssued ? c.possible : c.reclaimed_possible;
        seen = {seen, $sformatf(" window %0d [%0d, %0d]", w, lo, hi)};
        if (a.data[10:0] >= lo && a.data[10:0] <= hi) matched = 1;
        if (position > 2 && position < 1022) break;
      end
      register_checks++;
      if (position > 2 && position < 1022) begin
        register_reports++;
        if (a.data[10:0] == (offset == PartIssued ? epoch.counts[p][window].estimate :
                                                   epoch.counts[p][window].reclaimed_estimate))
          register_estimates++;
      end
      if (!matched)
        fail($sformatf("epoch %0d: %s of partition %0d read %0d at position %0d, own count%s", index,
                       offset == PartIssued ? "ISSUED" : "RECLAIMED", p, a.data[10:0], position, seen));
    end
  endfunction

  // Bound, count and check every epoch once the trace is complete
  function void evaluate();
    if (evaluated) return;
    evaluated = 1;
    foreach (epochs[e]) begin
      ksc_trace_epoch epoch = epochs[e];
      longint last = epoch.last >= 0 ? epoch.last : edge_count;
      epoch.windows = last < epoch.origin ? 0 : int'((last - epoch.origin + 1) / WindowCycles);
      foreach (epoch.warps[id]) bound_warp(epoch, epoch.warps[id], id);
      window_config(epoch);
      count_windows(epoch);
      check_budgets(epoch, e);
      check_registers(epoch, e);
    end
    report();
  endfunction

  function ksc_window_count_t count(int part, int window);
    ksc_window_count_t zero = '{default: 0};
    if (now == null || window < 0 || window >= now.windows) return zero;
    return now.counts[part][window];
  endfunction

  function void report();
    foreach (epochs[e]) begin
      ksc_trace_epoch epoch = epochs[e];
      for (int p = 0; p < NumParts; p++) begin
        int issues = 0;
        int spread = 0;
        int widest = 0;
        for (int k = 0; k < epoch.counts[p].size(); k++) begin
          issues += epoch.counts[p][k].estimate;
          spread += epoch.counts[p][k].possible - epoch.counts[p][k].certain;
          if (epoch.counts[p][k].possible - epoch.counts[p][k].certain > widest)
            widest = epoch.counts[p][k].possible - epoch.counts[p][k].certain;
        end
        if (issues > 0)
          $display("[window] epoch %0d partition %0d: %0d issues in %0d windows, up to %0d per window not certain",
                   e, p, issues, epoch.windows, widest);
      end
    end
    $display("[window] %0d window checks, %0d register reads compared, %0d windows with an unsure configuration, %0d errors",
             checks, register_checks, unsure_windows, errors);
    if (register_reports > 0)
      $display("[window] the estimate equals ISSUED or RECLAIMED in %0d of %0d reads", register_estimates,
               register_reports);
  endfunction

  // Print one partition's counts, for the tests that measure it
  function void show(int part, int first, int last);
    for (int k = first; k <= last && k < now.windows; k++) begin
      ksc_window_count_t c = count(part, k);
      $display("[window] partition %0d window %0d: estimate %0d, certain %0d, possible %0d, reclaimed %0d [%0d, %0d], budget %0d slack %0d",
               part, k, c.estimate, c.certain, c.possible, c.reclaimed_estimate, c.reclaimed_certain,
               c.reclaimed_possible, now.cfg[part][k].budget, now.cfg[part][k].slack);
    end
  endfunction

  // Judge an isolation figure on the own count of the measured windows
  function bit isolation_figure(int part, int solo[$], int busy[$], string variant, ksc_scoreboard sb,
                                bit enforce, int target = 250, real solo_share = 0.98);
    int   worst = 1 << 30;
    int   worst_certain = 1 << 30;
    int   worst_possible = 1 << 30;
    real  solo_mean = 0;
    real  solo_high = 0;
    real  ratio;
    bit   met;
    foreach (solo[i]) begin
      solo_mean += count(part, solo[i]).estimate;
      solo_high += count(part, solo[i]).possible;
    end
    if (solo.size() > 0) begin
      solo_mean /= solo.size();
      solo_high /= solo.size();
    end
    show(part, solo.size() > 0 ? solo[0] : busy[0], busy.size() > 0 ? busy[$] : solo[$]);
    foreach (busy[i]) begin
      ksc_window_count_t c = count(part, busy[i]);
      if (c.estimate < worst) worst = c.estimate;
      if (c.certain < worst_certain) worst_certain = c.certain;
      if (c.possible < worst_possible) worst_possible = c.possible;
    end
    if (busy.size() == 0 || busy[$] >= now.windows) worst = 0;
    ratio = solo_mean > 0 ? worst / solo_mean : 0.0;
    met = worst >= target && (solo.size() == 0 || ratio >= solo_share);
    if (solo.size() > 0)
      $display("ISOLATION min_window=%0d solo=%0d ratio=%0.3f result=%s variant=%s certain_min=%0d solo_possible=%0.1f",
               worst, $rtoi(solo_mean + 0.5), ratio, met ? "MET" : "MISSED", variant, worst_certain,
               solo_high);
    else
      $display("ISOLATION min_window=%0d result=%s variant=%s certain_min=%0d possible_min=%0d", worst,
               met ? "MET" : "MISSED", variant, worst_certain, worst_possible);
    if (enforce && !met)
      sb.fail($sformatf("isolation target missed: worst window %0d, solo %0.1f, ratio %0.3f", worst,
                        solo_mean, ratio));
    return met;
  endfunction
endclass
