// Port models and drivers

typedef virtual ksc_core_if ksc_vif_t;

// A retire comes at most this many windows after its issue, half the range of its window tag
localparam int WinTags = 1 << WinTagW;
localparam int MaxWindowLag = WinTags / 2;

// Give the window of an issue from its tag and the window of its retire
function automatic int issue_window(win_t tag, int retire_window);
  return retire_window - ((retire_window - int'(tag)) & (WinTags - 1));
endfunction

// Event seen at the core's outputs
typedef enum {
  EVENT_RETIRE,
  EVENT_DONE
} event_kind_e;

class ksc_event;
  event_kind_e kind;
  longint      cycle;
  int          window;
  int          subcore;
  int          lane;
  retire_t     retire;
  done_t       done;
endclass

// Cycle counter shared by every agent
class ksc_clock;
  static longint cycle;
endclass

// Instruction-cache model, one tagged port per sub-core with shared knobs
class ksc_icache_model;
  ksc_vif_t      vif;
  ksc_code_image code;
  int unsigned   latency_min = 1;
  int unsigned   latency_max = 12;
  int unsigned   stall_percent = 10;
  int unsigned   rsp_stall_percent = 0;
  int unsigned   hold_cycles;
  int unsigned   requests;
  int unsigned   requests_of[TbSubCores];
  int unsigned   errors_sent;
  int unsigned   errors;
  longint        req_stalled;
  longint        rsp_stalled;
  longint        rsp_gaps;
  longint        out_of_reset;

  typedef struct {
    icache_rsp_t rsp;
    longint      due;
  } pending_t;

  pending_t    pending[TbSubCores][$];
  int unsigned busy_tags[TbSubCores][int];
  bit          presenting[TbSubCores];
  int          presented[TbSubCores];
  bit          keep_over_reset;
  bit          idle_seen[TbSubCores];

  function new(ksc_vif_t vif, ksc_code_image code);
    this.vif = vif;
    this.code = code;
  endfunction

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function int unsigned pending_count();
    int unsigned count = 0;
    foreach (pending[s]) count += pending[s].size();
    return count;
  endfunction

  function void clear();
    foreach (pending[s]) begin
      pending[s].delete();
      busy_tags[s].delete();
      presenting[s] = 0;
    end
  endfunction

  task run();
    vif.icache_req_ready <= '0;
    vif.icache_rsp_valid <= '0;
    vif.icache_rsp <= '0;
    vif.icache_idle <= '1;
    forever begin
      @(posedge vif.clk);
      // Reset with the core, or keep answering so stale responses meet the core after reset
      if (!vif.rst_n && !keep_over_reset) begin
        clear();
        vif.icache_req_ready <= '0;
        vif.icache_rsp_valid <= '0;
        vif.icache_idle <= '1;
        continue;
      end
      if (!vif.rst_n) out_of_reset = 0;
      else out_of_reset++;
      if (hold_cycles > 0) hold_cycles--;
      for (int s = 0; s < TbSubCores; s++) serve(s);
    end
  endtask

  // Serve one sub-core's port for this cycle
  function void serve(int s);
    // Check no request comes before the core has seen the cache idle since reset
    if (!vif.rst_n) idle_seen[s] = 0;
    else if (vif.icache_idle[s]) idle_seen[s] = 1;
    if (vif.rst_n && vif.icache_req_valid[s] && !idle_seen[s])
      fail($sformatf("icache request of sub-core %0d before icache_idle_i was high after reset", s));

    // Count stalls, and check the core takes every response from the second cycle out of reset,
    // which is the fifth edge after rst_ni rises
    if (vif.rst_n && vif.icache_req_valid[s] && !vif.icache_req_ready[s]) req_stalled++;
    if (vif.rst_n && vif.icache_rsp_valid[s] && !vif.icache_rsp_ready[s]) begin
      rsp_stalled++;
      if (out_of_reset >= 5)
        fail($sformatf("icache_rsp_ready_o[%0d] low with a response offered at cycle %0d, %0d edges after rst_ni rose",
                       s, ksc_clock::cycle, out_of_reset));
    end

    // Take a request
    if (vif.rst_n && vif.icache_req_valid[s] && vif.icache_req_ready[s]) begin
      icache_req_t req = vif.icache_req[s];
      pending_t entry;
      requests++;
      requests_of[s]++;
      if (req.addr[3:0] != 0)
        fail($sformatf("icache request address %08h of sub-core %0d is not 16-byte aligned", req.addr, s));
      if (busy_tags[s].exists(req.tag)) fail($sformatf("icache tag %0d of sub-core %0d reused while busy", req.tag, s));
      busy_tags[s][req.tag] = 1;
      entry.rsp.tag = req.tag;
      entry.rsp.err = code.is_bad(req.addr);
      entry.rsp.data = entry.rsp.err ? {4{$urandom()}} : code.line(req.addr);
      if (entry.rsp.err) errors_sent++;
      entry.due = ksc_clock::cycle + $urandom_range(latency_min, latency_max);
      pending[s].push_back(entry);
    end

    // Retire a taken response
    if (presenting[s] && vif.rst_n && vif.icache_rsp_ready[s]) begin
      busy_tags[s].delete(pending[s][presented[s]].rsp.tag);
      pending[s].delete(presented[s]);
      presenting[s] = 0;
    end

    // Present a due response, in any order
    if (!presenting[s]) begin
      int due[$];
      foreach (pending[s][i]) if (pending[s][i].due <= ksc_clock::cycle) due.push_back(i);
      if (due.size() > 0 && rsp_stall_percent > 0 && $urandom_range(0, 99) < rsp_stall_percent)
        rsp_gaps++;
      else if (due.size() > 0) begin
        presented[s] = due[$urandom_range(0, due.size() - 1)];
        presenting[s] = 1;
      end
    end
    vif.icache_rsp_valid[s] <= presenting[s];
    vif.icache_rsp[s] <= presenting[s] ? pending[s][presented[s]].rsp : '0;
    vif.icache_req_ready[s] <= hold_cycles == 0 && $urandom_range(0, 99) >= stall_percent;
    vif.icache_idle[s] <= pending[s].size() == 0;
  endfunction
endclass

// Global and shared memory model
class ksc_mem_model;
  ksc_vif_t    vif;
  ksc_memory   mem;
  int unsigned latency_min = 1;
  int unsigned latency_max = 40;
  int unsigned stall_percent = 10;
  int unsigned rsp_stall_percent = 0;
  int unsigned loads;
  int unsigned stores;
  int unsigned errors_sent;
  int unsigned max_outstanding;
  bit          busy_tags[int];
  int unsigned errors;
  int unsigned hold_cycles;

  // Take one request every ready_period cycles when set, in place of the random stalls
  int unsigned ready_period;
  int unsigned ready_phase;
  int unsigned part_outstanding[NumParts];
  int unsigned max_part_outstanding[NumParts];
  int unsigned tag_part[int];
  longint      req_stalled;
  longint      rsp_stalled;
  longint      rsp_gaps;
  longint      full_cycles;
  longint      out_of_order;
  longint      accepted_order;
  int unsigned lines_seen;

  typedef struct {
    mem_rsp_t rsp;
    longint   due;
    longint   order;
  } pending_t;

  pending_t pending[$];
  bit       presenting;
  int       presented;
  bit       keep_over_reset;
  bit       idle_seen;

  function new(ksc_vif_t vif, ksc_memory mem);
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function void clear();
    pending.delete();
    busy_tags.delete();
    tag_part.delete();
    part_outstanding = '{default: 0};
    presenting = 0;
  endfunction

  // Perform the access when it is accepted, so one address sees acceptance order
  function mem_rsp_t perform(mem_req_t req);
    mem_rsp_t rsp;
    word_t    base = {req.line, 7'h0};
    rsp.tag = req.tag;
    rsp.data = '0;
    rsp.err = mem.is_bad(req.shared, req.part, base);
    if (rsp.err) begin
      errors_sent++;
      return rsp;
    end
    for (int w = 0; w < LineWords; w++) begin
      word_t addr = base + 4 * w;
      word_t old = mem.read(req.shared, req.part, addr);
      if (req.write) begin
        word_t value = old;
        for (int b = 0; b < 4; b++)
          if (req.be[4 * w + b]) value[8 * b +: 8] = req.data[32 * w + 8 * b +: 8];
        if (req.be[4 * w +: 4] != 0) mem.write(req.shared, req.part, addr, value);
        rsp.data[32 * w +: 32] = $urandom();
      end else begin
        rsp.data[32 * w +: 32] = old;
      end
    end
    return rsp;
  endfunction

  task run();
    vif.mem_req_ready <= 0;
    vif.mem_rsp_valid <= 0;
    vif.mem_rsp <= '0;
    vif.mem_idle <= 1;
    forever begin
      @(posedge vif.clk);
      // Reset with the core, or keep answering so stale responses meet the core after reset
      if (!vif.rst_n && !keep_over_reset) begin
        clear();
        vif.mem_req_ready <= 0;
        vif.mem_rsp_valid <= 0;
        vif.mem_idle <= 1;
        continue;
      end

      // Check no request comes before the core has seen the memory idle since reset
      if (!vif.rst_n) idle_seen = 0;
      else if (vif.mem_idle) idle_seen = 1;
      if (vif.rst_n && vif.mem_req_valid && !idle_seen)
        fail("memory request before mem_idle_i was high after reset");

      // Take a request
      if (vif.rst_n && vif.mem_req_valid && vif.mem_req_ready) begin
        mem_req_t req = vif.mem_req;
        pending_t entry;
        if (busy_tags.exists(req.tag)) fail($sformatf("memory tag %0d reused while outstanding", req.tag));
        if (req.be == '0 && req.write) fail($sformatf("memory store with no byte enabled, tag %0d", req.tag));
        busy_tags[req.tag] = 1;
        if (req.write) stores++;
        else loads++;
        entry.rsp = perform(req);
        entry.due = ksc_clock::cycle + $urandom_range(latency_min, latency_max);
        entry.order = accepted_order++;
        pending.push_back(entry);
        if (pending.size() > max_outstanding) max_outstanding = pending.size();
        tag_part[req.tag] = req.part;
        part_outstanding[req.part]++;
        if (part_outstanding[req.part] > max_part_outstanding[req.part])
          max_part_outstanding[req.part] = part_outstanding[req.part];
      end

      // Count cycles of backpressure in both directions and of a full tag space
      if (vif.rst_n && vif.mem_req_valid && !vif.mem_req_ready) req_stalled++;
      if (vif.rst_n && presenting && !vif.mem_rsp_ready) rsp_stalled++;
      if (pending.size() >= NumMemTags) full_cycles++;

      // Retire a taken response
      if (presenting && vif.rst_n && vif.mem_rsp_ready) begin
        int tag = pending[presented].rsp.tag;
        foreach (pending[i]) if (pending[i].order < pending[presented].order) begin
          out_of_order++;
          break;
        end
        busy_tags.delete(tag);
        if (tag_part.exists(tag)) begin
          part_outstanding[tag_part[tag]]--;
          tag_part.delete(tag);
        end
        pending.delete(presented);
        presenting = 0;
      end

      // Present a due response, in any order
      if (!presenting) begin
        int due[$];
        bit gap = $urandom_range(0, 99) < rsp_stall_percent;
        foreach (pending[i]) if (pending[i].due <= ksc_clock::cycle) due.push_back(i);
        if (due.size() > 0 && gap) rsp_gaps++;
        else if (due.size() > 0) begin
          presented = due[$urandom_range(0, due.size() - 1)];
          presenting = 1;
        end
      end
      vif.mem_rsp_valid <= presenting;
      vif.mem_rsp <= presenting ? pending[presented].rsp : '0;
      if (hold_cycles > 0) hold_cycles--;
      if (ready_period > 0) begin
        ready_phase = ready_phase + 1 >= ready_period ? 0 : ready_phase + 1;
        vif.mem_req_ready <= ready_phase == 0;
      end else begin
        vif.mem_req_ready <= hold_cycles == 0 && $urandom_range(0, 99) >= stall_percent;
      end
      vif.mem_idle <= pending.size() == 0;
    end
  endtask
endclass

// Work-distributor model
class ksc_launch_driver;
  ksc_vif_t                  vif;
  mailbox #(ksc_launch_item) todo;
  mailbox #(ksc_launch_item) accepted;
  int unsigned               gap_max = 4;
  bit                        busy;
  bit                        verbose;
  int unsigned               accepted_count;

  // Per-partition queues, offered to whichever partition is ready
  bit                        spread;
  ksc_launch_item            queue[NumParts][$];
  bit                        paused[NumParts];
  int unsigned               accepted_in[NumParts];
  longint                    offered_cycles;
  longint                    refused_cycles;
  int                        last_group[NumParts] = '{default: -1};

  function new(ksc_vif_t vif);
    this.vif = vif;
    todo = new();
    accepted = new();
  endfunction

  function int unsigned queued(int part);
    return queue[part].size();
  endfunction

  // Take queued launches of a partition back, keeping the rest of a group already partly taken
  function void withdraw(int part, bit keep_started, ref ksc_launch_item removed[$]);
    for (int i = queue[part].size() - 1; i >= 0; i--) begin
      ksc_launch_item item = queue[part][i];
      if (keep_started && item.group >= 0 && item.group == last_group[part]) continue;
      removed.push_front(item);
      queue[part].delete(i);
    end
  endfunction

  task run();
    if (spread) run_spread();
    else run_serial();
  endtask

  task run_serial();
    ksc_launch_item item;
    vif.launch_valid <= 0;
    vif.launch <= '0;
    forever begin
      todo.get(item);
      busy = 1;
      repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      vif.launch <= item.launch;
      vif.launch_valid <= 1;
      // Drop the launch if a reset cuts the handshake
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
      end while (!vif.launch_ready[item.launch.part]);
      vif.launch_valid <= 0;
      if (vif.rst_n) begin
        accepted.put(item);
        accepted_count++;
        if (verbose) $display("[launch] cycle %0d: launch %0d accepted", ksc_clock::cycle,
                              item.launch.launch_id);
      end
      busy = 0;
    end
  endtask

  // Offer one launch a cycle from a ready partition, switching offers while none is taken
  task run_spread();
    ksc_launch_item item;
    int offer = -1;
    int gap = 0;
    vif.launch_valid <= 0;
    vif.launch <= '0;
    forever begin
      @(posedge vif.clk);
      while (todo.try_get(item) != 0) queue[item.launch.part].push_back(item);

      // Take the offer that the core accepted at this edge
      if (offer >= 0 && vif.rst_n && vif.launch_ready[offer]) begin
        item = queue[offer].pop_front();
        item.accepted = 1;
        item.accept_cycle = ksc_clock::cycle;
        last_group[offer] = item.group;
        accepted.put(item);
        accepted_count++;
        accepted_in[offer]++;
        gap = $urandom_range(0, gap_max);
        if (verbose) $display("[launch] cycle %0d: launch %0d accepted", ksc_clock::cycle,
                              item.launch.launch_id);
      end else if (offer >= 0) begin
        refused_cycles++;
      end

      // Pick a partition that shows ready and has work
      offer = -1;
      if (gap > 0) gap--;
      else if (vif.rst_n) begin
        int ready[$];
        for (int p = 0; p < NumParts; p++)
          if (!paused[p] && queue[p].size() > 0 && vif.launch_ready[p]) ready.push_back(p);
        if (ready.size() > 0) offer = ready[$urandom_range(0, ready.size() - 1)];
      end
      if (offer >= 0) offered_cycles++;
      vif.launch_valid <= offer >= 0;
      vif.launch <= offer >= 0 ? queue[offer][0].launch : '0;
      busy = 0;
      for (int p = 0; p < NumParts; p++) if (queue[p].size() > 0) busy = 1;
    end
  endtask
endclass

// APB4 requester
class ksc_apb_driver;
  ksc_vif_t    vif;
  int unsigned errors;
  semaphore    lock;

  function new(ksc_vif_t vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= 3'b001;
  endfunction

  // Run one transfer starting at the next clock edge
  task access(bit write, bit [11:0] addr, word_t wdata, bit [3:0] strb, bit [2:0] prot,
              output word_t rdata, output bit slverr);
    // Take turns, since two processes of one test may access the port at once
    lock.get(1);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strb : '0;
    vif.pprot <= prot;
    @(posedge vif.clk);
    vif.penable <= 1;
    do @(posedge vif.clk); while (!vif.pready);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    idle();
    lock.put(1);
  endtask

  task write(bit [11:0] addr, word_t data, bit expect_error = 0, bit [3:0] strb = 4'hF,
             bit [2:0] prot = 3'b001);
    word_t rdata;
    bit    slverr;
    access(1, addr, data, strb, prot, rdata, slverr);
    if (slverr !== expect_error) begin
      errors++;
      $error("APB write %03h = %08h: pslverr %b, expected %b", addr, data, slverr, expect_error);
    end
  endtask

  task read(bit [11:0] addr, output word_t data, input bit expect_error = 0);
    bit slverr;
    access(0, addr, '0, '0, 3'b001, data, slverr);
    if (slverr !== expect_error) begin
      errors++;
      $error("APB read %03h: pslverr %b, expected %b", addr, slverr, expect_error);
    end
  endtask

  task check(bit [11:0] addr, word_t expected, word_t mask = '1);
    word_t data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("APB read %03h = %08h, expected %08h under mask %08h", addr, data, expected, mask);
    end
  endtask
endclass

// Retire and completion monitor, which also drives done_ready_i
class ksc_core_monitor;
  ksc_vif_t            vif;
  mailbox #(ksc_event) events;
  int unsigned         done_stall_percent = 10;
  int unsigned         hold_cycles;
  int unsigned         hold_on_offer;
  longint              done_stalled;
  longint              longest_done_stall;
  longint              done_stall_run;
  longint              retires;
  longint              retires_of[TbSubCores];
  longint              lane_retires[NumRetire];
  longint              completions;
  int unsigned         errors;
  bit                  fault_reported[NumParts];

  function new(ksc_vif_t vif);
    this.vif = vif;
    events = new();
  endfunction

  task run();
    ksc_event item;
    longint   since_release = 0;
    int       window;
    vif.done_ready <= 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.done_ready <= 0;
        since_release = 0;
        continue;
      end

      // Count the window as the scheduler does, from the units' first cycle out of reset
      since_release++;
      window = since_release < 4 ? -1 : int'((since_release - 4) / 1024);

      // Pass on retires ahead of completions of the same cycle
      for (int s = 0; s < TbSubCores; s++)
        for (int l = 0; l < NumRetire; l++)
          if (vif.retire[s][l].valid === 1'b1) begin
            item = new();
            item.kind = EVENT_RETIRE;
            item.cycle = ksc_clock::cycle;
            item.window = window;
            item.subcore = s;
            item.lane = l;
            item.retire = vif.retire[s][l];
            events.put(item);
            retires++;
            retires_of[s]++;
            lane_retires[l]++;
          end
      if (vif.done_valid === 1'b1 && vif.done_ready === 1'b1) begin
        item = new();
        item.kind = EVENT_DONE;
        item.cycle = ksc_clock::cycle;
        item.done = vif.done;
        item.subcore = vif.done.subcore;
        events.put(item);
        completions++;
      end
      if (vif.done_valid === 1'b1 && vif.done_ready !== 1'b1) begin
        done_stalled++;
        done_stall_run++;
        if (done_stall_run > longest_done_stall) longest_done_stall = done_stall_run;
      end else begin
        done_stall_run = 0;
      end
      if (hold_on_offer > 0 && vif.done_valid === 1'b1 && hold_cycles == 0) begin
        hold_cycles = hold_on_offer;
        hold_on_offer = 0;
      end
      if (hold_cycles > 0) begin
        hold_cycles--;
        vif.done_ready <= 0;
      end else begin
        vif.done_ready <= $urandom_range(0, 99) >= done_stall_percent;
      end

      // Check that no partition reports a fault, since no test provokes one
      for (int p = 0; p < NumParts; p++)
        if (!fault_reported[p] && (vif.fault_status[p].halted !== 1'b0 ||
                                   vif.fault_status[p].fault !== FAULT_NONE ||
                                   vif.irq[p] !== 1'b0)) begin
          fault_reported[p] = 1;
          errors++;
          $error("partition %0d reports a fault: state %0d halted %b class %0d irq %b", p,
                 vif.fault_status[p].state, vif.fault_status[p].halted, vif.fault_status[p].fault,
                 vif.irq[p]);
        end
    end
  endtask
endclass
