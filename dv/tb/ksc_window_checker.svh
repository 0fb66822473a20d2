// Scheduler window checker

localparam int WindowCycles = 1024;
localparam int WindowSlots = 1024;
localparam bit [11:0] PartReclaimed = 12'h30;

// Configuration writes this close to a window boundary may be latched at it or at the next one
localparam int LatchBefore = 8;
localparam int LatchAfter = 2;

// ISSUED and RECLAIMED may still show the window before in the first cycles of a window
localparam int RegisterLag = 3;

// One retired instruction and the window that counted its issue
typedef struct {
  int     seq;
  int     lane;
  longint retired;
  bit     reclaimed;
  bit     trapped;
  word_t  pc;
  win_t   tag;
  int     window;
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
  int issued;
  int reclaimed;
} ksc_window_count_t;

// Configuration that the scheduler latched for one window, as a range where a write came close to
// the boundary
typedef struct {
  int budget_low;
  int budget_high;
  bit slack_any;
  bit slack_all;
} ksc_window_cfg_t;

class ksc_warp_trace;
  int         part;
  int         subcore;
  longint     launched;
  ksc_issue_t issues[int];
endclass

// Everything seen between two resets
class ksc_trace_epoch;
  longint            origin;
  longint            last = -1;
  ksc_warp_trace     warps[int];
  longint            launches[int];
  int                launch_part[int];
  bit                completed[int];
  ksc_apb_access_t   accesses[$];
  int                windows;
  ksc_window_count_t counts[TbSubCores][NumParts][$];
  ksc_window_cfg_t   cfg[NumParts][$];

  // First window per partition whose count a reset may have cut short, or -1
  int                lost[NumParts];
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

  int unsigned       errors;
  int unsigned       checks;
  int unsigned       register_checks;
  int unsigned       register_late;
  int unsigned       register_skips;
  int unsigned       unsure_windows;
  int unsigned       reset_skips;
  int unsigned       retires_placed;
  int                longest_lag;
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
      if (vif.launch_valid === 1'b1 && vif.launch_ready[vif.launch.part] === 1'b1) begin
        launch_seen[int'(vif.launch.launch_id)] = edge_count;
        now.launches[int'(vif.launch.launch_id)] = edge_count;
        now.launch_part[int'(vif.launch.launch_id)] = vif.launch.part;
      end
      if (vif.done_valid === 1'b1 && vif.done_ready === 1'b1) now.completed[int'(vif.done.launch_id)] = 1;
      for (int c = 0; c < TbSubCores; c++)
        for (int l = 0; l < NumRetire; l++)
          if (vif.retire[c][l].valid === 1'b1) record_retire(c, l, vif.retire[c][l]);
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

  // End the current count, as a reset would
  function void close();
    if (now != null && now.last < 0) now.last = edge_count;
  endfunction

  // Place a retire in the window of its issue, from its tag and the window of the retire
  function void record_retire(int subcore, int lane, retire_t r);
    ksc_warp_trace warp;
    ksc_issue_t    issue;
    int            id = int'(r.launch_id);
    int            retire_window = window_of(now, edge_count);
    if (!now.warps.exists(id)) begin
      warp = new();
      warp.part = r.part;
      warp.subcore = subcore;
      warp.launched = now.launches.exists(id) ? now.launches[id] : now.origin;
      now.warps[id] = warp;
    end
    warp = now.warps[id];
    if (warp.subcore != subcore)
      fail($sformatf("launch %0d seq %0d retires in sub-core %0d, its earlier retires in sub-core %0d", id, r.seq,
                     subcore, warp.subcore));
    issue.seq = r.seq;
    issue.lane = lane;
    issue.retired = edge_count;
    issue.reclaimed = r.reclaimed;
    issue.trapped = r.cause != TRAP_NONE;
    issue.pc = r.pc;
    issue.tag = r.win;
    issue.window = issue_window(r.win, retire_window);
    retires_placed++;
    if (retire_window - issue.window > longest_lag) longest_lag = retire_window - issue.window;
    if ($isunknown(r.win))
      fail($sformatf("launch %0d seq %0d retires in cycle %0d with an unknown window tag", id, r.seq,
                     edge_count));
    else if (retire_window - issue.window > MaxWindowLag)
      fail($sformatf("launch %0d seq %0d retires in window %0d with tag %0d, more than %0d windows after any issue it can stand for",
                     id, r.seq, retire_window, r.win, MaxWindowLag));
    else if (issue.window < 0)
      fail($sformatf("launch %0d seq %0d retires in window %0d with tag %0d, before the window counter started",
                     id, r.seq, retire_window, r.win));
    else if (issue.window < window_of(now, warp.launched))
      fail($sformatf("launch %0d seq %0d carries window %0d, before its launch in window %0d", id, r.seq,
                     issue.window, window_of(now, warp.launched)));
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

  function void grow(ksc_trace_epoch epoch, int windows);
    ksc_window_count_t zero = '{default: 0};
    for (int c = 0; c < TbSubCores; c++)
      for (int p = 0; p < NumParts; p++)
        while (epoch.counts[c][p].size() < windows) epoch.counts[c][p].push_back(zero);
  endfunction

  // Count every issue in its window, and check each warp's windows follow its issue order
  function void count_windows(ksc_trace_epoch epoch);
    int highest = epoch.windows;
    foreach (epoch.warps[id])
      foreach (epoch.warps[id].issues[seq])
        if (epoch.warps[id].issues[seq].window >= highest) highest = epoch.warps[id].issues[seq].window + 1;
    grow(epoch, highest);
    foreach (epoch.warps[id]) begin
      ksc_warp_trace warp = epoch.warps[id];
      ksc_issue_t    previous;
      bit            first = 1;
      foreach (warp.issues[seq]) begin
        ksc_issue_t issue = warp.issues[seq];
        if (issue.window < 0) continue;
        epoch.counts[warp.subcore][warp.part][issue.window].issued++;
        if (issue.reclaimed) epoch.counts[warp.subcore][warp.part][issue.window].reclaimed++;
        checks++;

        // Take no window before the one of an earlier issue, and no issue within budget after a
        // reclaimed one in the same window
        if (!first && issue.window < previous.window)
          fail($sformatf("launch %0d: seq %0d carries window %0d, after seq %0d in window %0d", id, seq,
                         issue.window, previous.seq, previous.window));
        if (!first && issue.window == previous.window && previous.reclaimed && !issue.reclaimed)
          fail($sformatf("launch %0d: seq %0d issued within budget in window %0d after reclaimed seq %0d",
                         id, seq, issue.window, previous.seq));
        previous = issue;
        first = 0;
      end
    end
  endfunction

  // Replay the configuration writes to find what each window latched
  function void window_config(ksc_trace_epoch epoch);
    int windows = epoch.counts[0][0].size();
    for (int p = 0; p < NumParts; p++) epoch.cfg[p].delete();
    for (int k = 0; k < windows; k++) begin
      longint boundary = epoch.origin + longint'(WindowCycles) * k;
      word_t  early[NumParts][2];
      word_t  late[NumParts][2];
      replay(epoch, boundary - LatchBefore, early);
      replay(epoch, boundary + LatchAfter, late);
      for (int p = 0; p < NumParts; p++) begin
        ksc_window_cfg_t cfg;
        int budget_early = k == 0 ? 256 : early[p][1][10:0];
        int budget_late = k == 0 ? 256 : late[p][1][10:0];
        bit slack_early = k == 0 ? 0 : early[p][0][4];
        bit slack_late = k == 0 ? 0 : late[p][0][4];
        cfg.budget_low = budget_early < budget_late ? budget_early : budget_late;
        cfg.budget_high = budget_early < budget_late ? budget_late : budget_early;
        cfg.slack_any = slack_early || slack_late;
        cfg.slack_all = slack_early && slack_late;
        if (cfg.budget_low != cfg.budget_high || cfg.slack_any != cfg.slack_all) unsure_windows++;
        epoch.cfg[p].push_back(cfg);
      end
    end
  endfunction

  // Give CTRL and BUDGET of each partition after every accepted write before a cycle
  function void replay(ksc_trace_epoch epoch, longint cutoff, output word_t value[NumParts][2]);
    for (int p = 0; p < NumParts; p++) begin
      value[p][0] = '0;
      value[p][1] = 256;
    end
    foreach (epoch.accesses[i]) begin
      ksc_apb_access_t a = epoch.accesses[i];
      int              p;
      int              which;
      bit [11:0]       offset;
      if (a.at >= cutoff) break;
      if (!a.write || a.error || a.addr < PartBase || a.addr >= PartBase + NumParts * PartStride)
        continue;
      p = (a.addr - PartBase) / PartStride;
      offset = (a.addr - PartBase) % PartStride;
      if (offset != PartCtrl && offset != PartBudget) continue;
      which = offset == PartCtrl ? 0 : 1;
      for (int b = 0; b < 4; b++) if (a.strb[b]) value[p][which][8*b +: 8] = a.data[8*b +: 8];
    end
  endfunction

  // Give per partition the first window whose count may miss an issue that a reset dropped. Such
  // an instruction never retires, and it issued no earlier than the last retire of its warp.
  function void lost_from(ksc_trace_epoch epoch);
    foreach (epoch.lost[p]) epoch.lost[p] = -1;
    if (epoch.last < 0) return;
    foreach (epoch.launches[id]) begin
      int part = epoch.launch_part[id];
      int from = window_of(epoch, epoch.launches[id]);
      if (epoch.completed.exists(id)) continue;
      if (epoch.warps.exists(id)) begin
        ksc_warp_trace warp = epoch.warps[id];
        foreach (warp.issues[seq]) if (warp.issues[seq].window > from) from = warp.issues[seq].window;
      end
      if (from < 0) from = 0;
      if (epoch.lost[part] < 0 || from < epoch.lost[part]) epoch.lost[part] = from;
    end
  endfunction

  function bit complete(ksc_trace_epoch epoch, int part, int window);
    return epoch.lost[part] < 0 || window < epoch.lost[part];
  endfunction

  // Check the budget and reclaim rules on the exact count of every window, in each sub-core on its own
  function void check_budgets(ksc_trace_epoch epoch, int index);
    for (int sc = 0; sc < TbSubCores; sc++)
      for (int k = 0; k < epoch.counts[sc][0].size(); k++) begin
        int sum = 0;
        for (int p = 0; p < NumParts; p++) sum += epoch.counts[sc][p][k].issued;
        checks++;
        if (sum > WindowSlots)
          fail($sformatf("epoch %0d sub-core %0d window %0d: %0d issues in %0d slots", index, sc, k, sum,
                         WindowSlots));
        for (int p = 0; p < NumParts; p++) begin
          ksc_window_count_t c = epoch.counts[sc][p][k];
          ksc_window_cfg_t   cfg = epoch.cfg[p][k];
          int plain = c.issued - c.reclaimed;
          checks += 3;

          // Stay within the budget, apart from reclaimed issues
          if (plain > cfg.budget_high)
            fail($sformatf("epoch %0d sub-core %0d window %0d: partition %0d made %0d issues within budget, budget %0d",
                           index, sc, k, p, plain, cfg.budget_high));
          if (c.reclaimed > 0 && !cfg.slack_any)
            fail($sformatf("epoch %0d sub-core %0d window %0d: partition %0d made %0d reclaimed issues with slack reclaim off",
                           index, sc, k, p, c.reclaimed));

          // Reclaim only once the budget is spent, where a reset dropped no issue of the window
          if (c.reclaimed > 0 && plain < cfg.budget_low) begin
            if (complete(epoch, p, k))
              fail($sformatf("epoch %0d sub-core %0d window %0d: partition %0d reclaimed %0d slots after %0d of its %0d",
                             index, sc, k, p, c.reclaimed, plain, cfg.budget_low));
            else reset_skips++;
          end
        end
      end
  endfunction

  // Compare every ISSUED and RECLAIMED read with the own count of the window it reports
  function void check_registers(ksc_trace_epoch epoch, int index);
    foreach (epoch.accesses[i]) begin
      ksc_apb_access_t a = epoch.accesses[i];
      int        p;
      bit [11:0] offset;
      int        window;
      int        position;
      int        want[2];
      if (a.write || a.error || a.addr < PartBase || a.addr >= PartBase + NumParts * PartStride)
        continue;
      p = (a.addr - PartBase) / PartStride;
      offset = (a.addr - PartBase) % PartStride;
      if (offset != PartIssued && offset != PartReclaimed) continue;
      window = window_of(epoch, a.at) - 1;
      position = position_of(epoch, a.at);
      if (position < 0) continue;
      if (!complete(epoch, p, window)) begin
        register_skips++;
        continue;
      end

      // Take the reported window, or the one before it in the first cycles of a window, in the field
      // of each sub-core. A field of a sub-core that the core does not have must read 0.
      for (int sc = 0; sc < MaxSubCores; sc++) begin
        bit [10:0] field = a.data[16 * sc +: 11];
        for (int lag = 0; lag < 2; lag++) begin
          ksc_window_count_t c = '{default: 0};
          if (sc < TbSubCores && window - lag >= 0) c = epoch.counts[sc][p][window - lag];
          want[lag] = offset == PartIssued ? c.issued : c.reclaimed;
        end
        register_checks++;
        if (field == want[0]) continue;
        if (position < RegisterLag && field == want[1]) begin
          register_late++;
          continue;
        end
        fail($sformatf("epoch %0d: %s of partition %0d sub-core %0d read %0d at position %0d of window %0d, own count %0d (window before %0d)",
                       index, offset == PartIssued ? "ISSUED" : "RECLAIMED", p, sc, field, position,
                       window + 1, want[0], want[1]));
      end
    end
  endfunction

  // Count and check every epoch once the trace is complete
  function void evaluate();
    if (evaluated) return;
    evaluated = 1;
    foreach (epochs[e]) begin
      ksc_trace_epoch epoch = epochs[e];
      longint last = epoch.last >= 0 ? epoch.last : edge_count;
      epoch.windows = last < epoch.origin ? 0 : int'((last - epoch.origin + 1) / WindowCycles);
      count_windows(epoch);
      window_config(epoch);
      lost_from(epoch);
      check_budgets(epoch, e);
      check_registers(epoch, e);
    end
    report();
  endfunction

  function ksc_window_count_t count(int part, int window, int subcore = 0);
    ksc_window_count_t zero = '{default: 0};
    if (now == null || window < 0 || subcore >= TbSubCores || window >= now.counts[subcore][part].size())
      return zero;
    return now.counts[subcore][part][window];
  endfunction

  // Give a partition's issues of one window in every sub-core together
  function ksc_window_count_t count_sum(int part, int window);
    ksc_window_count_t sum = '{default: 0};
    for (int sc = 0; sc < TbSubCores; sc++) begin
      ksc_window_count_t c = count(part, window, sc);
      sum.issued += c.issued;
      sum.reclaimed += c.reclaimed;
    end
    return sum;
  endfunction

  function void report();
    foreach (epochs[e]) begin
      ksc_trace_epoch epoch = epochs[e];
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int p = 0; p < NumParts; p++) begin
          int issues = 0;
          int taken = 0;
          for (int k = 0; k < epoch.counts[sc][p].size(); k++) begin
            issues += epoch.counts[sc][p][k].issued;
            taken += epoch.counts[sc][p][k].reclaimed;
          end
          if (issues > 0)
            $display("[window] epoch %0d sub-core %0d partition %0d: %0d issues (%0d reclaimed) in %0d complete windows%s",
                     e, sc, p, issues, taken, epoch.windows,
                     epoch.lost[p] >= 0 ? $sformatf(", a reset may have dropped issues from window %0d", epoch.lost[p]) : "");
        end
    end
    $display("[window] %0d retires placed by their window tag, longest lag %0d windows; %0d window checks, %0d register reads equal to the own count (%0d of them still showing the window before), %0d reads left out after a reset, %0d windows with a configuration write at the boundary, %0d reclaim checks left out before a reset, %0d errors",
             retires_placed, longest_lag, checks, register_checks, register_late, register_skips,
             unsure_windows, reset_skips, errors);
  endfunction

  // Print one partition's counts, for the tests that measure it
  function void show(int part, int first, int last, int subcore = 0);
    for (int k = first; k <= last && k < now.counts[subcore][part].size(); k++) begin
      ksc_window_count_t c = count(part, k, subcore);
      ksc_window_cfg_t   cfg = now.cfg[part][k];
      $display("[window] sub-core %0d partition %0d window %0d: %0d issues, %0d reclaimed, budget %0d, slack reclaim %0d",
               subcore, part, k, c.issued, c.reclaimed, cfg.budget_high, cfg.slack_any);
    end
  endfunction

  // Judge an isolation figure on the own count of the measured windows
  function bit isolation_figure(int part, int solo[$], int busy[$], string variant, ksc_scoreboard sb,
                                bit enforce, int target = 250, real solo_share = 0.98, int subcore = 0);
    int  worst = 1 << 30;
    real solo_mean = 0;
    real ratio;
    bit  met;
    foreach (solo[i]) solo_mean += count(part, solo[i], subcore).issued;
    if (solo.size() > 0) solo_mean /= solo.size();
    show(part, solo.size() > 0 ? solo[0] : busy[0], busy.size() > 0 ? busy[$] : solo[$], subcore);
    foreach (busy[i])
      if (count(part, busy[i], subcore).issued < worst) worst = count(part, busy[i], subcore).issued;
    if (busy.size() == 0 || busy[$] >= now.windows) worst = 0;
    ratio = solo_mean > 0 ? worst / solo_mean : 0.0;
    met = worst >= target && (solo.size() == 0 || ratio >= solo_share);
    if (solo.size() > 0)
      $display("ISOLATION min_window=%0d solo=%0.1f ratio=%0.3f result=%s variant=%s subcore=%0d", worst,
               solo_mean, ratio, met ? "MET" : "MISSED", variant, subcore);
    else
      $display("ISOLATION min_window=%0d result=%s variant=%s subcore=%0d", worst, met ? "MET" : "MISSED",
               variant, subcore);
    if (enforce && !met)
      sb.fail($sformatf("isolation target missed in sub-core %0d: worst window %0d, solo %0.1f, ratio %0.3f",
                        subcore, worst, solo_mean, ratio));
    return met;
  endfunction
endclass
