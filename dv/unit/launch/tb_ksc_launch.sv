// Launch distributor and completion merge testbench

module tb_ksc_launch;

  import ksc_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam int unsigned SubCores = 2;
  localparam int unsigned NumInputs = SubCores + 1;
  localparam int unsigned MaxLaunches = 1 << LaunchIdW;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned SubQueueDepth = 2;
  localparam int unsigned WatchdogCycles = 200000;

  // Where a launch of the distributor's queue stands
  typedef enum int {
    HeadFresh,
    HeadPlaced,
    HeadRecord
  } head_phase_e;

  typedef struct {
    int           lid;
    head_phase_e  phase;
    int           target;
    bit           counted;
    done_status_e status;
  } entry_t;

  typedef struct {
    bit valid;
    int subcore;
    int remaining;
    int size;
  } cta_t;

  // What happened to each launch
  typedef struct {
    launch_t      launch;
    bit           taken;
    bit           handed;
    int           subcore;
    bit           dist_done;
    done_status_e dist_status;
    int           completions;
    int           group;
    int           handed_cycle;
    int           done_cycle;
  } launch_rec_t;

  // Warp running in a sub-core model
  typedef struct {
    int lid;
    int part;
    int due;
  } warp_t;

  logic clk;
  logic rst_n;

  // Design ports
  logic launch_valid;
  launch_t launch;
  logic [NumParts-1:0] launch_ready;
  part_cfg_t [NumParts-1:0] part_cfg;
  core_cfg_t [SubCores-1:0] core_cfg;
  logic [SubCores-1:0] rf_init_done;
  logic [SubCores-1:0][NumParts-1:0] region_zeroed;
  logic [SubCores-1:0][NumParts-1:0] sc_resident;
  logic [SubCores-1:0][NumParts-1:0][SlotCountW-1:0] free_slots;
  logic [SubCores-1:0] sc_launch_valid;
  launch_t [SubCores-1:0] sc_launch;
  logic [SubCores-1:0][NumParts-1:0] sc_launch_ready;
  logic dist_done_valid;
  done_t dist_done;
  logic dist_done_ready;
  logic [NumParts-1:0] dist_resident;
  logic [SubCores-1:0] sc_done_valid;
  done_t [SubCores-1:0] sc_done;
  logic [SubCores-1:0] sc_done_ready;
  logic done_valid;
  done_t done;
  logic done_ready;

  ksc_launch_dist dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .launch_valid_i   (launch_valid),
      .launch_i         (launch),
      .launch_ready_o   (launch_ready),
      .part_cfg_i       (part_cfg),
      .core_cfg_i       (core_cfg),
      .rf_init_done_i   (rf_init_done),
      .region_zeroed_i  (region_zeroed),
      .sc_resident_i    (sc_resident),
      .free_slots_i     (free_slots),
      .sc_launch_valid_o(sc_launch_valid),
      .sc_launch_o      (sc_launch),
      .sc_launch_ready_i(sc_launch_ready),
      .dist_done_valid_o(dist_done_valid),
      .dist_done_o      (dist_done),
      .dist_done_ready_i(dist_done_ready),
      .part_resident_o  (dist_resident)
  );

  ksc_done_merge merge (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sc_done_valid_i  (sc_done_valid),
      .sc_done_i        (sc_done),
      .sc_done_ready_o  (sc_done_ready),
      .dist_done_valid_i(dist_done_valid),
      .dist_done_i      (dist_done),
      .dist_done_ready_o(dist_done_ready),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .done_ready_i     (done_ready)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  int cycle = 0;
  int errors = 0;
  int checks = 0;

  // Launch records and the launch source
  launch_rec_t recs[int];
  int next_lid = 1;
  int src_queue[$];
  bit src_valid = 1'b0;
  int src_lid;
  int src_withdraw_pct = 0;

  // Environment knobs
  int done_ready_pct = 100;
  int sc_ready_pct[SubCores][NumParts];
  int start_pct = 50;
  int run_min = 1;
  int run_max = 30;
  bit free_random = 1'b0;
  bit state_random = 1'b0;
  int init_at[SubCores];

  // Slot model: free slots counted from the sub-core models, slots limit the warps started, and a
  // warp finishes only once every warp of its CTA has started in the same sub-core (a barrier)
  bit slot_model = 1'b0;
  int cta_group = 0;
  int free_next[SubCores][NumParts];
  int started[int];

  // Partition state as the safety manager would keep it
  part_state_e state[NumParts];
  int halted_wait[NumParts];
  int zero_wait[SubCores][NumParts];
  bit zeroed[SubCores][NumParts];
  part_t owner[SubCores][NumSlots];

  // Sub-core models: launch queues, running warps and completions
  int sub_queue[SubCores][NumParts][$];
  warp_t running[SubCores][$];
  done_t sub_done[SubCores][$];
  bit sub_ready_q[SubCores][NumParts];

  // Reference model of the distributor
  entry_t model_queue[NumParts][$];
  cta_t model_cta[NumParts][NumCtas];
  int model_to_come[NumParts][SubCores];
  int model_gone[NumParts];
  int owned_seen[SubCores][NumParts];
  bit ready_expect[NumParts];
  bit ready_armed = 1'b0;
  int wait_cycles_of[NumParts];

  // Port history for the stability checks
  bit dist_done_held = 1'b0;
  done_t dist_done_last;
  bit done_held = 1'b0;
  done_t done_last;
  int merge_wait[NumInputs];

  // Merge grant as the rule moves it, unknown until a ready shows it
  int merge_grant = -1;
  string merge_rule = "";
  bit merge_waiting = 1'b0;
  int merge_last_taken = -1;
  int merge_holds = 0;
  int merge_passes = 0;
  int merge_idle_moves = 0;
  int merge_streams = 0;

  // Counts for the report
  int handoffs[SubCores];
  int dist_rejected = 0;
  int dist_killed = 0;
  int merged = 0;
  int placed_new = 0;
  int placed_follow = 0;
  int drain_rejected = 0;
  int drain_first_rejected = 0;
  int room_waits = 0;
  int stuck_kills = 0;
  int fresh_cycles[NumParts];
  int late_handoffs = 0;
  bit was_live[NumParts];

  task automatic check(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("[%0d] %s: got %0d, expected %0d", cycle, what, got, want);
    end
  endtask

  task automatic expect_true(string what, bit cond);
    checks++;
    if (!cond) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endtask

  function automatic bit is_live(int p);
    return (state[p] == PART_RUNNING) || (state[p] == PART_DRAINING);
  endfunction

  function automatic int owned_count(int s, int p);
    int n;
    n = 0;
    for (int i = 0; i < NumSlots; i++) begin
      if (int'(core_cfg[s].slot_owner[i]) == p) n++;
    end
    return n;
  endfunction

  // Create a launch and put it at the source
  function automatic int add_launch(int part, int cta, int cta_warps);
    int lid;
    launch_rec_t rec;
    lid = next_lid++;
    rec = '{dist_status: DONE_OK, default: 0};
    rec.launch.part = part_t'(part);
    rec.launch.launch_id = LaunchIdW'(lid);
    rec.launch.pc = $urandom();
    rec.launch.mask = $urandom();
    rec.launch.reg_count = RegCountW'($urandom_range(64));
    rec.launch.cta = CtaW'(cta);
    rec.launch.cta_warps = CtaWarpsW'(cta_warps);
    rec.launch.arg = $urandom();
    rec.subcore = -1;
    rec.group = cta_group;
    recs[lid] = rec;
    src_queue.push_back(lid);
    return lid;
  endfunction

  // Put every warp of a new CTA at the source, one after another
  function automatic int add_cta(int part, int cta, int cta_warps);
    int first;
    cta_group++;
    first = add_launch(part, cta, cta_warps);
    for (int i = 1; i < cta_warps; i++) begin
      void'(add_launch(part, cta, cta_warps));
    end
    return first;
  endfunction

  // Sub-core model: slots of a partition holding a warp or a completion
  function automatic int sub_occupied(int s, int p);
    int n;
    n = 0;
    for (int i = 0; i < running[s].size(); i++) begin
      if (running[s][i].part == p) n++;
    end
    for (int i = 0; i < sub_done[s].size(); i++) begin
      if (int'(sub_done[s][i].part) == p) n++;
    end
    return n;
  endfunction

  function automatic int group_key(int s, int group);
    return group * SubCores + s;
  endfunction

  // Sub-core model: holds anything of a partition
  function automatic bit sub_held(int s, int p);
    if (sub_queue[s][p].size() != 0) return 1'b1;
    for (int i = 0; i < running[s].size(); i++) begin
      if (running[s][i].part == p) return 1'b1;
    end
    for (int i = 0; i < sub_done[s].size(); i++) begin
      if (int'(sub_done[s][i].part) == p) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Completion record made by a sub-core model; subcore and slot carry noise the merge must replace
  task automatic sub_complete(int s, int lid, done_status_e status);
    done_t record;
    record.launch_id = LaunchIdW'(lid);
    record.part = recs[lid].launch.part;
    record.subcore = subcore_t'($urandom_range(1));
    record.slot = slot_t'($urandom_range(NumSlots - 1));
    record.status = status;
    record.cause = (status == DONE_TRAP) ? TRAP_ILLEGAL : TRAP_NONE;
    record.pc = (status == DONE_TRAP) ? recs[lid].launch.pc : '0;
    sub_done[s].push_back(record);
  endtask

  // Drive the inputs of one cycle
  task automatic drive();
    for (int s = 0; s < SubCores; s++) begin
      rf_init_done[s] = (cycle >= init_at[s]);
      for (int i = 0; i < NumSlots; i++) begin
        core_cfg[s].slot_owner[i] = owner[s][i];
      end
      for (int p = 0; p < NumParts; p++) begin
        region_zeroed[s][p] = zeroed[s][p];
        sc_launch_ready[s][p] = sub_ready_q[s][p];
        sc_resident[s][p] = sub_held(s, p) || sub_ready_q[s][p];
        if (slot_model) begin
          free_slots[s][p] = SlotCountW'(free_next[s][p]);
        end else if (free_random && ($urandom_range(99) < 20)) begin
          free_slots[s][p] = SlotCountW'($urandom_range(owned_count(s, p)));
        end
      end
      sc_done_valid[s] = (sub_done[s].size() != 0);
      sc_done[s] = (sub_done[s].size() != 0) ? sub_done[s][0] : done_t'('0);
    end
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p].state = state[p];
    end

    // Launch source, which may withdraw a launch whose ready bit is low
    if (src_valid && !launch_ready[recs[src_lid].launch.part] && ($urandom_range(
            99
        ) < src_withdraw_pct)) begin
      src_queue.push_back(src_lid);
      src_valid = 1'b0;
    end
    if (!src_valid && src_queue.size() != 0) begin
      src_lid   = src_queue.pop_front();
      src_valid = 1'b1;
    end
    launch_valid = src_valid;
    launch = src_valid ? recs[src_lid].launch : launch_t'($urandom());
    done_ready = ($urandom_range(99) < done_ready_pct);
  endtask

  // Placement of a fresh head by the rule of the specification
  task automatic place_head(int p);
    launch_t l;
    entry_t e;
    bit can[SubCores];
    bit fits[SubCores];
    int room[SubCores];
    e = model_queue[p][0];
    l = recs[e.lid].launch;
    if (!is_live(p)) begin
      e.phase  = HeadRecord;
      e.status = DONE_KILLED;
    end else if (model_cta[p][l.cta].valid) begin
      e.phase   = HeadPlaced;
      e.target  = model_cta[p][l.cta].subcore;
      e.counted = 1'b1;
      placed_follow++;
    end else if (state[p] == PART_DRAINING) begin
      e.phase  = HeadRecord;
      e.status = DONE_REJECTED;
      drain_first_rejected++;
    end else begin
      for (int s = 0; s < SubCores; s++) begin
        can[s]  = owned_seen[s][p] >= int'(l.cta_warps);
        room[s] = int'(free_slots[s][p]) - model_to_come[p][s];
        fits[s] = can[s] && (room[s] >= int'(l.cta_warps));
      end
      if (!can[0] && !can[1]) begin
        e.phase  = HeadRecord;
        e.status = DONE_REJECTED;
      end else if (!fits[0] && !fits[1]) begin
        room_waits++;
      end else begin
        e.phase   = HeadPlaced;
        e.target  = (fits[1] && (!fits[0] || room[1] > room[0])) ? 1 : 0;
        e.counted = (l.cta_warps != 0);
        placed_new++;
        if (e.counted) begin
          model_cta[p][l.cta] = '{
              valid: 1'b1,
              subcore: e.target,
              remaining: int'(l.cta_warps),
              size: int'(l.cta_warps)
          };
          model_to_come[p][e.target] += int'(l.cta_warps);
        end
      end
    end
    model_queue[p][0] = e;
  endtask

  // A placed warp leaves the distributor
  task automatic leave_head(int p);
    entry_t e;
    int c;
    e = model_queue[p][0];
    c = int'(recs[e.lid].launch.cta);
    if (e.counted) begin
      expect_true($sformatf("warp of part %0d cta %0d leaves an open CTA", p, c),
                  model_cta[p][c].valid && model_cta[p][c].subcore == e.target);
      model_cta[p][c].remaining--;
      if (model_cta[p][c].remaining == 0) model_cta[p][c].valid = 1'b0;
      model_gone[p] = e.target;
    end
  endtask

  // Observe the outputs of one cycle, check them against the model and advance the model
  task automatic observe();
    bit eligible[SubCores][NumParts];
    bit handed[NumParts];
    bit dist_taken;
    bit any_eligible;
    bit pushed;
    int part;

    // Free slots as a slot manager registers them: its state of this cycle, seen in the next
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        free_next[s][p] = owned_count(s, p) - sub_occupied(s, p) - sub_queue[s][p].size();
        if (free_next[s][p] < 0) free_next[s][p] = 0;
      end
    end

    // Launch ready bits one cycle after their conditions
    for (int p = 0; p < NumParts; p++) begin
      if (ready_armed) begin
        check($sformatf("launch_ready_o[%0d]", p), launch_ready[p], ready_expect[p]);
      end
      check($sformatf("part_resident_o[%0d]", p), dist_resident[p],
            (model_queue[p].size() != 0) || launch_ready[p]);
    end
    pushed = launch_valid && launch_ready[launch.part];
    for (int p = 0; p < NumParts; p++) begin
      bit held;
      bit prepared;
      int next_count;
      held = (model_queue[p].size() != 0) || sc_resident[0][p] || sc_resident[1][p];
      prepared = rf_init_done[0] && rf_init_done[1] && region_zeroed[0][p] && region_zeroed[1][p];
      next_count = model_queue[p].size() + ((pushed && int'(launch.part) == p) ? 1 : 0);
      ready_expect[p] = ((state[p] == PART_RUNNING) || (state[p] == PART_DRAINING && held)) &&
                        prepared && (next_count < QueueDepth);
    end
    ready_armed = 1'b1;

    // Hand-offs: to a placed head of a live partition whose sub-core is ready, one per sub-core
    for (int p = 0; p < NumParts; p++) begin
      handed[p] = 1'b0;
    end
    for (int s = 0; s < SubCores; s++) begin
      any_eligible = 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        eligible[s][p] = (model_queue[p].size() != 0) && (model_queue[p][0].phase == HeadPlaced) &&
                         (model_queue[p][0].target == s) && sc_launch_ready[s][p];
        any_eligible |= eligible[s][p];
      end
      check($sformatf("sc_launch_valid_o[%0d]", s), sc_launch_valid[s], any_eligible);
      if (sc_launch_valid[s]) begin
        part = int'(sc_launch[s].part);
        expect_true($sformatf("hand-off to sub-core %0d of part %0d not eligible", s, part),
                    eligible[s][part]);
        if (eligible[s][part]) begin
          int lid;
          lid = model_queue[part][0].lid;
          expect_true($sformatf("hand-off of launch %0d carries its launch", lid),
                      sc_launch[s] == recs[lid].launch);
          expect_true($sformatf(
                      "hand-off of launch %0d to a live partition or in its first cycle out", lid),
                      is_live(part) || was_live[part]);
          if (!is_live(part)) late_handoffs++;
          expect_true($sformatf("sub-core %0d owns enough slots of part %0d", s, part),
                      !model_queue[part][0].counted || owned_count(s, part
                      ) >= model_cta[part][recs[lid].launch.cta].size);
          handed[part] = 1'b1;
          recs[lid].handed = 1'b1;
          recs[lid].subcore = s;
          recs[lid].handed_cycle = cycle;
          handoffs[s]++;
          sub_queue[s][part].push_back(lid);
          expect_true($sformatf("sub-core %0d queue of part %0d overflows", s, part),
                      sub_queue[s][part].size() <= SubQueueDepth);
        end
      end
    end

    // Rotation: a head that stays eligible is handed off within one round of the partitions
    for (int p = 0; p < NumParts; p++) begin
      bit waits;
      waits = 1'b0;
      for (int s = 0; s < SubCores; s++) begin
        waits |= eligible[s][p];
      end
      wait_cycles_of[p] = (waits && !handed[p]) ? wait_cycles_of[p] + 1 : 0;
      expect_true($sformatf("part %0d starves at its sub-core", p), wait_cycles_of[p] < NumParts);
    end

    // Completions of the distributor
    dist_taken = dist_done_valid && dist_done_ready;
    if (dist_done_held) begin
      expect_true("dist_done_o held until accepted",
                  dist_done_valid && (dist_done == dist_done_last));
    end
    if (dist_done_valid) begin
      int lid;
      part = int'(dist_done.part);
      lid  = int'(dist_done.launch_id);
      expect_true($sformatf("distributor completion of launch %0d is its queue head", lid),
                  (model_queue[part].size() != 0) && (model_queue[part][0].lid == lid) &&
                  (model_queue[part][0].phase == HeadRecord));
      if (model_queue[part].size() != 0 && model_queue[part][0].lid == lid) begin
        check($sformatf("status of launch %0d", lid), dist_done.status,
              model_queue[part][0].status);
      end
      check("distributor completion subcore", dist_done.subcore, 0);
      check("distributor completion slot", dist_done.slot, 0);
      check("distributor completion cause", dist_done.cause, TRAP_NONE);
      check("distributor completion pc", dist_done.pc, 0);
      if (dist_taken) begin
        recs[lid].dist_done   = 1'b1;
        recs[lid].dist_status = dist_done.status;
        if (dist_done.status == DONE_REJECTED) dist_rejected++;
        else dist_killed++;
      end
    end
    dist_done_held = dist_done_valid && !dist_done_ready;
    dist_done_last = dist_done;

    // Merge: the granted input alone gets the port's ready and is offered on done_o
    begin : merge_check
      bit   merge_valid[NumInputs];
      bit   merge_ready[NumInputs];
      done_t merge_record[NumInputs];
      int   readies;
      int   ready_input;
      bit   any_valid;
      int   taken;
      int   next;

      // Collect the inputs, with the subcore field the merge must set
      any_valid = 1'b0;
      for (int i = 0; i < NumInputs; i++) begin
        if (i == SubCores) begin
          merge_valid[i]  = dist_done_valid;
          merge_ready[i]  = dist_done_ready;
          merge_record[i] = dist_done;
        end else begin
          merge_valid[i]  = sc_done_valid[i];
          merge_ready[i]  = sc_done_ready[i];
          merge_record[i] = sc_done[i];
          merge_record[i].subcore = subcore_t'(i);
        end
        any_valid |= merge_valid[i];
      end

      // Check the readies: exactly one with done_ready_i, none without
      readies = 0;
      ready_input = -1;
      for (int i = 0; i < NumInputs; i++) begin
        if (merge_ready[i]) begin
          readies++;
          ready_input = i;
        end
      end
      check(done_ready ? "merge readies while done_ready_i is high" :
            "merge readies while done_ready_i is low", readies, done_ready ? 1 : 0);

      // Check the offer against the modelled grant
      if (merge_grant < 0 && readies == 1) begin
        merge_grant = ready_input;
      end
      if (merge_grant >= 0) begin
        if (readies == 1 && ready_input != merge_grant) begin
          check($sformatf("merge grant %s", merge_rule), ready_input, merge_grant);
          merge_grant = ready_input;
        end
        check($sformatf("done_valid_o follows granted input %0d", merge_grant), done_valid,
              merge_valid[merge_grant]);
        if (done_valid && merge_valid[merge_grant]) begin
          expect_true($sformatf("done_o carries the record of granted input %0d", merge_grant),
                      done == merge_record[merge_grant]);
        end
      end
      expect_true("merge offers nothing while no input is valid", !done_valid || any_valid);
      if (merge_waiting) begin
        expect_true("merge offers a record that waited a cycle", done_valid);
      end
      if (done_held) begin
        expect_true("done_o held until accepted", done_valid && (done == done_last));
      end

      // Transfers: an input hands over its record only with valid and ready, and only in a
      // transfer of the port
      taken = -1;
      for (int i = 0; i < NumInputs; i++) begin
        if (merge_valid[i] && merge_ready[i]) begin
          expect_true("merge takes one input", taken < 0);
          taken = i;
        end
      end
      check("merge takes an input exactly when done_o transfers", taken >= 0,
            done_valid && done_ready);
      if (done_valid && done_ready && taken >= 0) begin
        int lid;
        expect_true("merge passes the record", done == merge_record[taken]);
        lid = int'(done.launch_id);
        expect_true($sformatf("completion of unknown launch %0d", lid), recs.exists(lid
                    ) && recs[lid].taken);
        if (recs.exists(lid)) begin
          recs[lid].completions++;
          recs[lid].done_cycle = cycle;
          expect_true($sformatf("one completion for launch %0d", lid), recs[lid].completions == 1);
          if (taken < SubCores) begin
            check($sformatf("sub-core of launch %0d", lid), taken, recs[lid].subcore);
          end
        end
        for (int i = 0; i < NumInputs; i++) begin
          merge_wait[i] = (merge_valid[i] && i != taken) ? merge_wait[i] + 1 : 0;
          expect_true($sformatf("merge input %0d waits past its turn", i),
                      merge_wait[i] < NumInputs);
        end
        if (taken == merge_last_taken) merge_streams++;
        merged++;
      end
      merge_last_taken = (done_valid && done_ready) ? taken : -1;

      // Move the grant: held while its record waits, else to the next valid input after it
      if (merge_grant >= 0) begin
        next = merge_grant;
        if (merge_valid[merge_grant] && !done_ready) begin
          merge_rule = "held while its record waits";
          merge_holds++;
        end else begin
          merge_rule = "kept while no other input is valid";
          for (int k = NumInputs - 1; k >= 1; k--) begin
            int j;
            j = (merge_grant + k) % NumInputs;
            if (merge_valid[j]) next = j;
          end
          if (next != merge_grant) begin
            merge_rule = $sformatf("passed from input %0d to the next valid input", merge_grant);
            if (merge_valid[merge_grant]) merge_passes++;
            else merge_idle_moves++;
          end
        end
        merge_grant = next;
      end
      merge_waiting = 1'b0;
      for (int i = 0; i < NumInputs; i++) begin
        merge_waiting |= merge_valid[i] && (i != taken);
      end
    end : merge_check
    done_held = done_valid && !done_ready;
    done_last = done;

    // Advance the model of every queue head. A warp that left counts as still to come in the
    // cycle after, so the placement of this cycle still sees it.
    for (int p = 0; p < NumParts; p++) begin
      int gone;
      gone = model_gone[p];
      model_gone[p] = -1;
      if (model_queue[p].size() != 0) begin
        entry_t e;
        e = model_queue[p][0];
        unique case (e.phase)
          HeadFresh: place_head(p);
          HeadPlaced: begin
            if (handed[p]) begin
              leave_head(p);
              void'(model_queue[p].pop_front());
            end else if (!is_live(p)) begin
              model_queue[p][0].phase  = HeadRecord;
              model_queue[p][0].status = DONE_KILLED;
            end else if (state[p] == PART_DRAINING && !sc_resident[e.target][p]) begin
              leave_head(p);
              model_queue[p][0].phase  = HeadRecord;
              model_queue[p][0].status = DONE_REJECTED;
              drain_rejected++;
            end
          end
          HeadRecord: begin
            if (dist_taken && int'(dist_done.part) == p) begin
              void'(model_queue[p].pop_front());
            end
          end
          default:   ;
        endcase
      end
      if (gone >= 0) begin
        model_to_come[p][gone]--;
      end
      if (model_queue[p].size() != 0 && model_queue[p][0].phase == HeadFresh) begin
        fresh_cycles[p]++;
      end else begin
        fresh_cycles[p] = 0;
      end
      if (!is_live(p)) begin
        model_gone[p] = -1;
        for (int c = 0; c < NumCtas; c++) begin
          model_cta[p][c] = '{default: 0};
        end
        for (int s = 0; s < SubCores; s++) begin
          model_to_come[p][s] = 0;
        end
      end
    end
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        owned_seen[s][p] = owned_count(s, p);
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      was_live[p] = is_live(p);
    end

    // Launches taken at the port
    if (pushed) begin
      part = int'(launch.part);
      expect_true($sformatf("launch taken for part %0d in state %s", part, state[part].name()),
                  state[part] inside {PART_RUNNING, PART_DRAINING, PART_KILLING, PART_HALTING});
      model_queue[part].push_back('{lid: src_lid, phase: HeadFresh, target: 0, counted: 0,
                                  status: DONE_OK});
      expect_true($sformatf("queue of part %0d holds at most two", part),
                  model_queue[part].size() <= QueueDepth);
      recs[src_lid].taken = 1'b1;
      src_valid = 1'b0;
    end

    step_subcores();
    step_states();
  endtask

  // Sub-core models: completions taken, queues drained, warps run, ready bits registered
  task automatic step_subcores();
    for (int s = 0; s < SubCores; s++) begin
      if (sc_done_valid[s] && sc_done_ready[s]) begin
        void'(sub_done[s].pop_front());
      end
      for (int i = 0; i < running[s].size(); i++) begin
        int p;
        p = running[s][i].part;
        if (state[p] inside {PART_KILLING, PART_HALTING} || (cycle >= running[s][i].due && (
            !slot_model || barrier_open(s, running[s][i].lid)))) begin
          done_status_e status;
          status = (state[p] == PART_KILLING) ? DONE_KILLED :
                   (state[p] == PART_HALTING) ? DONE_FAULTED :
                   ($urandom_range(9) == 0) ? DONE_TRAP : DONE_OK;
          sub_complete(s, running[s][i].lid, status);
          running[s].delete(i);
          i--;
        end
      end
      for (int p = 0; p < NumParts; p++) begin
        if (sub_queue[s][p].size() != 0) begin
          if (!is_live(p)) begin
            sub_complete(s, sub_queue[s][p].pop_front(), DONE_KILLED);
          end else if ((!slot_model || sub_occupied(s, p) < owned_count(s, p)) &&
                       ($urandom_range(99) < start_pct)) begin
            warp_t w;
            int key;
            w.lid  = sub_queue[s][p].pop_front();
            key    = group_key(s, recs[w.lid].group);
            started[key] = started.exists(key) ? started[key] + 1 : 1;
            w.part = p;
            w.due  = cycle + $urandom_range(run_max, run_min);
            running[s].push_back(w);
          end
        end
        sub_ready_q[s][p] = is_live(p) && region_zeroed[s][p] && rf_init_done[s] &&
            (state[p] == PART_RUNNING || sub_held(s, p)) &&
            (sub_queue[s][p].size() < SubQueueDepth) && ($urandom_range(99) < sc_ready_pct[s][p]);
      end
    end
  endtask

  // Every warp of the launch's CTA has started in this sub-core
  function automatic bit barrier_open(int s, int lid);
    int key;
    key = group_key(s, recs[lid].group);
    return started.exists(key) && (started[key] >= int'(recs[lid].launch.cta_warps));
  endfunction

  // Partition states and region clears
  task automatic step_states();
    for (int p = 0; p < NumParts; p++) begin
      bit resident;
      resident = dist_resident[p] || sc_resident[0][p] || sc_resident[1][p];
      for (int s = 0; s < SubCores; s++) begin
        if (!is_live(p)) begin
          zeroed[s][p] = 1'b0;
        end else if (zero_wait[s][p] > 0) begin
          zero_wait[s][p]--;
        end else if (rf_init_done[s]) begin
          zeroed[s][p] = 1'b1;
        end
      end
      unique case (state[p])
        PART_DRAINING, PART_KILLING: if (!resident) state[p] = PART_DISABLED;
        PART_HALTING: begin
          if (!resident) begin
            state[p] = PART_HALTED;
            halted_wait[p] = 3;
          end
        end
        PART_HALTED: begin
          if (halted_wait[p] == 0) state[p] = PART_DISABLED;
          else halted_wait[p]--;
        end
        default: ;
      endcase
      if (state_random) begin
        random_state(p);
      end
    end
  endtask

  // Enable a disabled partition
  task automatic enable(int p);
    state[p] = PART_RUNNING;
    for (int s = 0; s < SubCores; s++) begin
      zero_wait[s][p] = 2 + $urandom_range(12);
    end
  endtask

  // Random commands of the random test
  task automatic random_state(int p);
    int r;
    r = $urandom_range(9999);
    unique case (state[p])
      PART_DISABLED: begin
        if (r < 300) begin
          shuffle_owners(p);
          enable(p);
        end
      end
      PART_RUNNING: begin
        if (r < 8) state[p] = PART_KILLING;
        else if (r < 14) state[p] = PART_HALTING;
        else if (r < 22) state[p] = PART_DRAINING;
      end
      PART_DRAINING: begin
        if (r < 10) state[p] = PART_KILLING;
        else if (r < 15) state[p] = PART_HALTING;
      end
      PART_KILLING: if (r < 10) state[p] = PART_HALTING;
      default: ;
    endcase
  endtask

  // Move slots between partition p and other disabled partitions, in each sub-core alone
  task automatic shuffle_owners(int p);
    for (int s = 0; s < SubCores; s++) begin
      for (int i = 0; i < NumSlots; i++) begin
        int old_owner;
        int new_owner;
        old_owner = int'(owner[s][i]);
        new_owner = $urandom_range(NumParts - 1);
        if ((old_owner == p || new_owner == p) && state[old_owner] == PART_DISABLED &&
            state[new_owner] == PART_DISABLED && !dist_resident[old_owner] &&
            !dist_resident[new_owner] && $urandom_range(
                3
            ) == 0) begin
          owner[s][i] = part_t'(new_owner);
        end
      end
    end
  endtask

  // One cycle of the environment: inputs after the falling edge, checks just before the rising one
  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #(ClkPeriod / 2 - 1ns);
      observe();
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every launch taken has completed and nothing is queued
  task automatic wait_idle(string what, int limit = 5000);
    int start;
    start = cycle;
    while (1) begin
      bit busy;
      busy = src_valid || (src_queue.size() != 0);
      for (int p = 0; p < NumParts; p++) begin
        busy |= (model_queue[p].size() != 0);
      end
      for (int s = 0; s < SubCores; s++) begin
        busy |= (running[s].size() != 0) || (sub_done[s].size() != 0);
        for (int p = 0; p < NumParts; p++) begin
          busy |= (sub_queue[s][p].size() != 0);
        end
      end
      busy |= done_valid;
      if (!busy) break;
      if (cycle - start > limit) begin
        errors++;
        $error("[%0d] %s: still busy after %0d cycles", cycle, what, limit);
        break;
      end
      @(posedge clk);
    end
    wait_cycles(2);
  endtask

  // Wait until a launch has been taken at the port
  task automatic wait_taken(int lid, int limit = 200);
    int start;
    start = cycle;
    while (!recs[lid].taken && cycle - start < limit) @(posedge clk);
    expect_true($sformatf("launch %0d taken", lid), recs[lid].taken);
  endtask

  task automatic set_free(int part, int free0, int free1);
    free_slots[0][part] = SlotCountW'(free0);
    free_slots[1][part] = SlotCountW'(free1);
  endtask

  task automatic expect_handed(string what, int lid, int subcore);
    expect_true($sformatf("%s: launch %0d handed off", what, lid), recs[lid].handed);
    check($sformatf("%s: sub-core of launch %0d", what, lid), recs[lid].subcore, subcore);
  endtask

  task automatic expect_dist(string what, int lid, done_status_e status);
    expect_true($sformatf("%s: launch %0d completed by the distributor", what, lid),
                recs[lid].dist_done && !recs[lid].handed);
    check($sformatf("%s: status of launch %0d", what, lid), recs[lid].dist_status, status);
    check($sformatf("%s: completions of launch %0d", what, lid), recs[lid].completions, 1);
  endtask

  // Directed: free slots, capacity, ties, followers and warps to come
  task automatic test_placement();
    int a, b, c, d, e, f, g, h;
    $display("[%0d] placement: full sub-core, no fit, tie, followers, warps to come", cycle);

    // One sub-core's slots of the partition are full
    set_free(0, 0, 5);
    a = add_launch(0, 1, 1);
    wait_idle("full sub-core");
    expect_handed("full sub-core", a, 1);

    // More warps than either sub-core owns of the partition
    b = add_launch(0, 2, 9);
    wait_idle("no fit");
    expect_dist("no fit", b, DONE_REJECTED);

    // Equal free slots go to sub-core 0
    set_free(0, 4, 4);
    c = add_launch(0, 3, 1);
    wait_idle("tie");
    expect_handed("tie", c, 0);

    // Later warps follow their CTA even where the other sub-core has more room
    set_free(0, 2, 6);
    d = add_launch(0, 4, 3);
    wait_taken(d);
    wait_cycles(4);
    set_free(0, 8, 0);
    e = add_launch(0, 4, 3);
    f = add_launch(0, 4, 3);
    wait_idle("followers");
    expect_handed("followers first", d, 1);
    expect_handed("followers second", e, 1);
    expect_handed("followers third", f, 1);

    // The CTA is over after its third warp, so the index starts a new CTA by free slots
    g = add_launch(0, 4, 2);
    h = add_launch(0, 4, 2);
    wait_idle("index reused");
    expect_handed("index reused", g, 0);
    expect_handed("index reused, second warp", h, 0);

    // Warps still to come count against their sub-core: 6 free less 3 to come loses to 5 free
    sc_ready_pct[1][0] = 100;
    set_free(0, 5, 6);
    h = add_launch(0, 5, 4);
    wait_taken(h);
    wait_cycles(6);
    a = add_launch(0, 6, 1);
    wait_taken(a);
    wait_cycles(6);
    b = add_launch(0, 5, 4);
    c = add_launch(0, 5, 4);
    d = add_launch(0, 5, 4);
    wait_idle("warps to come");
    expect_handed("warps to come, first warp", h, 1);
    expect_handed("warps to come, other CTA", a, 0);
    expect_handed("warps to come, followers", b, 1);
    expect_handed("warps to come, followers", c, 1);
    expect_handed("warps to come, followers", d, 1);
  endtask

  // Directed: kill or halt with both queue entries full and the completion port stalled
  task automatic test_kill_full(int p, part_state_e how);
    int a, b;
    $display("[%0d] %s with both queue entries full", cycle, how.name());
    sc_ready_pct[0][p] = 0;
    sc_ready_pct[1][p] = 0;
    a = add_launch(p, 1, 2);
    b = add_launch(p, 2, 1);
    wait_taken(a);
    wait_taken(b);
    wait_cycles(5);
    check("queue full closes the port", launch_ready[p], 0);
    done_ready_pct = 0;
    state[p] = how;
    wait_cycles(30);
    expect_true("killed launches wait for the port", !recs[a].dist_done && !recs[b].dist_done);
    check("partition stays resident while its completions wait", dist_resident[p], 1);
    done_ready_pct = 40;
    wait_idle("kill with full queue");
    done_ready_pct = 100;
    expect_dist("kill first", a, DONE_KILLED);
    expect_dist("kill second", b, DONE_KILLED);
    expect_true("partition left the kill", state[p] inside {PART_DISABLED, PART_HALTED});
    wait_cycles(6);
    check("partition disabled", state[p], PART_DISABLED);
    sc_ready_pct[0][p] = 100;
    sc_ready_pct[1][p] = 100;
    enable(p);
    wait_cycles(20);
  endtask

  // Directed: drain with a CTA in progress on a sub-core that holds nothing of the partition
  task automatic test_drain();
    int a, b, c;
    int p;
    p = 3;
    $display("[%0d] drain with followers of an empty and a busy sub-core", cycle);
    run_min = 1;
    run_max = 3;
    set_free(p, 1, 7);
    a = add_launch(p, 0, 3);
    wait_idle("drain setup");
    expect_handed("drain setup", a, 1);

    // Sub-core 1 holds nothing now; sub-core 0 keeps a long warp so the partition stays resident
    run_min = 400;
    run_max = 400;
    set_free(p, 7, 1);
    b = add_launch(p, 1, 2);
    wait_taken(b);
    wait_cycles(8);
    expect_handed("drain busy sub-core", b, 0);
    state[p] = PART_DRAINING;
    wait_cycles(2);
    c = add_launch(p, 0, 3);
    wait_taken(c);
    a = add_launch(p, 1, 2);
    wait_taken(a);
    run_min = 1;
    run_max = 30;
    wait_idle("drain", 2000);
    wait_cycles(5);
    expect_dist("drain follower of the empty sub-core", c, DONE_REJECTED);
    expect_handed("drain follower of the busy sub-core", a, 0);
    check("drained partition disabled", state[p], PART_DISABLED);
    enable(p);
    wait_cycles(20);
  endtask

  // Check that the warps of a CTA went to one sub-core and completed there
  task automatic expect_one_subcore(string what, int first, int warps);
    for (int lid = first; lid < first + warps; lid++) begin
      expect_handed(what, lid, recs[first].subcore);
      check($sformatf("%s: completions of launch %0d", what, lid), recs[lid].completions, 1);
    end
  endtask

  // Earliest accepted completion of a CTA's warps
  function automatic int first_done(int first, int warps);
    int earliest;
    earliest = recs[first].done_cycle;
    for (int lid = first + 1; lid < first + warps; lid++) begin
      if (recs[lid].done_cycle < earliest) earliest = recs[lid].done_cycle;
    end
    return earliest;
  endfunction

  // Directed: three CTAs back to back on a partition that owns eight slots in each sub-core. The
  // first two fill one sub-core each, and the third waits until a slot frees.
  task automatic test_fill(int warps);
    int first[3];
    int freed;
    int waits;
    $display("[%0d] fill: three CTAs of %0d warps back to back, barriers modelled", cycle, warps);
    slot_model = 1'b1;
    run_min = 150;
    run_max = 200;
    wait_cycles(3);
    waits = room_waits;
    for (int k = 0; k < 3; k++) begin
      first[k] = add_cta(0, k + 1, warps);
    end
    wait_idle("fill", 5000);
    for (int k = 0; k < 3; k++) begin
      expect_one_subcore($sformatf("fill %0d, CTA %0d", warps, k), first[k], warps);
    end
    check("fill: first CTA on sub-core 0", recs[first[0]].subcore, 0);
    check("fill: second CTA on sub-core 1", recs[first[1]].subcore, 1);
    freed = first_done(first[0], warps);
    if (first_done(first[1], warps) < freed) freed = first_done(first[1], warps);
    expect_true($sformatf("fill %0d: third CTA handed off after a slot freed (%0d, %0d)", warps,
                          recs[first[2]].handed_cycle, freed),
                recs[first[2]].handed_cycle > freed);
    expect_true("fill: third CTA waited for room", room_waits > waits + 100);
    slot_model = 1'b0;
    run_min = 1;
    run_max = 30;
    wait_cycles(5);
  endtask

  // Drain partition p with one long warp resident, launch a first warp and a later warp of a CTA
  // during the drain, and wait until the partition is disabled
  task automatic drain_with_first_warp(int p);
    int a, b, c;
    run_min = 300;
    run_max = 300;
    a = add_cta(p, 0, 1);
    wait_taken(a);
    wait_cycles(8);
    expect_true("drain setup: long warp handed off", recs[a].handed);
    state[p] = PART_DRAINING;
    wait_cycles(2);
    run_min = 1;
    run_max = 30;
    b = add_launch(p, 2, 4);
    c = add_launch(p, 2, 4);
    wait_idle("first warp in a drain", 2000);
    wait_cycles(5);
    expect_dist("first warp in a drain", b, DONE_REJECTED);
    expect_dist("second warp in a drain, no record to follow", c, DONE_REJECTED);
    check("drained partition disabled", state[p], PART_DISABLED);
  endtask

  // Directed: first warps during a drain make no record, so after the re-enable the same CTA index
  // starts a new CTA of another size, with and without new slot owners in between
  task automatic test_drain_first();
    int d, e;
    $display("[%0d] drain: first warp rejected, CTA index reused after re-enable", cycle);
    slot_model = 1'b1;
    drain_with_first_warp(2);
    enable(2);
    wait_cycles(20);
    d = add_cta(2, 2, 6);
    wait_idle("CTA index reused after a drain");
    expect_one_subcore("CTA index reused after a drain", d, 6);

    // Give partition 2 the slots of partition 3 in sub-core 1, and its own of sub-core 0 to 3
    drain_with_first_warp(2);
    state[3] = PART_DRAINING;
    wait_cycles(6);
    check("partition 3 disabled", state[3], PART_DISABLED);
    for (int i = 0; i < 8; i++) begin
      owner[0][16+i] = part_t'(3);
      owner[1][24+i] = part_t'(2);
    end
    enable(2);
    enable(3);
    wait_cycles(20);
    d = add_cta(2, 2, 6);
    e = add_cta(2, 3, 12);
    void'(add_cta(3, 2, 10));
    wait_idle("CTA index reused after new owners", 5000);
    expect_one_subcore("CTA index reused after new owners", d, 6);
    check("new owners: sub-core of the reused CTA", recs[d].subcore, 1);
    expect_one_subcore("twelve warps after new owners", e, 12);
    check("new owners: sub-core of twelve warps", recs[e].subcore, 1);
    expect_true("new owners: twelve warps waited for the six",
                recs[e].handed_cycle > first_done(d, 6));

    // Restore the reset owners
    state[2] = PART_DRAINING;
    state[3] = PART_DRAINING;
    wait_cycles(6);
    check("partitions 2 and 3 disabled", (state[2] == PART_DISABLED) && (state[3] == PART_DISABLED),
          1);
    for (int i = 0; i < 8; i++) begin
      owner[0][16+i] = part_t'(2);
      owner[1][24+i] = part_t'(3);
    end
    enable(2);
    enable(3);
    slot_model = 1'b0;
    wait_cycles(20);
  endtask

  // Directed: a REJECTED completion of the distributor waits under a long completion stall while
  // partition p is killed or halted. With behind set, another partition's completion holds the
  // port, so p's completion is decided but not yet offered.
  task automatic test_reject_stall(int p, part_state_e how, bit behind);
    int a, b, c;
    $display("[%0d] REJECTED %0s under a completion stall, then %s", cycle,
             behind ? "behind another completion" : "on the port", how.name());
    done_ready_pct = 0;
    if (behind) begin
      a = add_launch(0, 5, 12);
      wait_taken(a);
      wait_cycles(4);
    end
    b = add_launch(p, 6, 12);
    wait_taken(b);
    c = add_launch(p, 7, 1);
    wait_taken(c);
    wait_cycles(10);
    check("stalled REJECTED offered", dist_done_valid, 1);
    check("partition of the offered completion", dist_done.part, behind ? 0 : p);
    state[p] = how;
    wait_cycles(60);
    expect_true("stalled completions not yet accepted",
                !recs[b].dist_done && !recs[c].dist_done);
    done_ready_pct = 100;
    wait_idle("REJECTED then kill");
    if (behind) expect_dist("other partition's REJECTED", a, DONE_REJECTED);
    expect_dist("REJECTED kept through the kill", b, DONE_REJECTED);
    expect_dist("queued launch behind it", c, DONE_KILLED);
    wait_cycles(6);
    check("partition disabled", state[p], PART_DISABLED);
    enable(p);
    wait_cycles(20);
  endtask

  // Directed: the merge under three busy inputs and a slow port
  task automatic test_merge();
    $display("[%0d] merge: all inputs busy, port stalls", cycle);
    done_ready_pct = 30;
    for (int i = 0; i < 30; i++) begin
      void'(add_launch(i % NumParts, i % NumCtas, (i % 5 == 0) ? 40 : 1));
    end
    wait_idle("merge", 5000);
    done_ready_pct = 100;
  endtask

  // Random launches, CTAs, free slots, owners, backpressure, kills, halts and drains
  task automatic test_random(int count);
    int open_cta  [NumParts];
    int open_left [NumParts];
    int open_warps[NumParts];
    $display("[%0d] random: %0d launches", cycle, count);
    free_random = 1'b1;
    state_random = 1'b1;
    src_withdraw_pct = 30;
    for (int p = 0; p < NumParts; p++) begin
      open_left[p] = 0;
    end
    for (int n = 0; n < count; n++) begin
      int p;
      int warps;
      int r;
      if (n % 500 == 0) begin
        done_ready_pct = 20 + $urandom_range(80);
        start_pct = 10 + $urandom_range(80);
        for (int s = 0; s < SubCores; s++) begin
          for (int q = 0; q < NumParts; q++) begin
            sc_ready_pct[s][q] = $urandom_range(100);
          end
        end
        $display("[%0d] random: %0d launches made, %0d completions merged", cycle, n, merged);
      end
      p = $urandom_range(NumParts - 1);
      if (open_left[p] > 0) begin
        void'(add_launch(p, open_cta[p], open_warps[p]));
        open_left[p]--;
      end else begin
        r = $urandom_range(99);
        warps = (r < 80) ? 1 + $urandom_range(7) : (r < 90) ?
            9 + $urandom_range(7) : (r < 95) ? 17 + $urandom_range(46) : 0;
        open_cta[p] = $urandom_range(NumCtas - 1);
        open_warps[p] = warps;
        open_left[p] = (warps > 0) ? warps - 1 : 0;
        cta_group++;
        void'(add_launch(p, open_cta[p], warps));
      end
      while (src_queue.size() > 4) @(posedge clk);
      if ($urandom_range(99) < 30) wait_cycles($urandom_range(6));
    end
    state_random = 1'b0;
    free_random = 1'b0;
    src_withdraw_pct = 0;
    done_ready_pct = 100;
    start_pct = 50;
    for (int s = 0; s < SubCores; s++) begin
      for (int q = 0; q < NumParts; q++) begin
        sc_ready_pct[s][q] = 100;
      end
    end
    // Set the free slots after the falling edge, as drive() does. Set at the rising edge, they can
    // reach a placement of that edge that the model made on the old counts. Return to the rising
    // edge afterwards, so the state changes below are driven in the next cycle as usual.
    @(negedge clk);
    for (int p = 0; p < NumParts; p++) begin
      set_free(p, owned_count(0, p), owned_count(1, p));
    end
    @(posedge clk);

    // Enable the partitions left disabled, so the launches still at the source are taken. A CTA cut
    // by a kill leaves a record whose warps never come, and a first warp can then wait for room
    // for good, so such a partition is killed once more, as its software would do.
    for (int i = 0; i < 20000; i++) begin
      bit all_running;
      all_running = 1'b1;
      for (int p = 0; p < NumParts; p++) begin
        if (state[p] == PART_DISABLED) enable(p);
        if (state[p] == PART_RUNNING && fresh_cycles[p] > 300) begin
          state[p] = PART_KILLING;
          stuck_kills++;
        end
        all_running &= (state[p] == PART_RUNNING);
      end
      if (all_running && src_queue.size() == 0 && !src_valid) break;
      @(posedge clk);
    end
    wait_idle("random", 20000);
    $display("[%0d] random: %0d partitions killed to clear a first warp without room", cycle,
             stuck_kills);
  endtask

  initial begin
    int seed_launches;
    rst_n = 1'b0;
    launch_valid = 1'b0;
    launch = '0;
    done_ready = 1'b0;
    rf_init_done = '0;
    region_zeroed = '0;
    sc_resident = '0;
    sc_launch_ready = '0;
    sc_done_valid = '0;
    sc_done = '0;
    init_at[0] = 40;
    init_at[1] = 55;
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '0;
      state[p] = PART_DISABLED;
      wait_cycles_of[p] = 0;
      fresh_cycles[p] = 0;
      model_gone[p] = -1;
      was_live[p] = 1'b0;
      for (int s = 0; s < SubCores; s++) begin
        sc_ready_pct[s][p] = 100;
        sub_ready_q[s][p] = 1'b0;
        zero_wait[s][p] = 0;
        zeroed[s][p] = 1'b0;
        model_to_come[p][s] = 0;
      end
      for (int c = 0; c < NumCtas; c++) begin
        model_cta[p][c] = '{default: 0};
      end
    end
    for (int i = 0; i < NumInputs; i++) begin
      merge_wait[i] = 0;
    end
    for (int s = 0; s < SubCores; s++) begin
      handoffs[s] = 0;
      core_cfg[s].scrub_interval = 16'd256;
      for (int i = 0; i < NumSlots; i++) begin
        owner[s][i] = part_t'(i / 8);
        core_cfg[s].slot_owner[i] = part_t'(i / 8);
      end
      for (int p = 0; p < NumParts; p++) begin
        owned_seen[s][p] = owned_count(s, p);
        free_slots[s][p] = SlotCountW'(owned_seen[s][p]);
        free_next[s][p] = owned_seen[s][p];
      end
    end
    if (!$value$plusargs("launches=%d", seed_launches)) begin
      seed_launches = 6000;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // The port stays closed until both init sweeps and both region clears are done
    @(posedge clk);
    for (int p = 0; p < NumParts; p++) begin
      enable(p);
    end
    wait_cycles(45);
    check("launch port closed before the second init sweep", launch_ready, 0);
    wait_cycles(30);
    check("launch port open after both init sweeps", launch_ready, 4'hF);
    $display("[%0d] partitions enabled after both init sweeps", cycle);

    test_placement();
    test_kill_full(1, PART_KILLING);
    test_kill_full(2, PART_HALTING);
    test_drain();
    test_fill(5);
    test_fill(6);
    test_drain_first();
    test_reject_stall(1, PART_KILLING, 1'b0);
    test_reject_stall(2, PART_HALTING, 1'b0);
    test_reject_stall(1, PART_KILLING, 1'b1);
    test_reject_stall(3, PART_HALTING, 1'b1);
    test_merge();
    test_random(seed_launches);

    $display("[%0d] %0d hand-offs to sub-core 0, %0d to sub-core 1, %0d new CTAs, %0d followers",
             cycle, handoffs[0], handoffs[1], placed_new, placed_follow);
    $display("[%0d] distributor: %0d rejected (%0d later warps and %0d first warps in a drain), %0d killed; %0d completions merged",
             cycle, dist_rejected, drain_rejected, drain_first_rejected, dist_killed, merged);
    $display("[%0d] %0d cycles of a first warp waiting for room", cycle, room_waits);
    $display("[%0d] %0d hand-offs in the first cycle of a kill or halt", cycle, late_handoffs);
    foreach (recs[lid]) begin
      if (recs[lid].taken) begin
        check($sformatf("completions of launch %0d", lid), recs[lid].completions, 1);
      end
    end
    expect_true("hand-offs to both sub-cores", handoffs[0] > 100 && handoffs[1] > 100);
    expect_true("rejections and kills seen", dist_rejected > 10 && dist_killed > 10);
    expect_true("drain rejections seen", drain_rejected > 0 && drain_first_rejected > 0);
    expect_true("first warps waited for room", room_waits > 0);
    $display("[%0d] merge: grant held %0d cycles, passed %0d times at an acceptance, moved %0d times from an idle input, %0d back-to-back completions of one input",
             cycle, merge_holds, merge_passes, merge_idle_moves, merge_streams);
    expect_true("merge grant seen held, passed, moved from an idle input and streaming",
                merge_holds > 0 && merge_passes > 0 && merge_idle_moves > 0 && merge_streams > 0);
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_ksc_launch FAILED");
    end
    $display("tb_ksc_launch PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ksc_launch timed out at cycle %0d", cycle);
  end

endmodule
