// Launch distributor against its mutant

// Read the unit's checks as empty, because the formal front end does not take their SVA. The
// mutated line is a checker register under KSC_ASSERTIONS_ON, which the sby file defines, so that
// both designs keep it.
`define KSC_ASSERT_SVH
`define KSC_ASSERT(name, prop)
`define KSC_ASSERT_KNOWN(name, sig)
`define KSC_ASSERT_HANDSHAKE(name, valid, ready, payload)

module ksc_launch_dist_miter
  import ksc_pkg::*;
#(
    localparam int unsigned SubCores = 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             launch_valid_i,
    input launch_t                                          launch_i,
    input part_cfg_t [NumParts-1:0]                         part_cfg_i,
    input core_cfg_t [SubCores-1:0]                         core_cfg_i,
    input logic      [SubCores-1:0]                         rf_init_done_i,
    input logic      [SubCores-1:0][NumParts-1:0]           region_zeroed_i,
    input logic      [SubCores-1:0][NumParts-1:0]           sc_resident_i,
    input logic [SubCores-1:0][NumParts-1:0][SlotCountW-1:0] free_slots_i,
    input logic      [SubCores-1:0][NumParts-1:0]           sc_launch_ready_i,
    input logic                                             dist_done_ready_i
);

  // Outputs of one design
  typedef struct packed {
    logic [NumParts-1:0]           launch_ready;
    logic [SubCores-1:0]           sc_launch_valid;
    launch_t [SubCores-1:0]        sc_launch;
    logic                          dist_done_valid;
    done_t                         dist_done;
    logic [NumParts-1:0]           part_resident;
  } dist_out_t;

  dist_out_t gold, gate;

  ksc_launch_dist #(
      .SubCores(SubCores)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .launch_valid_i   (launch_valid_i),
      .launch_i         (launch_i),
      .launch_ready_o   (gold.launch_ready),
      .part_cfg_i       (part_cfg_i),
      .core_cfg_i       (core_cfg_i),
      .rf_init_done_i   (rf_init_done_i),
      .region_zeroed_i  (region_zeroed_i),
      .sc_resident_i    (sc_resident_i),
      .free_slots_i     (free_slots_i),
      .sc_launch_valid_o(gold.sc_launch_valid),
      .sc_launch_o      (gold.sc_launch),
      .sc_launch_ready_i(sc_launch_ready_i),
      .dist_done_valid_o(gold.dist_done_valid),
      .dist_done_o      (gold.dist_done),
      .dist_done_ready_i(dist_done_ready_i),
      .part_resident_o  (gold.part_resident)
  );

  ksc_launch_dist_mutant #(
      .SubCores(SubCores)
  ) u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .launch_valid_i   (launch_valid_i),
      .launch_i         (launch_i),
      .launch_ready_o   (gate.launch_ready),
      .part_cfg_i       (part_cfg_i),
      .core_cfg_i       (core_cfg_i),
      .rf_init_done_i   (rf_init_done_i),
      .region_zeroed_i  (region_zeroed_i),
      .sc_resident_i    (sc_resident_i),
      .free_slots_i     (free_slots_i),
      .sc_launch_valid_o(gate.sc_launch_valid),
      .sc_launch_o      (gate.sc_launch),
      .sc_launch_ready_i(sc_launch_ready_i),
      .dist_done_valid_o(gate.dist_done_valid),
      .dist_done_o      (gate.dist_done),
      .dist_done_ready_i(dist_done_ready_i),
      .part_resident_o  (gate.part_resident)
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
      assume (u_gold.g_part[0].u_queue.mem_q == u_gate.g_part[0].u_queue.mem_q);
      assume (u_gold.g_part[1].u_queue.mem_q == u_gate.g_part[1].u_queue.mem_q);
      assume (u_gold.g_part[2].u_queue.mem_q == u_gate.g_part[2].u_queue.mem_q);
      assume (u_gold.g_part[3].u_queue.mem_q == u_gate.g_part[3].u_queue.mem_q);
    end else begin
      assume (rst_ni);
    end
  end

  // Compare every output
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (gold == gate);
    end
  end

  // Compare every register but the shadow CTA table as the induction invariant
  for (genvar p = 0; p < NumParts; p++) begin : g_same
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assert (u_gold.g_part[p].state_q == u_gate.g_part[p].state_q);
        assert (u_gold.g_part[p].target_q == u_gate.g_part[p].target_q);
        assert (u_gold.g_part[p].counted_q == u_gate.g_part[p].counted_q);
        assert (u_gold.g_part[p].status_q == u_gate.g_part[p].status_q);
        assert (u_gold.g_part[p].cta_q == u_gate.g_part[p].cta_q);
        assert (u_gold.g_part[p].to_come_q == u_gate.g_part[p].to_come_q);
        assert (u_gold.g_part[p].gone_q == u_gate.g_part[p].gone_q);
        assert (u_gold.g_part[p].gone_target_q == u_gate.g_part[p].gone_target_q);
        assert (u_gold.g_part[p].u_queue.mem_q == u_gate.g_part[p].u_queue.mem_q);
        assert (u_gold.g_part[p].u_queue.rd_ptr_q == u_gate.g_part[p].u_queue.rd_ptr_q);
        assert (u_gold.g_part[p].u_queue.wr_ptr_q == u_gate.g_part[p].u_queue.wr_ptr_q);
        assert (u_gold.g_part[p].u_queue.count_q == u_gate.g_part[p].u_queue.count_q);
        assert (u_gold.g_part[p].cta_size_q == u_gate.g_part[p].cta_size_q);
        assert (u_gold.g_part[p].first_q == u_gate.g_part[p].first_q);
        assert (u_gold.g_part[p].placed_room_q == u_gate.g_part[p].placed_room_q);
      end
    end
  end

  for (genvar s = 0; s < SubCores; s++) begin : g_same_arb
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assert (u_gold.g_handoff[s].u_arb.mask_q == u_gate.g_handoff[s].u_arb.mask_q);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_gold.owned_q == u_gate.owned_q);
      assert (u_gold.launch_ready_q == u_gate.launch_ready_q);
      assert (u_gold.done_valid_q == u_gate.done_valid_q);
      assert (u_gold.done_q == u_gate.done_q);
      assert (u_gold.u_done_arb.mask_q == u_gate.u_done_arb.mask_q);
    end
  end

endmodule
