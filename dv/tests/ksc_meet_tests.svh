// Tests of requests that meet

// Shared port watch and the count of meetings reached
class ksc_meet_test extends ksc_corner_test;
  int unsigned meets;
  int unsigned min_meets = 1;
  string       meet_what = "meetings";

  function new(string name, ksc_env env);
    super.new(name, env);
  endfunction

  // Watch the ports for the test's own checks, from the start of the stimulus
  virtual task watch();
  endtask

  virtual task run();
    fork
      watch();
    join_none
    super.run();
    $display("MEET test=%s %s=%0d required=%0d result=%s", name, meet_what, meets, min_meets,
             meets >= min_meets ? "REACHED" : "MISSED");
    if (meets < min_meets)
      env.sb.fail($sformatf("%0d %s reached, at least %0d required", meets, meet_what, min_meets));
  endtask
endclass

// Two threads of one store write one word, so the higher-numbered thread's value must be stored
class ksc_meet_store_word_test extends ksc_meet_test;
  localparam int Stores = 36;
  localparam word_t WordBase = 32'h1000;

  function new(ksc_env env);
    super.new("meet_store_word", env);
    meet_what = "stores_with_threads_on_one_word";
    min_meets = 100;
    env.memory.latency_max = 60;
    env.memory.stall_percent = 30;
  endfunction

  virtual task configure();
    env.enable(0);
    env.enable(1);
  endtask

  // Count the stores in which two or more threads write the word
  function int unsigned shared_threads(mask_t launch_mask, mask_t guard);
    return $countones(launch_mask & guard) >= 2;
  endfunction

  // Give the threads whose lane has bit b set, or clear when negated
  function mask_t lane_bit_mask(int b, bit negate);
    mask_t mask;
    for (int l = 0; l < WarpSize; l++) mask[l] = l[b] ^ negate;
    return mask;
  endfunction

  function ksc_kernel word_kernel(string name, mask_t launch_mask, int warp, output int unsigned shared);
    ksc_kernel k = start_kernel(name);
    shared = 0;
    void'(k.add(ksc_asm::s2r(12, SR_ARG)));
    void'(k.add(ksc_asm::ri(OP_IMUL, 4, RegLane, 32'h9E37_79B1)));
    void'(k.add(ksc_asm::iadd(4, 4, RegAcc)));
    void'(k.add(ksc_asm::mov(13, 32'h200 * warp)));
    void'(k.add(ksc_asm::mov(6, 0)));
    for (int n = 0; n < Stores; n++) begin
      word_t offset = WordBase + 4 * n;
      int b = n % 5;
      lane_bit(k, 1, b);
      case (n % 6)
        0: begin
          void'(k.add(ksc_asm::stg(12, offset, 4)));
          shared += shared_threads(launch_mask, '1);
        end
        1: begin
          void'(k.add(ksc_asm::guard(ksc_asm::stg(12, offset, 4), 1)));
          shared += shared_threads(launch_mask, lane_bit_mask(b, 0));
        end
        2: begin
          void'(k.add(ksc_asm::guard(ksc_asm::stg(12, offset, 4), 1, 1)));
          shared += shared_threads(launch_mask, lane_bit_mask(b, 1));
        end
        3: begin
          // Store twice to the word, so the second store must win as well as its top thread
          void'(k.add(ksc_asm::stg(12, offset, 4)));
          void'(k.add(ksc_asm::stg(12, offset, RegAcc)));
          shared += 2 * shared_threads(launch_mask, '1);
        end
        4: begin
          void'(k.add(ksc_asm::sts(13, 4 * n, 4)));
          void'(k.add(ksc_asm::lds(5, 13, 4 * n)));
          void'(k.add(ksc_asm::iadd(6, 6, 5)));
          shared += shared_threads(launch_mask, '1);
        end
        default: begin
          void'(k.add(ksc_asm::guard(ksc_asm::sts(13, 4 * n, 4), 1)));
          void'(k.add(ksc_asm::lds(5, 13, 4 * n)));
          void'(k.add(ksc_asm::iadd(6, 6, 5)));
          shared += shared_threads(launch_mask, lane_bit_mask(b, 0));
        end
      endcase

      // Read the word back in every thread
      if (n % 6 < 4) begin
        void'(k.add(ksc_asm::ldg(5, 12, offset)));
        void'(k.add(ksc_asm::iadd(6, 6, 5)));
      end
      void'(k.add(ksc_asm::iadd(4, 4, RegAcc)));
    end
    void'(k.add(ksc_asm::stg(RegOut, 32'h8000, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    mask_t masks[$] = '{'1, 32'h8000_0001, 32'h0000_FFFF, 32'hAAAA_AAAA, 32'h0000_0100,
                        32'h7FFF_FFFE, 32'h0F0F_00F0};
    ksc_launch_item item;
    for (int w = 0; w < 16; w++) begin
      int unsigned shared;
      mask_t mask = w < masks.size() ? masks[w] : mask_t'($urandom());
      int part = w % 2;
      ksc_kernel k;
      if (mask == '0) mask = 32'h1;
      k = word_kernel($sformatf("store_word_%0d", w), mask, w, shared);
      launch_warp(k, part, 16, mask, item);
      meets += shared;
    end
  endtask
endclass

// A store and a later load of one warp to one word: the store's request must leave first
class ksc_meet_store_load_test extends ksc_meet_test;
  localparam int Iterations = 48;
  localparam int Lines = 16;
  localparam word_t LoopBase = 32'h2000;

  int unsigned stores[int];
  int unsigned loads[int];
  int          store_tags[int][$];
  int          tag_line[int];
  word_t       slice[NumParts];
  int unsigned order_errors;

  function new(ksc_env env);
    super.new("meet_store_load", env);
    meet_what = "loads_sent_with_the_store_outstanding";
    min_meets = 40;
    env.memory.latency_min = 1;
    env.memory.latency_max = 80;
    env.memory.stall_percent = 40;
  endfunction

  virtual task configure();
    for (int p = 0; p < NumParts; p++) env.enable(p);
  endtask

  function int line_key(int part, bit [24:0] line);
    return part * (1 << 25) + int'(line);
  endfunction

  // Give the loop line of a request, or -1 outside the loop area of its partition's warp
  function int loop_line(mem_req_t req);
    word_t base = slice[req.part] + LoopBase;
    word_t addr = {req.line, 7'h0};
    if (req.shared || addr < base || addr >= base + 128 * Lines) return -1;
    return line_key(req.part, req.line);
  endfunction

  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;

      // Free the tag of a store answered
      if (env.vif.mem_rsp_valid === 1'b1 && env.vif.mem_rsp_ready === 1'b1 &&
          tag_line.exists(env.vif.mem_rsp.tag)) begin
        int tag = env.vif.mem_rsp.tag;
        int key = tag_line[tag];
        foreach (store_tags[key][i]) if (store_tags[key][i] == tag) begin
          store_tags[key].delete(i);
          break;
        end
        tag_line.delete(tag);
      end

      // Check each loop line sees store, load, store, load in the order of the program
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1) begin
        mem_req_t req = env.vif.mem_req;
        int key = loop_line(req);
        if (key >= 0) begin
          if (!stores.exists(key)) begin
            stores[key] = 0;
            loads[key] = 0;
          end
          if (req.write) begin
            if (stores[key] != loads[key]) begin
              order_errors++;
              env.sb.fail($sformatf("partition %0d line %07h: store sent with %0d stores and %0d loads sent before it",
                                    req.part, req.line, stores[key], loads[key]));
            end
            stores[key]++;
            store_tags[key].push_back(req.tag);
            tag_line[req.tag] = key;
          end else begin
            if (stores[key] != loads[key] + 1) begin
              order_errors++;
              env.sb.fail($sformatf("partition %0d line %07h: load sent with %0d stores and %0d loads sent before it",
                                    req.part, req.line, stores[key], loads[key]));
            end
            if (store_tags.exists(key) && store_tags[key].size() > 0) meets++;
            loads[key]++;
          end
        end
      end
    end
  endtask

  // Store a word, put 0 to 3 other instructions behind it and load the word back
  function ksc_kernel store_load_kernel(string name);
    ksc_kernel k = start_kernel(name);
    void'(k.add(ksc_asm::ri(OP_IMUL, 4, RegLane, 32'h0101_0101)));
    void'(k.add(ksc_asm::iadd(4, 4, RegAcc)));
    void'(k.add(ksc_asm::mov(6, 0)));
    void'(k.add(ksc_asm::mov(7, 0)));
    for (int n = 0; n < Iterations; n++) begin
      word_t offset = LoopBase + 128 * (n % Lines);
      void'(k.add(ksc_asm::stg(RegOut, offset, 4)));
      for (int i = 0; i < n % 4; i++) void'(k.add(ksc_asm::iaddi(7, 7, n + i)));
      void'(k.add(ksc_asm::ldg(5, RegOut, offset)));
      void'(k.add(ksc_asm::iadd(6, 6, 5)));
      void'(k.add(ksc_asm::iadd(4, 4, 5)));
      void'(k.add(ksc_asm::iaddi(4, 4, 32'h0003_0001)));
    end
    void'(k.add(ksc_asm::stg(RegOut, 32'h8000, 6)));
    void'(k.add(ksc_asm::stg(RegOut, 32'h8080, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;

    // One warp per partition at a time, so the order of issue is the order of the program
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NumParts; p++) begin
        ksc_kernel k = store_load_kernel($sformatf("store_load_r%0d_p%0d", round, p));
        mask_t mask = round == 1 ? mask_t'($urandom()) | 32'h1 : '1;
        launch_warp(k, p, 16, mask, item);
        slice[p] = item.launch.arg;
      end
      env.wait_done();
      stores.delete();
      loads.delete();
      $display("[test] %s: round %0d done at cycle %0d, %0d loads met their store in flight so far", name, round,
               ksc_clock::cycle, meets);
    end
    $display("[test] %s: %0d order errors on the request port", name, order_errors);
  endtask
