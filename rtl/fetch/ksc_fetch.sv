// Fetch and instruction buffer

module ksc_fetch
  import ksc_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    output logic                                     icache_req_valid_o,
    output icache_req_t                              icache_req_o,
    input  logic                                     icache_req_ready_i,
    input  logic                                     icache_rsp_valid_i,
    input  icache_rsp_t                              icache_rsp_i,
    output logic                                     icache_rsp_ready_o,
    input  logic                                     icache_idle_i,
    input  warp_init_t                               warp_init_i,
    input  slot_info_t  [NumSlots-1:0]               slot_info_i,
    input  logic        [NumSlots-1:0]               warp_ready_i,
    input  rank_t                                    rank_i,
    input  logic        [NumSlots-1:0][NumSlots-1:0] age_older_i,
    input  issue_t                                   issue_i,
    input  ctrl_done_t                               ctrl_done_i,
    input  logic        [NumParts-1:0]               part_flush_i,
    output logic        [NumSlots-1:0]               head_valid_o,
    output dec_t        [NumSlots-1:0]               head_o,
    output dec_t        [NumSlots-1:0]               head_next_o,
    output dec_t        [NumSlots-1:0]               head_after_pop_o,
    output logic        [NumSlots-1:0]               fetch_busy_o,
    output logic        [NumParts-1:0]               part_busy_o
);

  import ksc_isa_pkg::InstW;
  import ksc_isa_pkg::InstBytes;

  `include "ksc_assert.svh"

  localparam int unsigned LineOffW = $clog2(FetchBytes);
  localparam int unsigned LineNumW = PcW - LineOffW;
  localparam int unsigned UpperBit = $clog2(InstBytes);
  localparam int unsigned KeyW = PartW + 1;

  typedef logic [LineNumW-1:0] line_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [FetchTagW-1:0] tag_t;

  // Owner of a fetch tag
  typedef struct packed {
    slot_t          slot;
    part_t          part;
    epoch_t         epoch;
    logic [PcW-1:0] pc;
  } tag_rec_t;

  // Reset recovery
  logic                idle_seen_q;
  logic                rsp_ready_q;
  logic [NumParts-1:0] part_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q  <= 1'b0;
      rsp_ready_q  <= 1'b0;
      part_flush_q <= '0;
    end else begin
      idle_seen_q  <= idle_seen_q || icache_idle_i;
      rsp_ready_q  <= 1'b1;
      part_flush_q <= part_flush_i;
    end
  end

  assign icache_rsp_ready_o = rsp_ready_q;

  // Per-warp state
  logic        [    NumSlots-1:0][      PcW-1:0] fetch_pc_q;
  logic        [    NumSlots-1:0][      PcW-1:0] fetch_pc_d;
  epoch_t      [    NumSlots-1:0]                epoch_q;
  epoch_t      [    NumSlots-1:0]                epoch_d;
  logic        [    NumSlots-1:0]                pending_q;
  logic        [    NumSlots-1:0]                pending_d;
  logic        [    NumSlots-1:0]                ctrl_wait_q;
  logic        [    NumSlots-1:0]                ctrl_wait_d;
  dec_t        [    NumSlots-1:0][IbufDepth-1:0] buf_q;
  dec_t        [    NumSlots-1:0][IbufDepth-1:0] buf_d;
  logic        [    NumSlots-1:0][IbufDepth-1:0] buf_valid_q;
  logic        [    NumSlots-1:0][IbufDepth-1:0] buf_valid_d;

  // Tag state
  logic        [NumFetchTags-1:0]                tag_busy_q;
  logic        [NumFetchTags-1:0]                tag_busy_d;
  tag_rec_t    [NumFetchTags-1:0]                tag_rec_q;
  tag_rec_t    [NumFetchTags-1:0]                tag_rec_d;

  // Request register
  logic                                          req_valid_q;
  logic                                          req_valid_d;
  tag_t                                          req_tag_q;
  tag_t                                          req_tag_d;
  tag_rec_t                                      req_rec_q;
  tag_rec_t                                      req_rec_d;

  // Response register
  icache_rsp_t                                   rsp_q;

  // ------------------------------------------------------------------
  // Fetch arbiter
  // ------------------------------------------------------------------

  logic        [    NumParts-1:0][     KeyW-1:0] part_key;
  logic        [    NumSlots-1:0][     KeyW-1:0] warp_key_q;
  logic        [    NumSlots-1:0]                warp_flushed;
  logic        [    NumSlots-1:0]                want_q;
  logic        [    NumSlots-1:0]                winner;

  // Rank partitions past their budget below every in-budget partition
  for (genvar p = 0; p < NumParts; p++) begin : g_part_key
    assign part_key[p] = rank_key(rank_i, part_t'(p), !rank_i.in_budget[p]);
  end

  // Register each warp's rank key. The key lags the rank by one cycle, which only delays a change of
  // fetch order, and keeps the rank lookup out of the arbiter path.
  logic [NumSlots-1:0][KeyW-1:0] warp_key_d;

  for (genvar w = 0; w < NumSlots; w++) begin : g_key
    assign warp_key_d[w] = part_key[slot_info_i[w].part];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warp_key_q <= '0;
    end else begin
      warp_key_q <= warp_key_d;
    end
  end

  // Confirm the ready and flush inputs of this cycle for the registered wants
  logic [NumSlots-1:0] want_d;
  logic [NumSlots-1:0] still_wants;

  for (genvar w = 0; w < NumSlots; w++) begin : g_still
    assign warp_flushed[w] = part_flush_i[slot_info_i[w].part];
    assign still_wants[w]  = warp_ready_i[w] && !warp_flushed[w];
  end

  // Register the warps whose next state has an empty buffer and nothing in flight, so the arbiter
  // starts from flops. A warp whose input changed since is dropped at the load, at the cost of
  // one idle cycle of the request register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
    end else begin
      want_q <= want_d;
    end
  end

  // Pick the highest partition, then the oldest warp
  for (genvar w = 0; w < NumSlots; w++) begin : g_winner
    logic [NumSlots-1:0] beaten;
    for (genvar j = 0; j < NumSlots; j++) begin : g_rival
      if (j == w) begin : g_self
        assign beaten[j] = 1'b0;
      end else begin : g_other
        logic ahead;
        // Break an age tie by slot number, which only arises for slots never launched
        assign ahead = (warp_key_q[w] > warp_key_q[j])
                    || ((warp_key_q[w] == warp_key_q[j])
                        && (age_older_i[w][j] || (!age_older_i[j][w] && (w < j))));
        assign beaten[j] = want_q[j] && !ahead;
      end
    end
    assign winner[w] = want_q[w] && !(|beaten);
  end

  // Pick the lowest free tag
  tag_t free_tag;
  logic tag_avail;

  always_comb begin
    free_tag  = '0;
    tag_avail = 1'b0;
    for (int t = NumFetchTags - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        free_tag  = tag_t'(t);
        tag_avail = 1'b1;
      end
    end
  end

  // Select the granted warp's state with the one-hot grant
  slot_t            grant_slot;
  part_t            grant_part;
  epoch_t           grant_epoch;
  logic   [PcW-1:0] grant_pc;

  always_comb begin
    grant_slot  = '0;
    grant_part  = '0;
    grant_epoch = '0;
    grant_pc    = '0;
    for (int w = 0; w < NumSlots; w++) begin
      if (winner[w]) begin
        grant_slot  = grant_slot | slot_t'(w);
        grant_part  = grant_part | slot_info_i[w].part;
        grant_epoch = grant_epoch | epoch_q[w];
        grant_pc    = grant_pc | fetch_pc_q[w];
      end
    end
  end

  // Load a new request when the register is empty or being accepted. The payload is loaded whenever
  // the register is free, so it does not wait for the load decision.
  logic reg_free;
  logic load;

  assign reg_free = !req_valid_q || icache_req_ready_i;
  assign load     = idle_seen_q && reg_free && (|(winner & still_wants)) && tag_avail;

  always_comb begin
    req_valid_d = req_valid_q && !icache_req_ready_i;
    req_tag_d   = req_tag_q;
    req_rec_d   = req_rec_q;
    if (reg_free) begin
      req_valid_d     = load;
      req_tag_d       = free_tag;
      req_rec_d.slot  = grant_slot;
      req_rec_d.part  = grant_part;
      req_rec_d.epoch = grant_epoch;
      req_rec_d.pc    = grant_pc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_tag_q   <= '0;
      req_rec_q   <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      req_tag_q   <= req_tag_d;
      req_rec_q   <= req_rec_d;
    end
  end

  assign icache_req_valid_o = req_valid_q;
  assign icache_req_o.addr  = {req_rec_q.pc[PcW-1:LineOffW], LineOffW'(0)};
  assign icache_req_o.tag   = req_tag_q;

  // ------------------------------------------------------------------
  // Response and decode
  // ------------------------------------------------------------------

  // Register the response with its tag owner. A response from before a reset finds its tag free and
  // is dropped, because no request leaves until the I-cache has been idle.
  tag_rec_t                 rsp_rec_q;
  logic                     rsp_known_q;
  logic     [RegCountW-1:0] rsp_reg_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_known_q     <= 1'b0;
      rsp_q           <= '0;
      rsp_rec_q       <= '0;
      rsp_reg_count_q <= '0;
    end else begin
      rsp_known_q <= icache_rsp_valid_i && rsp_ready_q && tag_busy_q[icache_rsp_i.tag];
      if (icache_rsp_valid_i) begin
        rsp_q           <= icache_rsp_i;
        rsp_rec_q       <= tag_rec_q[icache_rsp_i.tag];
        rsp_reg_count_q <= slot_info_i[tag_rec_q[icache_rsp_i.tag].slot].reg_count;
      end
    end
  end

  // Check the epoch of the warp
  logic  rsp_take;
  line_t rsp_line;
  logic  upper_only;

  assign rsp_take   = rsp_known_q && (rsp_rec_q.epoch == epoch_q[rsp_rec_q.slot]);
  assign rsp_line   = rsp_rec_q.pc[PcW-1:LineOffW];
  assign upper_only = rsp_rec_q.pc[UpperBit];

  // Decode both instructions of the line
  dec_t dec_lower;
  dec_t dec_upper;

  ksc_decode u_decode_lower (
      .inst_i     (rsp_q.data[InstW-1:0]),
      .pc_i       ({rsp_line, LineOffW'(0)}),
      .reg_count_i(rsp_reg_count_q),
      .fetch_err_i(rsp_q.err),
      .dec_o      (dec_lower)
  );

  ksc_decode u_decode_upper (
      .inst_i     (rsp_q.data[2*InstW-1:InstW]),
      .pc_i       ({rsp_line, LineOffW'(InstBytes)}),
      .reg_count_i(rsp_reg_count_q),
      .fetch_err_i(rsp_q.err),
      .dec_o      (dec_upper)
  );

  // Enter the instruction at the fetch PC and the one after it; an error enters one entry
  dec_t [IbufDepth-1:0] fill_entry;
  logic [IbufDepth-1:0] fill_valid;

  assign fill_entry[0] = upper_only ? dec_upper : dec_lower;
  assign fill_entry[1] = dec_upper;
  assign fill_valid[0] = 1'b1;
  assign fill_valid[1] = !upper_only && !rsp_q.err;

  // ------------------------------------------------------------------
  // Tags
  // ------------------------------------------------------------------

  always_comb begin
    tag_busy_d = tag_busy_q;
    tag_rec_d  = tag_rec_q;
    if (rsp_known_q) begin
      tag_busy_d[rsp_q.tag] = 1'b0;
    end
    if (load) begin
      tag_busy_d[free_tag] = 1'b1;
    end
    // Copy the record from the request register, a cycle after the tag turned busy, to keep the
    // arbiter off the wide tag table. No response can arrive before the copy.
    if (req_valid_q) begin
      tag_rec_d[req_tag_q] = req_rec_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      tag_rec_q  <= '0;
    end else begin
      tag_busy_q <= tag_busy_d;
      tag_rec_q  <= tag_rec_d;
    end
  end

  // ------------------------------------------------------------------
  // Warp state and instruction buffer
  // ------------------------------------------------------------------

  always_comb begin
    fetch_pc_d  = fetch_pc_q;
    epoch_d     = epoch_q;
    pending_d   = pending_q;
    ctrl_wait_d = ctrl_wait_q;
    buf_d       = buf_q;
    buf_valid_d = buf_valid_q;

    for (int w = 0; w < NumSlots; w++) begin
      logic launch;
      logic resolved;
      logic keep;
      logic redirect;
      logic flush_start;
      logic flush;
      logic pop;
      logic fill_data;
      logic fill;

      launch      = warp_init_i.valid && (warp_init_i.slot == slot_t'(w));
      resolved    = ctrl_done_i.valid && (ctrl_done_i.slot == slot_t'(w));
      // Compare every head with the resolved PC, which keeps the slot select off this path
      keep        = buf_valid_q[w][0] && (buf_q[w][0].pc == ctrl_done_i.pc);
      redirect    = resolved && ctrl_done_i.redirect && !keep;
      flush_start = warp_flushed[w] && !part_flush_q[slot_info_i[w].part];
      flush       = launch || redirect || warp_flushed[w];
      pop         = issue_i.valid && (issue_i.slot == slot_t'(w));
      fill_data   = rsp_take && (rsp_rec_q.slot == slot_t'(w));
      fill        = fill_data && !flush;

      // Write the entries even when a flush drops them, so the flush stays out of the data path
      if (fill_data) begin
        buf_d[w] = fill_entry;
      end else if (pop) begin
        buf_d[w][0] = buf_q[w][1];
      end

      // Update the valid bits
      if (flush) begin
        buf_valid_d[w] = '0;
      end else if (fill) begin
        buf_valid_d[w] = fill_valid;
      end else if (pop) begin
        buf_valid_d[w][0] = buf_valid_q[w][1];
        buf_valid_d[w][1] = 1'b0;
      end

      // Move the epoch past every request made before a flush
      if (launch || redirect || flush_start) begin
        epoch_d[w] = epoch_q[w] + epoch_t'(1);
      end

      // Set the next fetch PC
      if (launch) begin
        fetch_pc_d[w] = warp_init_i.pc;
      end else if (redirect) begin
        fetch_pc_d[w] = ctrl_done_i.pc;
      end else if (fill) begin
        fetch_pc_d[w] = {rsp_line + line_t'(1), LineOffW'(0)};
      end

      // Hold fetch while a control instruction is unresolved
      if (launch || resolved) begin
        ctrl_wait_d[w] = 1'b0;
      end else if (pop && (issue_i.inst.pipe == PIPE_CTRL)) begin
        ctrl_wait_d[w] = 1'b1;
      end

      // Track the request in flight, which survives a flush until its response
      if (load && winner[w]) begin
        pending_d[w] = 1'b1;
      end else if (rsp_known_q && (rsp_rec_q.slot == slot_t'(w))) begin
        pending_d[w] = 1'b0;
      end
    end
  end

  // Want a fetch from the next state
  for (genvar w = 0; w < NumSlots; w++) begin : g_want
    assign want_d[w] = warp_ready_i[w]
                    && !warp_flushed[w]
                    && !buf_valid_d[w][0]
                    && !pending_d[w]
                    && !ctrl_wait_d[w];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pc_q  <= '0;
      epoch_q     <= '0;
      pending_q   <= '0;
      ctrl_wait_q <= '0;
      buf_q       <= '0;
      buf_valid_q <= '0;
    end else begin
      fetch_pc_q  <= fetch_pc_d;
      epoch_q     <= epoch_d;
      pending_q   <= pending_d;
      ctrl_wait_q <= ctrl_wait_d;
      buf_q       <= buf_d;
      buf_valid_q <= buf_valid_d;
    end
  end

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------

  // Give the next head ahead of the edge, apart from the issue, so the scoreboard can register its check.
  // A fill and a pop never meet in one warp, so the entry behind the head is the next head after a pop.
  for (genvar w = 0; w < NumSlots; w++) begin : g_head
    assign head_valid_o[w]     = buf_valid_q[w][0];
    assign head_o[w]           = buf_q[w][0];
    assign head_next_o[w]      = (rsp_take && (rsp_rec_q.slot == slot_t'(w))) ? fill_entry[0] : buf_q[w][0];
    assign head_after_pop_o[w] = buf_q[w][1];
  end

  assign fetch_busy_o = pending_q;

  // Take the owner of a presented tag from the request register, whose record may not be copied yet
  logic [NumFetchTags-1:0] tag_recorded;

  always_comb begin
    tag_recorded = tag_busy_q;
    if (req_valid_q) begin
      tag_recorded[req_tag_q] = 1'b0;
    end
  end

  // Mark partitions that still own a busy tag
  always_comb begin
    part_busy_o = '0;
    for (int t = 0; t < NumFetchTags; t++) begin
      if (tag_recorded[t]) begin
        part_busy_o[tag_rec_q[t].part] = 1'b1;
      end
    end
    if (req_valid_q) begin
      part_busy_o[req_rec_q.part] = 1'b1;
    end
  end

  // Ignore launch and issue facts that fetch does not use
  logic unused_inputs;

  assign unused_inputs = ^{slot_info_i, age_older_i, issue_i, warp_init_i, rank_i, rsp_rec_q};

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `KSC_ASSERT_HANDSHAKE(ReqHeld, icache_req_valid_o, icache_req_ready_i, icache_req_o)
  `KSC_ASSERT_IF(ReqOnlyAfterIdle, icache_req_valid_o, idle_seen_q)
  `KSC_ASSERT_IF(ReqAligned, icache_req_valid_o, icache_req_o.addr[LineOffW-1:0] == '0)
  `KSC_ASSERT_IF(LoadTagFree, load, !tag_busy_q[free_tag])
  `KSC_ASSERT_IF(PresentedTagBusy, req_valid_q, tag_busy_q[req_tag_q])
  `KSC_ASSERT(OneWinner, $onehot0(winner))
  `KSC_ASSERT_IF(WantGetsWinner, |want_q, |winner)
  `KSC_ASSERT_KNOWN(ReqValidKnown, icache_req_valid_o)
  `KSC_ASSERT_KNOWN(HeadValidKnown, head_valid_o)
  `KSC_ASSERT_KNOWN(FetchBusyKnown, fetch_busy_o)
  `KSC_ASSERT_IF(PopHasHead, issue_i.valid, buf_valid_q[issue_i.slot][0])
  `KSC_ASSERT_IF(FillIntoEmpty, rsp_take, !buf_valid_q[rsp_rec_q.slot][0])
  `KSC_ASSERT_IF(NoPopAtFill, issue_i.valid && rsp_take, issue_i.slot != rsp_rec_q.slot)

`ifdef KSC_ASSERTIONS_ON
  for (genvar w = 0; w < NumSlots; w++) begin : g_warp_check
    logic [FetchTagW:0] owned;

    always_comb begin
      owned = (FetchTagW + 1)'(req_valid_q && (req_rec_q.slot == slot_t'(w)));
      for (int t = 0; t < NumFetchTags; t++) begin
        owned += (FetchTagW + 1)'(tag_recorded[t] && (tag_rec_q[t].slot == slot_t'(w)));
      end
    end

    `KSC_ASSERT(BufferInOrder, buf_valid_q[w][0] || !buf_valid_q[w][1])
    `KSC_ASSERT(PendingIsTag, pending_q[w] == (owned != '0))
    `KSC_ASSERT(OneTagPerWarp, owned <= (FetchTagW + 1)'(1))
  end
`endif

endmodule
