// Fetch against its mutant

module ksc_fetch_miter
  import ksc_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     icache_req_ready_i,
    input logic                                     icache_rsp_valid_i,
    input icache_rsp_t                              icache_rsp_i,
    input logic                                     icache_idle_i,
    input warp_init_t                               warp_init_i,
    input slot_info_t  [NumSlots-1:0]               slot_info_i,
    input logic        [NumSlots-1:0]               warp_ready_i,
    input rank_t                                    rank_i,
    input logic        [NumSlots-1:0][NumSlots-1:0] age_older_i,
    input issue_t                                   issue_i,
    input ctrl_done_t                               ctrl_done_i,
    input logic        [NumParts-1:0]               part_flush_i
);

  typedef logic [EpochW-1:0] epoch_t;

  // Outputs of one design
  typedef struct packed {
    logic                        icache_req_valid;
    icache_req_t                 icache_req;
    logic                        icache_rsp_ready;
    logic [NumSlots-1:0]         head_valid;
    dec_t [NumSlots-1:0]         head;
    logic [NumSlots-1:0]         fetch_busy;
    logic [NumParts-1:0]         part_busy;
  } fetch_out_t;

  fetch_out_t gold, gate;

  ksc_fetch u_gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .icache_req_valid_o(gold.icache_req_valid),
      .icache_req_o      (gold.icache_req),
      .icache_req_ready_i(icache_req_ready_i),
      .icache_rsp_valid_i(icache_rsp_valid_i),
      .icache_rsp_i      (icache_rsp_i),
      .icache_rsp_ready_o(gold.icache_rsp_ready),
      .icache_idle_i     (icache_idle_i),
      .warp_init_i       (warp_init_i),
      .slot_info_i       (slot_info_i),
      .warp_ready_i      (warp_ready_i),
      .rank_i            (rank_i),
      .age_older_i       (age_older_i),
      .issue_i           (issue_i),
      .ctrl_done_i       (ctrl_done_i),
      .part_flush_i      (part_flush_i),
      .head_valid_o      (gold.head_valid),
      .head_o            (gold.head),
      .fetch_busy_o      (gold.fetch_busy),
      .part_busy_o       (gold.part_busy)
  );

  ksc_fetch_mutant u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .icache_req_valid_o(gate.icache_req_valid),
      .icache_req_o      (gate.icache_req),
      .icache_req_ready_i(icache_req_ready_i),
      .icache_rsp_valid_i(icache_rsp_valid_i),
      .icache_rsp_i      (icache_rsp_i),
      .icache_rsp_ready_o(gate.icache_rsp_ready),
      .icache_idle_i     (icache_idle_i),
      .warp_init_i       (warp_init_i),
      .slot_info_i       (slot_info_i),
      .warp_ready_i      (warp_ready_i),
      .rank_i            (rank_i),
      .age_older_i       (age_older_i),
      .issue_i           (issue_i),
      .ctrl_done_i       (ctrl_done_i),
      .part_flush_i      (part_flush_i),
      .head_valid_o      (gate.head_valid),
      .head_o            (gate.head),
      .fetch_busy_o      (gate.fetch_busy),
      .part_busy_o       (gate.part_busy)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Follow the I-cache: idle seen since reset, and requests accepted and not yet answered
  logic                    first_q;
  logic                    idle_seen_q;
  logic [NumFetchTags-1:0] outstanding_q;
  logic [NumFetchTags-1:0] outstanding_d;

  always_comb begin
    outstanding_d = outstanding_q;
    if (icache_rsp_valid_i && gold.icache_rsp_ready) begin
      outstanding_d[icache_rsp_i.tag] = 1'b0;
    end
    if (gold.icache_req_valid && icache_req_ready_i) begin
      outstanding_d[gold.icache_req.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b1;
      idle_seen_q   <= 1'b0;
      outstanding_q <= '0;
    end else begin
      first_q       <= 1'b0;
      idle_seen_q   <= idle_seen_q || icache_idle_i;
      outstanding_q <= outstanding_d;
    end
  end

  // Note the warps whose partition is flushed in the first cycle after reset, where no launch or
  // redirect moves the epoch anyway. Buffers are empty then, so every redirect moves it.
  logic [NumSlots-1:0] shifted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q <= '0;
    end else if (first_q) begin
      for (int w = 0; w < NumSlots; w++) begin
        shifted_q[w] <= part_flush_i[slot_info_i[w].part]
                     && !(warp_init_i.valid && (warp_init_i.slot == slot_t'(w)))
                     && !(ctrl_done_i.valid && ctrl_done_i.redirect
                          && (ctrl_done_i.slot == slot_t'(w)));
      end
    end
  end

  function automatic epoch_t shift_of(input logic [NumSlots-1:0] shifted, input slot_t slot);
    return epoch_t'(shifted[slot]);
  endfunction

  // Keep the I-cache contract: once it was idle, it answers only accepted requests, each once
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (rst_ni && idle_seen_q && icache_rsp_valid_i) begin
      assume (outstanding_q[icache_rsp_i.tag]);
    end
  end

  // Take the warp age order from the scheduler's age matrix, which is antisymmetric
  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      for (int j = 0; j < NumSlots; j++) begin
        assume (!(age_older_i[w][j] && age_older_i[j][w]));
      end
    end
  end

  // Compare every output
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (gold == gate);
    end
  end

  // Relate the two designs: equal state, except the epochs that the mutant left behind
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_gold.idle_seen_q == u_gate.idle_seen_q);
      assert (u_gold.rsp_ready_q == u_gate.rsp_ready_q);
      assert (first_q || (u_gold.part_flush_q == u_gate.part_flush_q));
      assert (u_gold.fetch_pc_q == u_gate.fetch_pc_q);
      assert (u_gold.pending_q == u_gate.pending_q);
      assert (u_gold.ctrl_wait_q == u_gate.ctrl_wait_q);
      assert (u_gold.buf_q == u_gate.buf_q);
      assert (u_gold.buf_valid_q == u_gate.buf_valid_q);
      assert (u_gold.tag_busy_q == u_gate.tag_busy_q);
      assert (u_gold.req_valid_q == u_gate.req_valid_q);
      assert (u_gold.req_tag_q == u_gate.req_tag_q);
      assert (u_gold.rsp_q == u_gate.rsp_q);
      assert (u_gold.rsp_known_q == u_gate.rsp_known_q);
      assert (u_gold.rsp_reg_count_q == u_gate.rsp_reg_count_q);
      assert (u_gold.warp_key_q == u_gate.warp_key_q);
      assert (u_gold.want_q == u_gate.want_q);
      for (int w = 0; w < NumSlots; w++) begin
        assert (u_gold.epoch_q[w] == u_gate.epoch_q[w] + shift_of(shifted_q, slot_t'(w)));
      end
      assert (u_gold.req_rec_q.slot == u_gate.req_rec_q.slot);
      assert (u_gold.req_rec_q.part == u_gate.req_rec_q.part);
      assert (u_gold.req_rec_q.pc == u_gate.req_rec_q.pc);
      assert (!u_gold.req_valid_q || (u_gold.req_rec_q.epoch ==
              u_gate.req_rec_q.epoch + shift_of(shifted_q, u_gold.req_rec_q.slot)));
      assert (u_gold.rsp_rec_q.slot == u_gate.rsp_rec_q.slot);
      assert (u_gold.rsp_rec_q.part == u_gate.rsp_rec_q.part);
      assert (u_gold.rsp_rec_q.pc == u_gate.rsp_rec_q.pc);
      assert (!u_gold.rsp_known_q || (u_gold.rsp_rec_q.epoch ==
              u_gate.rsp_rec_q.epoch + shift_of(shifted_q, u_gold.rsp_rec_q.slot)));
      for (int t = 0; t < NumFetchTags; t++) begin
        assert (u_gold.tag_rec_q[t].slot == u_gate.tag_rec_q[t].slot);
        assert (u_gold.tag_rec_q[t].part == u_gate.tag_rec_q[t].part);
        assert (u_gold.tag_rec_q[t].pc == u_gate.tag_rec_q[t].pc);
        assert (!outstanding_q[t] || (u_gold.tag_rec_q[t].epoch ==
                u_gate.tag_rec_q[t].epoch + shift_of(shifted_q, u_gold.tag_rec_q[t].slot)));
      end
    end
  end

  // Relate the I-cache's view to the tags, which keeps the contract consistent in induction
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_gold.idle_seen_q == idle_seen_q);
      assert (idle_seen_q || ((u_gold.tag_busy_q == '0) && !u_gold.req_valid_q));
      assert ((outstanding_q & ~u_gold.tag_busy_q) == '0);
      assert (!u_gold.req_valid_q || !outstanding_q[u_gold.req_tag_q]);
      assert (!u_gold.rsp_known_q || !outstanding_q[u_gold.rsp_q.tag]);
      assert (!u_gold.rsp_known_q || u_gold.tag_busy_q[u_gold.rsp_q.tag]);
      assert (!u_gold.rsp_known_q || !u_gold.req_valid_q
              || (u_gold.req_tag_q != u_gold.rsp_q.tag));
      assert (!u_gold.req_valid_q || u_gold.tag_busy_q[u_gold.req_tag_q]);
      assert (!first_q || ((u_gold.tag_busy_q == '0) && !u_gold.req_valid_q));
    end
  end

  // Pin the first cycle after reset, where the two flush flags differ
  always @(posedge clk_i) begin
    if (rst_ni && first_q) begin
      assert (shifted_q == '0);
      assert (u_gold.epoch_q == '0);
      assert (u_gate.epoch_q == '0);
      assert (u_gold.part_flush_q == '0);
      assert (u_gate.part_flush_q == '1);
      assert (u_gold.buf_valid_q == '0);
      assert (!u_gold.idle_seen_q && !u_gold.rsp_ready_q && !u_gold.rsp_known_q);
      assert ((u_gold.want_q == '0) && (u_gold.pending_q == '0) && (u_gold.ctrl_wait_q == '0));
    end
  end

endmodule