endclass

// Four partitions load and store one global line at once, each on words of its own
class ksc_meet_part_line_test extends ksc_meet_test;
  localparam int Iterations = 40;
  localparam word_t SharedLines = 32'h3000_0000;

  typedef struct {
    int tag;
    int part;
  } outstanding_t;

  outstanding_t outstanding[int][$];
  int           tag_line[int];
  int unsigned  loads_met;
  int unsigned  stores_met;

  function new(ksc_env env);
    super.new("meet_part_line", env);
    meet_what = "requests_sent_while_another_partition_held_the_line";
    min_meets = 200;
    env.memory.latency_min = 1;
    env.memory.latency_max = 30;
    env.memory.stall_percent = 25;
  endfunction

  virtual task configure();
    for (int p = 0; p < NumParts; p++) env.enable(p);
  endtask

  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.mem_rsp_valid === 1'b1 && env.vif.mem_rsp_ready === 1'b1 &&
          tag_line.exists(env.vif.mem_rsp.tag)) begin
        int tag = env.vif.mem_rsp.tag;
        int line = tag_line[tag];
        foreach (outstanding[line][i]) if (outstanding[line][i].tag == tag) begin
          outstanding[line].delete(i);
          break;
        end
        tag_line.delete(tag);
      end

      // Note a request to a line that another partition's request still holds
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1 && !env.vif.mem_req.shared) begin
        mem_req_t req = env.vif.mem_req;
        word_t addr = {req.line, 7'h0};
        if (addr >= SharedLines && addr < SharedLines + 32'h400) begin
          int line = int'(req.line);
          bit met = 0;
          if (!outstanding.exists(line)) outstanding[line] = {};
          foreach (outstanding[line][i]) begin
            if (outstanding[line][i].part != req.part) met = 1;
            if (outstanding[line][i].tag == req.tag)
              env.sb.fail($sformatf("line %07h: tag %0d sent by partition %0d while still outstanding",
                                    req.line, req.tag, req.part));
          end
          if (met) begin
            meets++;
            if (req.write) stores_met++;
            else loads_met++;
          end
          outstanding[line].push_back('{req.tag, req.part});
          tag_line[req.tag] = line;
        end
      end
    end
  endtask

  // Lanes 8p to 8p + 7 store to and load from their own words of line `line`, then every lane of
  // the launch loads the line that no warp writes
  function ksc_kernel line_kernel(string name, int line);
    ksc_kernel k = start_kernel(name);
    void'(k.add(ksc_asm::shli(12, RegLane, 2)));
    void'(k.add(ksc_asm::iaddi(12, 12, SharedLines + 128 * line)));
    void'(k.add(ksc_asm::s2r(13, SR_PARTITION)));
    void'(k.add(ksc_asm::ri(OP_IMUL, 4, RegLane, 32'h0001_0003)));
    void'(k.add(ksc_asm::iadd(4, 4, 13)));
    void'(k.add(ksc_asm::mov(6, 0)));
    for (int n = 0; n < Iterations; n++) begin
      void'(k.add(ksc_asm::stg(12, 0, 4)));
      void'(k.add(ksc_asm::ldg(5, 12, 0)));
      void'(k.add(ksc_asm::ldg(7, 12, 32'h200)));
      void'(k.add(ksc_asm::iadd(6, 6, 5)));
      void'(k.add(ksc_asm::iadd(6, 6, 7)));
      void'(k.add(ksc_asm::iaddi(4, 4, 32'h0000_0100)));
    end
    void'(k.add(ksc_asm::stg(RegOut, 32'h8000, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;

    // Warp w of every partition works on line w, on the lanes of its partition
    for (int w = 0; w < 4; w++)
      for (int p = 0; p < NumParts; p++) begin
        ksc_kernel k = line_kernel($sformatf("line_w%0d_p%0d", w, p), w);
        launch_warp(k, p, 16, mask_t'(32'hFF) << (8 * p), item);
      end
    env.wait_done();
    $display("[test] %s: %0d loads and %0d stores sent while another partition held the line", name,
             loads_met, stores_met);
    if (loads_met == 0 || stores_met == 0)
      env.sb.fail($sformatf("loads %0d and stores %0d met another partition's request, both must",
                            loads_met, stores_met));
  endtask
