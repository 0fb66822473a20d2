// Launch sequencer against its mutant

module ksc_slot_launch_miter
  import ksc_pkg::*;
#(
    localparam int unsigned NeedW = BlockIdxW + 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         push_valid_i,
    input launch_t                      launch_i,
    input part_state_e                  part_state_i,
    input logic       [BlockCountW-1:0] reg_base_i,
    input logic       [BlockCountW-1:0] reg_limit_i,
    input logic                         init_done_i,
    input logic       [  NumBlocks-1:0] free_blocks_i,
    input logic       [   NumSlots-1:0] slot_avail_i,
    input logic       [    NumCtas-1:0] cta_active_i,
    input logic       [   NumBanks-1:0] clr_load_i,
    input logic       [   NumBanks-1:0] clr_owned_i,
    input logic                         init_grant_i,
    input logic                         head_ack_i
);

  // Outputs of one design
  typedef struct packed {
    logic                    launch_ready;
    logic                    claim;
    slot_t                   claim_slot;
    launch_t                 claim_launch;
    logic [NeedW-1:0]        claim_blocks;
    logic                    alloc_valid;
    slot_t                   alloc_slot;
    logic [BlockIdxW-1:0]    alloc_idx;
    logic [BlockW-1:0]       alloc_block;
    clr_req_t [NumBanks-1:0] clr_offer;
    warp_init_t              init_req;
    logic                    head_done;
    done_status_e            head_status;
    logic [LaunchIdW-1:0]    head_launch_id;
    logic                    busy;
  } launch_out_t;

  launch_out_t gold, gate;
  launch_out_t gold_seen, gate_seen;

  ksc_slot_launch #(
      .Part(1)
  ) u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_valid_i),
      .launch_i        (launch_i),
      .ready_next_o    (gold.launch_ready),
      .part_state_i    (part_state_i),
      .reg_base_i      (reg_base_i),
      .reg_limit_i     (reg_limit_i),
      .init_done_i     (init_done_i),
      .free_blocks_i   (free_blocks_i),
      .slot_avail_i    (slot_avail_i),
      .cta_active_i    (cta_active_i),
      .claim_o         (gold.claim),
      .claim_slot_o    (gold.claim_slot),
      .claim_launch_o  (gold.claim_launch),
      .claim_blocks_o  (gold.claim_blocks),
      .alloc_valid_o   (gold.alloc_valid),
      .alloc_slot_o    (gold.alloc_slot),
      .alloc_idx_o     (gold.alloc_idx),
      .alloc_block_o   (gold.alloc_block),
      .clr_offer_o     (gold.clr_offer),
      .clr_load_i      (clr_load_i),
      .clr_owned_i     (clr_owned_i),
      .init_req_o      (gold.init_req),
      .init_grant_i    (init_grant_i),
      .head_done_o     (gold.head_done),
      .head_status_o   (gold.head_status),
      .head_launch_id_o(gold.head_launch_id),
      .head_ack_i      (head_ack_i),
      .busy_o          (gold.busy)
  );

  ksc_slot_launch_mutant #(
      .Part(1)
  ) u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_valid_i),
      .launch_i        (launch_i),
      .ready_next_o    (gate.launch_ready),
      .part_state_i    (part_state_i),
      .reg_base_i      (reg_base_i),
      .reg_limit_i     (reg_limit_i),
      .init_done_i     (init_done_i),
      .free_blocks_i   (free_blocks_i),
      .slot_avail_i    (slot_avail_i),
      .cta_active_i    (cta_active_i),
      .claim_o         (gate.claim),
      .claim_slot_o    (gate.claim_slot),
      .claim_launch_o  (gate.claim_launch),
      .claim_blocks_o  (gate.claim_blocks),
      .alloc_valid_o   (gate.alloc_valid),
      .alloc_slot_o    (gate.alloc_slot),
      .alloc_idx_o     (gate.alloc_idx),
      .alloc_block_o   (gate.alloc_block),
      .clr_offer_o     (gate.clr_offer),
      .clr_load_i      (clr_load_i),
      .clr_owned_i     (clr_owned_i),
      .init_req_o      (gate.init_req),
      .init_grant_i    (init_grant_i),
      .head_done_o     (gate.head_done),
      .head_status_o   (gate.head_status),
      .head_launch_id_o(gate.head_launch_id),
      .head_ack_i      (head_ack_i),
      .busy_o          (gate.busy)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Start the queue storage, which has no reset, equal in both designs
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.u_queue.mem_q == u_gate.u_queue.mem_q);
    end else begin
      assume (rst_ni);
    end
  end

  // Clear the slot fields while their valid is low, because the slot manager reads them only with
  // alloc_valid_o and a grant of init_req_o
  function automatic launch_out_t seen(input launch_out_t out);
    launch_out_t result;
    result = out;
    if (!out.alloc_valid) begin
      result.alloc_slot = '0;
    end
    if (!out.init_req.valid) begin
      result.init_req = '0;
    end
    return result;
  endfunction

  assign gold_seen = seen(gold);
  assign gate_seen = seen(gate);

  // Find the sequencer states that read the slot register (allocate, clear and start)
  localparam logic [2:0] StateAlloc = 3'd1;
  localparam logic [2:0] StateClear = 3'd2;
  localparam logic [2:0] StateInit = 3'd3;

  logic slot_used;

  assign slot_used = (u_gold.state_q == StateAlloc) || (u_gold.state_q == StateClear)
                  || (u_gold.state_q == StateInit);

  // Compare every output, and every register as the induction invariant
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (gold_seen == gate_seen);
      assert (u_gold.state_q == u_gate.state_q);
      assert (!slot_used || (u_gold.slot_q == u_gate.slot_q));
      assert (u_gold.enabled_q == u_gate.enabled_q);
      assert (u_gold.pc_q == u_gate.pc_q);
      assert (u_gold.mask_q == u_gate.mask_q);
      assert (u_gold.need_q == u_gate.need_q);
      assert (u_gold.idx_q == u_gate.idx_q);
      assert (u_gold.blocks_q == u_gate.blocks_q);
      assert (u_gold.region_block_q == u_gate.region_block_q);
      assert (u_gold.phase_q == u_gate.phase_q);
      assert (u_gold.drain_q == u_gate.drain_q);
      assert (u_gold.head_status_q == u_gate.head_status_q);
      assert (u_gold.region_mask_q == u_gate.region_mask_q);
      assert (u_gold.u_queue.mem_q == u_gate.u_queue.mem_q);
      assert (u_gold.u_queue.rd_ptr_q == u_gate.u_queue.rd_ptr_q);
      assert (u_gold.u_queue.wr_ptr_q == u_gate.u_queue.wr_ptr_q);
      assert (u_gold.u_queue.count_q == u_gate.u_queue.count_q);
    end
  end

endmodule