endclass

// Completions of one partition leave in the order in which its warps finished
class ksc_meet_done_order_test extends ksc_meet_test;
  localparam int Parts = 2;
  localparam int WarpsPerPart = 40;

  longint      last_retire[int];
  longint      accepted_at[int];
  int          done_order[NumParts][$];
  int          done_order_in[NumParts][TbSubCores][$];
  int unsigned cross_meets;

  function new(ksc_env env);
    super.new("meet_done_order", env);
    meet_what = "completions_queued_behind_another_of_their_partition";
    min_meets = 20;
    env.monitor.done_stall_percent = 80;
  endfunction

  virtual task configure();
    for (int p = 0; p < Parts; p++) env.enable(p);
  endtask

  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1) last_retire[env.vif.retire[sc][l].launch_id] = ksc_clock::cycle;
      if (env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1) begin
        int id = env.vif.done.launch_id;
        done_order[env.vif.done.part].push_back(id);
        if (env.vif.done.subcore < TbSubCores)
          done_order_in[env.vif.done.part][env.vif.done.subcore].push_back(id);
        accepted_at[id] = ksc_clock::cycle;
      end
      if ($urandom_range(0, 99) == 0) env.monitor.hold_on_offer = $urandom_range(40, 200);
    end
  endtask

  // Check each partition's completions from each sub-core against the cycle of each warp's last
  // retire. The order between the sub-cores is free.
  function void check_order();
    for (int p = 0; p < Parts; p++)
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int i = 1; i < done_order_in[p][sc].size(); i++) begin
          int earlier = done_order_in[p][sc][i - 1];
          int later = done_order_in[p][sc][i];
          if (!last_retire.exists(earlier) || !last_retire.exists(later)) continue;
          if (last_retire[later] < last_retire[earlier])
            env.sb.fail($sformatf({"partition %0d sub-core %0d: launch %0d (last retire at cycle %0d) completed after ",
                                   "launch %0d (last retire at cycle %0d)"},
                                  p, sc, later, last_retire[later], earlier, last_retire[earlier]));
          if (last_retire[later] < accepted_at[earlier]) meets++;
        end

    // Count completions of the two partitions waiting at once, whose order is free
    for (int i = 0; i < done_order[0].size(); i++)
      for (int j = 0; j < done_order[1].size(); j++) begin
        int a = done_order[0][i];
        int b = done_order[1][j];
        if (!last_retire.exists(a) || !last_retire.exists(b)) continue;
        if (last_retire[b] < accepted_at[a] && last_retire[a] < accepted_at[b]) cross_meets++;
      end
    $display("[test] %s: %0d and %0d completions checked, %0d pairs of partitions 0 and 1 waited at once",
             name, done_order[0].size(), done_order[1].size(), cross_meets);
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    for (int n = 0; n < WarpsPerPart; n++)
      for (int p = 0; p < Parts; p++) begin
        ksc_kernel k = build($sformatf("order_p%0d_%0d", p, n), SHAPE_ALU, 16, $urandom_range(20, 160), 1, p);
        launch_kernel(k, p, 16, 0, item);
      end
    env.wait_done();
    check_order();
  endtask
endclass

// A slot is taken again only after its completion is accepted and the old warp's fetches are answered
class ksc_meet_slot_relaunch_test extends ksc_meet_test;
  localparam int Warps = 14;
  localparam int Part = 3;
  localparam word_t CodeBase = 32'h0800_0000;
  localparam word_t CodeStep = 32'h0004_0000;

  int          fetch_kernel[int];
  longint      first_fetch[int];
  longint      first_retire[int];
  longint      done_accepted[int];
  longint      launch_accepted[int];
  int          kernel_of_launch[int];
  int          launch_of_kernel[int];
  bit          fetching_at_last_retire[int];
  int unsigned queued_meets;
  int unsigned fetch_meets;
  int unsigned fetching_at_done;

  function new(ksc_env env);
    super.new("meet_slot_relaunch", env);
    meet_what = "relaunches_behind_a_held_completion_and_an_outstanding_fetch";
    min_meets = 3;
    env.icache.latency_min = 1;
    env.icache.latency_max = 150;
    env.monitor.done_stall_percent = 40;
  endfunction

  // Give partition 3 slot 31 of sub-core 0 alone
  virtual task configure();
    bit [1:0] owner[NumSlots];
    for (int s = 0; s < NumSlots; s++) owner[s] = s == 31 ? 2'd3 : s >= 16 ? 2'd2 : 2'(s / 8);
    env.set_subcore_slot_owners(0, owner);
    owner[31] = 2'd2;
    for (int sc = 1; sc < TbSubCores; sc++) env.set_subcore_slot_owners(sc, owner);
    env.enable(Part);
  endtask

  function int kernel_index(word_t addr);
    if (addr < CodeBase) return -1;
    return int'((addr - CodeBase) / CodeStep);
  endfunction

  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;

      // Retire fetch tags as their responses are taken, keyed by port and tag
      for (int sc = 0; sc < TbSubCores; sc++)
        if (env.vif.icache_rsp_valid[sc] === 1'b1 && env.vif.icache_rsp_ready[sc] === 1'b1)
          fetch_kernel.delete(NumFetchTags * sc + env.vif.icache_rsp[sc].tag);

      // Check the first fetch of a warp finds no fetch of another warp outstanding on its port
      for (int sc = 0; sc < TbSubCores; sc++)
        if (env.vif.icache_req_valid[sc] === 1'b1 && env.vif.icache_req_ready[sc] === 1'b1) begin
          int k = kernel_index(env.vif.icache_req[sc].addr);
          if (!first_fetch.exists(k)) begin
            first_fetch[k] = ksc_clock::cycle;
            foreach (fetch_kernel[key])
              if (key / NumFetchTags == sc && fetch_kernel[key] != k)
                env.sb.fail($sformatf("cycle %0d: first fetch of kernel %0d with fetch tag %0d of sub-core %0d of kernel %0d outstanding",
                                      ksc_clock::cycle, k, key % NumFetchTags, sc, fetch_kernel[key]));
          end
          fetch_kernel[NumFetchTags * sc + env.vif.icache_req[sc].tag] = k;
        end

      // Note whether a fetch of the warp is outstanding at each retire, so the last one counts
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1) begin
            int id = env.vif.retire[sc][l].launch_id;
            int k = kernel_of_launch.exists(id) ? kernel_of_launch[id] : -1;
            if (!first_retire.exists(id)) first_retire[id] = ksc_clock::cycle;
            fetching_at_last_retire[id] = 0;
            foreach (fetch_kernel[key]) if (fetch_kernel[key] == k) fetching_at_last_retire[id] = 1;
          end
      if (env.vif.launch_valid === 1'b1 && env.vif.launch_ready[env.vif.launch.part] === 1'b1)
        launch_accepted[env.vif.launch.launch_id] = ksc_clock::cycle;

      // Count a completion that waits with the next warp queued or its fetches outstanding
      if (env.vif.done_valid === 1'b1 && env.vif.done_ready === 1'b1) begin
        int id = env.vif.done.launch_id;
        int k = kernel_of_launch.exists(id) ? kernel_of_launch[id] : -1;
        done_accepted[id] = ksc_clock::cycle;
        foreach (fetch_kernel[key]) if (fetch_kernel[key] == k) begin
          fetching_at_done++;
          break;
        end
      end
      if (env.vif.done_valid === 1'b1 && $urandom_range(0, 3) == 0 && env.monitor.hold_cycles == 0)
        env.monitor.hold_on_offer = $urandom_range(1, 60);
    end
  endtask

  // Branch over lines of filler to the exit, or trap on a misaligned load ahead of more code, so
  // fetches of the lines behind can still be outstanding when the warp completes
  function ksc_kernel slot_kernel(string name, int length, bit trap);
    ksc_kernel k = start_kernel(name);
    int skip;
    for (int n = 0; n < length; n++) work(k);
    store_results(k);
    if (trap) begin
      // A misaligned load traps in the memory pipe, while fetch goes on along the straight code
      void'(k.add(ksc_asm::ldg(RegTemp, RegOut, 2)));
      repeat (40) work(k);
    end else begin
      skip = k.add(ksc_asm::bra(0));
      repeat (32) void'(k.add(ksc_asm::nop()));
      k.patch(skip, k.here());
    end
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  virtual task stimulus();
    ksc_launch_item item;
    for (int w = 0; w < Warps; w++) begin
      int index = kernels_built;
      ksc_kernel k = slot_kernel($sformatf("slot_%0d", w), $urandom_range(2, 30), w % 3 == 1);
      launch_warp(k, Part, 16, '1, item);
      kernel_of_launch[item.launch.launch_id] = index;
      launch_of_kernel[index] = item.launch.launch_id;
    end
    env.wait_done();
    check_relaunches();
  endtask

  // Check every warp in slot 31 starts after the completion of the warp before it
  function void check_relaunches();
    int ids[$];
    foreach (launch_of_kernel[k]) ids.push_back(launch_of_kernel[k]);
    for (int i = 1; i < ids.size(); i++) begin
      int earlier = ids[i - 1];
      int later = ids[i];
      int k = kernel_of_launch[later];
      if (!done_accepted.exists(earlier) || !first_retire.exists(later) || !first_fetch.exists(k)) begin
        env.sb.fail($sformatf("launch %0d or %0d left no completion, retire or fetch", earlier, later));
        continue;
      end
      if (first_fetch[k] <= done_accepted[earlier])
        env.sb.fail($sformatf("launch %0d fetched at cycle %0d, launch %0d in its slot completed at %0d",
                              later, first_fetch[k], earlier, done_accepted[earlier]));
      if (first_retire[later] <= done_accepted[earlier])
        env.sb.fail($sformatf("launch %0d retired at cycle %0d, launch %0d in its slot completed at %0d",
                              later, first_retire[later], earlier, done_accepted[earlier]));
      if (launch_accepted.exists(later) && launch_accepted[later] < done_accepted[earlier]) queued_meets++;
      if (fetching_at_last_retire.exists(earlier) && fetching_at_last_retire[earlier]) begin
        fetch_meets++;
        $display("[test] %s: launch %0d ended %s with a fetch outstanding at its last retire", name, earlier,
                 rsb.final_status[earlier].name());
      end
    end
    $display({"[test] %s: %0d relaunches queued behind a held completion, %0d warps with a fetch ",
              "outstanding at their last retire, %0d at their completion"},
             name, queued_meets, fetch_meets, fetching_at_done);
    if (queued_meets == 0 || fetch_meets == 0)
      env.sb.fail("no relaunch was queued behind a completion, or no warp ended with a fetch outstanding");
    meets = queued_meets < fetch_meets ? queued_meets : fetch_meets;
  endfunction
endclass

// Two injections on one word, back to back, must take effect in the order of their writes
class ksc_meet_inject_pair_test extends ksc_meet_test;
  localparam int Part = 3;
  localparam int Gaps = 4;

  int unsigned refusals;
  int unsigned trials;

  function new(ksc_env env);
    super.new("meet_inject_pair", env);
    meet_what = "injection_pairs_on_one_word";
    min_meets = 2 * Gaps;
    expect_faults(Part);
  endfunction

  virtual task configure();
    env.apb.write(RegScrubInterval, 0);
    env.apb.write(part_reg(Part, PartCtrl), CtrlIrqEnable);
    env.enable(Part);
    for (int p = 0; p < 3; p++) watch_part[p] = 1;
    env.enable(0);
  endtask

  // Write an injection, retrying a refusal, and give the cycle of the accepted access phase
  task inject(word_t value, output longint access);
    word_t unused_data;
    bit refused;
    do begin
      env.apb.access(1, RegInjectRf, value, 4'hF, 3'b001, unused_data, refused);
      if (refused) refusals++;
    end while (refused);
    access = ksc_clock::cycle;
  endtask

  // Wait for the class of a partition on fault_status_o, and give the cycles from `from`, or -1
  task wait_class(fault_class_e cls, longint from, int limit, output int cycles);
    cycles = -1;
    while (ksc_clock::cycle - from <= limit) begin
      if (env.vif.fault_status[Part].fault === cls) begin
        cycles = ksc_clock::cycle - from;
        return;
      end
      @(posedge env.vif.clk);
    end
  endtask

  task recover();
    int waited;
    wait_state(Part, PART_HALTED, 2000, waited);
    env.apb.write(part_reg(Part, PartFault), FaultClearAll);
    wait_state(Part, PART_DISABLED, 200, waited);
    env.enable(Part);
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);
  endtask

  // Drain the partition, which holds no warp, and enable it again, so its region is cleared
  task restart();
    int waited;
    env.apb.write(part_reg(Part, PartCmd), CmdDrain);
    wait_state(Part, PART_DISABLED, 500, waited);
    env.enable(Part);
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    word_t corrected;
    int cycles;
    longint first;
    longint second;
    longint third;

    // Run clean work on partition 0 meanwhile
    launch_shape(0, SHAPE_ALU, 16, 600, 2);

    // Wait for the region clear after the enable, during which a verify report goes to UNOWNED only
    while (env.vif.launch_ready[Part] !== 1'b1) @(posedge env.vif.clk);
    for (int gap = 0; gap < Gaps; gap++) begin
      int bank = gap;
      int row = 96 + 2 * gap;
      int word = 5 + 7 * gap;

      // An unverified flip, then a verified flip of another bit of the word: the verify read must
      // find both and halt the partition
      env.apb.write(part_reg(Part, PartEccCorrected), '1);
      inject(inject_rf(bank, row, word, 3, 0, 0, 0), first);
      repeat (gap) @(posedge env.vif.clk);
      inject(inject_rf(bank, row, word, 17, 0, 0, 1), second);
      trials++;
      if (second - first <= 8) meets++;
      wait_class(FAULT_ECC_DOUBLE, second, FaultLimit, cycles);
      $display("[test] %s: gap %0d, unverified then verified flip %0d cycles apart, ecc_double after %0d cycles",
               name, gap, second - first, cycles);
      if (cycles >= 0) begin
        recover();
      end else begin
        repeat (40) @(posedge env.vif.clk);
        env.apb.read(part_reg(Part, PartEccCorrected), corrected);
        env.sb.fail($sformatf({"gap %0d: no ecc_double within %0d cycles of the verified second flip, ",
                               "class %s 40 cycles later, %0d corrections counted"},
                              gap, FaultLimit, env.vif.fault_status[Part].fault.name(), corrected[15:0]));

        // Flip the second bit back with verify: one error left means the second flip took effect
        // and only its verify read was lost, two mean the flip itself was lost
        inject(inject_rf(bank, row, word, 17, 0, 0, 1), third);
        repeat (40) @(posedge env.vif.clk);
        env.apb.read(part_reg(Part, PartEccCorrected), corrected);
        $display("[test] %s: gap %0d, second bit flipped back with verify: class %s, %0d corrections counted",
                 name, gap, env.vif.fault_status[Part].fault.name(), corrected[15:0]);

        // Flip the first bit back with verify: a clean word means both flips had taken effect
        if (env.vif.fault_status[Part].fault === FAULT_NONE) begin
          inject(inject_rf(bank, row, word, 3, 0, 0, 1), third);
          repeat (40) @(posedge env.vif.clk);
          env.apb.read(part_reg(Part, PartEccCorrected), corrected);
          $display("[test] %s: gap %0d, first bit flipped back with verify: class %s, %0d corrections counted",
                   name, gap, env.vif.fault_status[Part].fault.name(), corrected[15:0]);
        end
        if (env.vif.fault_status[Part].fault === FAULT_ECC_DOUBLE) recover();
        else restart();
      end

      // A verified flip, then an unverified one, then a verified flip of the second bit again: each
      // verify read must find one error and count it, and no double error may show
      env.apb.write(part_reg(Part, PartEccCorrected), '1);
      inject(inject_rf(bank, row + 1, word, 9, 0, 0, 1), first);
      repeat (gap) @(posedge env.vif.clk);
      inject(inject_rf(bank, row + 1, word, 30, 0, 0, 0), second);
      repeat (gap) @(posedge env.vif.clk);
      inject(inject_rf(bank, row + 1, word, 30, 0, 0, 1), third);
      trials++;
      if (third - first <= 12) meets++;
      repeat (40) @(posedge env.vif.clk);
      env.apb.read(part_reg(Part, PartEccCorrected), corrected);
      $display("[test] %s: gap %0d, verified, unverified and verified flips over %0d cycles, %0d corrections counted, class %s",
               name, gap, third - first, corrected[15:0], env.vif.fault_status[Part].fault.name());
      if (env.vif.fault_status[Part].fault !== FAULT_NONE || corrected[15:0] != 2)
        env.sb.fail($sformatf("gap %0d: class %s and %0d corrections after three flips, expected none and 2",
                              gap, env.vif.fault_status[Part].fault.name(), corrected[15:0]));

      // Flip the first bit back, so the row is clean for the next round
      inject(inject_rf(bank, row + 1, word, 9, 0, 0, 0), first);
      if (env.vif.fault_status[Part].fault !== FAULT_NONE) recover();
    end
    $display("[test] %s: %0d trials, %0d writes refused as busy and written again", name, trials,
             refusals);
  endtask
endclass

// A kill meets a memory response released a few cycles before or after its access phase
class ksc_meet_kill_response_test extends ksc_meet_test;
  localparam int Part = 1;
  localparam int Rounds = 12;
  localparam int FirstOffset = -6;
  localparam int LoadSeq = 7;
  localparam int unsigned Held = 1_000_000_000;

  longint      edges;
  longint      kill_access;
  longint      rsp_taken[int];
  int          tag_line[int];
  trap_cause_e load_cause[int];
  int unsigned killed_after;

  function new(ksc_env env);
    super.new("meet_kill_response", env);
    meet_what = "responses_taken_1_to_4_edges_after_the_kill";
    min_meets = 4;
    env.memory.latency_min = Held;
    env.memory.latency_max = Held;
    env.memory.stall_percent = 0;
  endfunction

  virtual task configure();
    env.enable(0);
    env.enable(Part);
    watch_part[0] = 1;
    watch_part[Part] = 1;
  endtask

  // Count edges here, so the kill, the requests and the responses are placed on one count
  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      edges++;
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.psel === 1'b1 && env.vif.penable === 1'b1 && env.vif.pready === 1'b1 &&
          env.vif.pwrite === 1'b1 && env.vif.paddr == part_reg(Part, PartCmd))
        kill_access = edges;
      if (env.vif.mem_rsp_valid === 1'b1 && env.vif.mem_rsp_ready === 1'b1)
        rsp_taken[env.vif.mem_rsp.tag] = edges;
      if (env.vif.mem_req_valid === 1'b1 && env.vif.mem_req_ready === 1'b1 &&
          env.vif.mem_req.part == Part)
        tag_line[env.vif.mem_req.tag] = env.vif.mem_req.line;
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (env.vif.retire[sc][l].valid === 1'b1 && env.vif.retire[sc][l].part == Part &&
              env.vif.retire[sc][l].seq == LoadSeq)
            load_cause[env.vif.retire[sc][l].launch_id] = env.vif.retire[sc][l].cause;
    end
  endtask

  // One load of one line, then instructions that read its destination. No store, since the warp
  // may be killed
  function ksc_kernel load_kernel(string name);
    ksc_kernel k = start_kernel(name);
    void'(k.add(ksc_asm::ldg(5, RegOut, 0)));
    void'(k.add(ksc_asm::iadd(6, 5, RegAcc)));
    void'(k.add(ksc_asm::iadd(6, 6, 5)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  // Store R5 and R6 before anything writes them, so load data of a killed warp would show
  function ksc_kernel probe_kernel(string name);
    ksc_kernel k = start_kernel(name);
    void'(k.add(ksc_asm::stg(RegOut, 0, 5)));
    void'(k.add(ksc_asm::stg(RegOut, 128, 6)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  task release_all(int spread = 6);
    @(negedge env.vif.clk);
    foreach (env.memory.pending[i]) env.memory.pending[i].due = ksc_clock::cycle + $urandom_range(0, spread);
  endtask

  // Give the edge, counted from the kill's access phase, at which the load of a launch was answered
  function bit answered(ksc_launch_item item, output int taken);
    foreach (tag_line[tag])
      if (tag_line[tag] == int'(item.launch.arg >> 7) && rsp_taken.exists(tag)) begin
        taken = int'(rsp_taken[tag] - kill_access);
        return 1;
      end
    return 0;
  endfunction

  task kill_round(int offset);
    ksc_launch_item items[$];
    ksc_launch_item item;
    done_status_e ended[$] = '{DONE_KILLED, DONE_OK};
    int tag = -1;
    int waited;
    longint start;
    longint base;
    bit written;

    // Start two warps, each with one load held by the memory
    tag_line.delete();
    rsp_taken.delete();
    load_cause.delete();
    for (int w = 0; w < 2; w++) begin
      ksc_kernel k = load_kernel($sformatf("kill_load_%0d_%0d", offset, w));
      item = env.make_launch(k, Part, 16, '1, OutBase + 32'h0001_0000 * kernels_built);
      rsb.lossy[item.launch.launch_id] = 1;
      rsb.launched_by_part[Part]++;
      env.launch(item);
      items.push_back(item);
    end
    start = ksc_clock::cycle;
    while (env.memory.part_outstanding[Part] < 2 && ksc_clock::cycle - start < 5000) @(posedge env.vif.clk);
    if (env.memory.part_outstanding[Part] < 2) begin
      env.sb.fail($sformatf("offset %0d: %0d loads of partition %0d held, expected 2", offset,
                            env.memory.part_outstanding[Part], Part));
      return;
    end
    repeat (20) @(posedge env.vif.clk);
    foreach (env.memory.pending[i])
      if (env.memory.tag_part.exists(env.memory.pending[i].rsp.tag) &&
          env.memory.tag_part[env.memory.pending[i].rsp.tag] == Part)
        tag = env.memory.pending[i].rsp.tag;

    // The access phase of the write comes two edges after it starts. Present the response from the
    // edge before the one `offset` edges after the access phase, so it is taken there
    base = edges + 10;
    written = 0;
    fork
      begin
        while (edges < base) @(posedge env.vif.clk);
        env.apb.write(part_reg(Part, PartCmd), CmdKill);
        written = 1;
      end
      begin
        while (edges < base + offset) @(posedge env.vif.clk);
        @(negedge env.vif.clk);
        foreach (env.memory.pending[i]) if (env.memory.pending[i].rsp.tag == tag) env.memory.pending[i].due = 0;
      end
    join
    wait (written);
    repeat (30) @(posedge env.vif.clk);
    release_all();
    wait_state(Part, PART_DISABLED, 3000, waited);
    while (rsb.done_by_part[Part] < rsb.launched_by_part[Part]) @(posedge env.vif.clk);
    check_completions(Part, ended, "kill");

    // Check every load answered after the kill's access phase retired killed
    foreach (items[i]) begin
      int id = items[i].launch.launch_id;
      int taken;
      string cause = load_cause.exists(id) ? load_cause[id].name() : "never";
      if (!answered(items[i], taken)) begin
        env.sb.fail($sformatf("offset %0d: the load of launch %0d was never answered", offset, id));
        continue;
      end
      $display("[test] %s: offset %0d, launch %0d: response taken %0d edges after the kill's access phase, load retired %s, completed %s",
               name, offset, id, taken, cause, rsb.final_status[id].name());
      if (taken >= 1 && taken <= 4) meets++;
      if (taken < 1) continue;
      if (!load_cause.exists(id) || load_cause[id] != TRAP_KILLED)
        env.sb.fail($sformatf("offset %0d: load of launch %0d answered %0d edges after the kill retired %s, expected TRAP_KILLED",
                              offset, id, taken, cause));
      else killed_after++;
      if (rsb.final_status[id] != DONE_KILLED)
        env.sb.fail($sformatf("offset %0d: launch %0d completed %s, expected DONE_KILLED", offset, id,
                              rsb.final_status[id].name()));
    end

    // Run a warp in the same slots that reads R5 and R6 first, which the enable's clear must leave zero
    env.enable(Part);
    launch_warp(probe_kernel($sformatf("probe_%0d", offset)), Part, 16, '1, item);
    while (rsb.done_by_part[Part] < rsb.launched_by_part[Part]) begin
      @(posedge env.vif.clk);
      if (env.memory.pending.size() > 0) release_all(20);
    end
  endtask

  virtual task stimulus();
    for (int round = 0; round < Rounds; round++) kill_round(FirstOffset + round);
    env.memory.latency_min = 1;
    env.memory.latency_max = 20;
    release_all();
    $display("[test] %s: %0d loads retired killed with their response taken after the kill", name,
             killed_after);
  endtask
endclass

// A scrub write-back meets a load write to the row that the scrubber has just read
class ksc_meet_scrub_write_test extends ksc_meet_test;
  localparam int Trials = 28;
  localparam int FirstOffset = -14;
  localparam int Reg = 5;
  localparam int Word = 3;
  localparam int unsigned Held = 1_000_000_000;

  int     slot = -1;
  int     slot_subcore = -1;
  int     counted[Trials];
  longint period;
  longint last_scrub;

  function new(ksc_env env);
    super.new("meet_scrub_write", env);
    meet_what = "load_writes_at_most_3_offsets_after_the_first_one_the_scrubber_beat";
    min_meets = 3;
    env.memory.latency_min = Held;
    env.memory.latency_max = Held;
    env.memory.stall_percent = 0;
    env.watchdog_cycles = 400_000;
  endfunction

  virtual task configure();
    env.apb.write(RegScrubInterval, 16);
    env.set_region(0, 0, 1);
    env.enable(0);
    watch_part[0] = 1;
    while (env.vif.launch_ready[0] !== 1'b1) @(posedge env.vif.clk);
  endtask

  virtual task watch();
    forever begin
      @(posedge env.vif.clk);
      for (int sc = 0; sc < TbSubCores; sc++)
        for (int l = 0; l < NumRetire; l++)
          if (slot < 0 && env.vif.rst_n === 1'b1 && env.vif.retire[sc][l].valid === 1'b1) begin
            slot = env.vif.retire[sc][l].slot;
            slot_subcore = sc;
          end
    end
  endtask

  // Load a new line into R5 in each trial and read R5 right after the load and again later. Eight
  // registers, so the warp's rows are rows 0 and 1 of the one-block region
  function ksc_kernel scrub_kernel(string name);
    ksc_kernel k = new(name, 32'h0900_0000);
    void'(k.add(ksc_asm::s2r(1, SR_LANE)));
    void'(k.add(ksc_asm::shli(2, 1, 2)));
    void'(k.add(ksc_asm::s2r(4, SR_ARG)));
    void'(k.add(ksc_asm::iadd(2, 2, 4)));
    void'(k.add(ksc_asm::mov(6, 0)));
    void'(k.add(ksc_asm::mov(7, 0)));
    for (int n = 0; n < Trials + 1; n++) begin
      void'(k.add(ksc_asm::ldg(Reg, 2, 128 * n)));
      void'(k.add(ksc_asm::iadd(6, 6, Reg)));
      for (int i = 0; i < 8; i++) void'(k.add(ksc_asm::iaddi(3, 1, n + i)));
      void'(k.add(ksc_asm::iadd(7, 7, Reg)));
    end
    void'(k.add(ksc_asm::stg(2, 32'h8000, 6)));
    void'(k.add(ksc_asm::stg(2, 32'h8080, 7)));
    void'(k.add(ksc_asm::exit_warp()));
    return k;
  endfunction

  function int bank();
    return (Reg + slot) % NumBanks;
  endfunction

  task read_corrected(output int count);
    word_t data;
    env.apb.read(part_reg(0, PartEccCorrected), data);
    count = data[15:0];
  endtask

  task wait_until(longint at);
    while (ksc_clock::cycle < at) @(posedge env.vif.clk);
  endtask

  task wait_gate();
    while (env.memory.pending.size() != 1) @(posedge env.vif.clk);
  endtask

  // Flip a bit of the register's row and poll ECC_CORRECTED until the scrubber counts it
  task find_scrub(output longint at);
    int count;
    env.apb.write(part_reg(0, PartEccCorrected), '1);
    write_inject(inject_rf(bank(), 1, Word, 7, 0, 0, 0, slot_subcore));
    do read_corrected(count); while (count == 0 && ksc_clock::cycle < last_scrub + 6000);
    at = ksc_clock::cycle;
    if (count == 0) env.sb.fail("the scrubber never counted the flipped bit");
  endtask

  virtual task stimulus();
    ksc_launch_item item;
    longint first;
    longint second;
    int boundary = Trials;

    launch_warp(scrub_kernel("scrub_write"), 0, 8, '1, item);
    while (slot < 0) @(posedge env.vif.clk);
    wait_gate();

    // Time two scrub passes over the row while the warp waits on its first load
    last_scrub = ksc_clock::cycle;
    find_scrub(first);
    last_scrub = first;
    find_scrub(second);
    period = second - first;
    $display("[test] %s: sub-core %0d slot %0d, R%0d in bank %0d row 1, scrub counted at cycles %0d and %0d, period %0d",
             name, slot_subcore, slot, Reg, bank(), first, second, period);
    if (period < 128 || period > 4096) begin
      env.sb.fail($sformatf("scrub period %0d cycles out of range", period));
      return;
    end

    // Release each load so its response is taken `offset` edges from the predicted scrub count
    for (int t = 0; t < Trials; t++) begin
      int offset = FirstOffset + t;
      longint target = second;
      int count;
      while (target < ksc_clock::cycle + 120) target += period;
      wait_until(target - 100);
      env.apb.write(part_reg(0, PartEccCorrected), '1);
      wait_until(target - 60);
      write_inject(inject_rf(bank(), 1, Word, 7, 0, 0, 0, slot_subcore));
      wait_until(target + offset - 1);
      @(negedge env.vif.clk);
      foreach (env.memory.pending[i]) env.memory.pending[i].due = 0;
      wait_until(target + 80);
      read_corrected(count);
      counted[t] = count;
      if (count != 0 && boundary == Trials) boundary = t;
      if (count != 0 && t <= boundary + 3) meets++;
      $display("[test] %s: trial %0d, load answered %0d cycles from the predicted scrub count, %0d corrections counted",
               name, t, offset, count);
      if (t < Trials - 1) wait_gate();
    end
    env.memory.latency_min = 1;
    env.memory.latency_max = 20;
    @(negedge env.vif.clk);
    foreach (env.memory.pending[i]) env.memory.pending[i].due = ksc_clock::cycle + 5;

    // Check the sweep crossed from the load writing first to the scrubber reading first
    if (counted[0] != 0 || counted[Trials - 1] == 0)
      env.sb.fail($sformatf("the sweep did not cross the scrub read: %0d corrections first, %0d last",
                            counted[0], counted[Trials - 1]));
    $display("[test] %s: first offset at which the scrubber found the error %0d", name,
             FirstOffset + boundary);
  endtask
endclass

// Build a test of this file by name, or return null
function automatic ksc_test meet_test(string name, ksc_env env);
  case (name)
    "meet_store_word": begin
      automatic ksc_meet_store_word_test t = new(env);
      return t;
    end
    "meet_store_load": begin
      automatic ksc_meet_store_load_test t = new(env);
      return t;
    end
    "meet_part_line": begin
      automatic ksc_meet_part_line_test t = new(env);
      return t;
    end
    "meet_done_order": begin
      automatic ksc_meet_done_order_test t = new(env);
      return t;
    end
    "meet_slot_relaunch": begin
      automatic ksc_meet_slot_relaunch_test t = new(env);
      return t;
    end
    "meet_inject_pair": begin
      automatic ksc_meet_inject_pair_test t = new(env);
      return t;
    end
    "meet_scrub_write": begin
      automatic ksc_meet_scrub_write_test t = new(env);
      return t;
    end
    "meet_kill_response": begin
      automatic ksc_meet_kill_response_test t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
