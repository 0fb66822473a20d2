// Collector hand-off and register region proof

module ksc_collector_flow_formal
  import ksc_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input issue_t                      issue_i,
    input block_table_t [NumSlots-1:0] block_table_i,
    input slot_info_t   [NumSlots-1:0] slot_info_i,
    input part_cfg_t    [NumParts-1:0] part_cfg_i,
    input rank_t                       rank_i,
    input mask_t        [NumPreds-1:0] pred_rd_data_i,
    input logic                        pred_rd_err_i,
    input rf_rd_rsp_t   [NumBanks-1:0] rf_rd_rsp_i,
    input logic         [NumBanks-1:0] rf_rd_blocked_i,
    input logic                        int_pool_credit_i,
    input logic                        fma_pool_credit_i,
    input logic         [NumParts-1:0] part_flush_i
);

  localparam int unsigned RegionW = RowW + 1;
  localparam int unsigned StageDepth = 2;

  rf_rd_req_t [NumBanks-1:0] rf_rd_req;
  logic [NumCu-1:0] cu_busy;
  part_t [NumCu-1:0] cu_part;
  pipe_req_t int_req, fma_req;
  mem_in_t mem_in;
  ctrl_in_t ctrl_in;
  logic [NumParts-1:0] part_busy;
  fault_evt_t region_fault;

  ksc_collector u_cu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_i          (issue_i),
      .block_table_i    (block_table_i),
      .slot_info_i      (slot_info_i),
      .part_cfg_i       (part_cfg_i),
      .rank_i           (rank_i),
      .pred_rd_data_i   (pred_rd_data_i),
      .pred_rd_err_i    (pred_rd_err_i),
      .rf_rd_req_o      (rf_rd_req),
      .rf_rd_rsp_i      (rf_rd_rsp_i),
      .rf_rd_blocked_i  (rf_rd_blocked_i),
      .cu_busy_o        (cu_busy),
      .cu_part_o        (cu_part),
      .int_req_o        (int_req),
      .fma_req_o        (fma_req),
      .int_pool_credit_i(int_pool_credit_i),
      .fma_pool_credit_i(fma_pool_credit_i),
      .mem_in_o         (mem_in),
      .ctrl_in_o        (ctrl_in),
      .part_flush_i     (part_flush_i),
      .part_busy_o      (part_busy),
      .region_fault_o   (region_fault)
  );

  function automatic logic in_region(input logic [RowW-1:0] row, input part_cfg_t cfg);
    return (RegionW'(row) >= {cfg.reg_base, 1'b0}) && (RegionW'(row) < {cfg.reg_limit, 1'b0});
  endfunction

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Remember each partition's region and whether it was in use
  logic [NumParts-1:0][BlockCountW-1:0] last_base_q, last_limit_q;
  logic [NumParts-1:0] last_used_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumParts; p++) begin
      last_base_q[p]  <= part_cfg_i[p].reg_base;
      last_limit_q[p] <= part_cfg_i[p].reg_limit;
      last_used_q[p]  <= part_busy[p] || (issue_i.valid && (issue_i.part == part_t'(p)));
    end
  end

  // Issue only while a unit is free, and change a region only while its partition holds nothing
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      for (int p = 0; p < NumParts; p++) begin
        if (last_used_q[p]) begin
          assume (part_cfg_i[p].reg_base == last_base_q[p]);
          assume (part_cfg_i[p].reg_limit == last_limit_q[p]);
        end
      end
    end
    if (issue_i.valid) assume (!(&cu_busy));
  end

  // Count what each unit and staging entry holds, for the induction
  logic [NumParts-1:0][4:0] held;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      held[p] = '0;
      for (int u = 0; u < NumCu; u++) begin
        held[p] += 5'(u_cu.busy_q[u] && (u_cu.info_q[u].meta.part == part_t'(p)));
      end
      held[p] += 5'(u_cu.u_handoff.ctrl_q.valid && (u_cu.u_handoff.ctrl_q.meta.part == part_t'(p)));
      held[p] += 5'(u_cu.u_handoff.g_staging[0].u_staging.req_valid_q && !u_cu.u_handoff.g_staging[0].u_staging.req_q.half &&
                    (u_cu.u_handoff.g_staging[0].u_staging.req_part_q == part_t'(p)));
      held[p] += 5'(u_cu.u_handoff.g_staging[1].u_staging.req_valid_q && !u_cu.u_handoff.g_staging[1].u_staging.req_q.half &&
                    (u_cu.u_handoff.g_staging[1].u_staging.req_part_q == part_t'(p)));
      for (int e = 0; e < StageDepth; e++) begin
        held[p] += 5'(u_cu.u_handoff.g_staging[0].u_staging.valid_q[e] &&
                      !(u_cu.u_handoff.g_staging[0].u_staging.second_q && (u_cu.u_handoff.g_staging[0].u_staging.index_q == 1'(e))) &&
                      (u_cu.u_handoff.g_staging[0].u_staging.entry_q[e].meta.part == part_t'(p)));
        held[p] += 5'(u_cu.u_handoff.g_staging[1].u_staging.valid_q[e] &&
                      !(u_cu.u_handoff.g_staging[1].u_staging.second_q && (u_cu.u_handoff.g_staging[1].u_staging.index_q == 1'(e))) &&
                      (u_cu.u_handoff.g_staging[1].u_staging.entry_q[e].meta.part == part_t'(p)));
      end
    end
  end

  // Supporting invariants: counts, age order of busy units, rows of units and entries
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FLOW_REGION
      assert (held == u_cu.u_flow_props.inside_q);
`endif
      for (int u = 0; u < NumCu; u++) begin
        assert (!u_cu.u_order.u_age.older_q[u][u]);
        for (int v = 0; v < NumCu; v++) begin
          if (u != v && u_cu.busy_q[u] && u_cu.busy_q[v]) begin
            assert (u_cu.u_order.u_age.older_q[u][v] != u_cu.u_order.u_age.older_q[v][u]);
            for (int w = 0; w < NumCu; w++) begin
              if (u_cu.busy_q[w] && u_cu.u_order.u_age.older_q[u][v] && u_cu.u_order.u_age.older_q[v][w]) begin
                assert (u_cu.u_order.u_age.older_q[u][w]);
              end
            end
          end
        end
`ifndef FLOW_HANDOFF
        for (int k = 0; k < NumOperands; k++) begin
          if (u_cu.busy_q[u] && u_cu.need_q[u][k] && !u_cu.fresh_bad[u]) begin
            assert (in_region(u_cu.row_q[u][k], part_cfg_i[u_cu.info_q[u].meta.part]));
          end
        end
        if (u_cu.busy_q[u] && !u_cu.killed_q[u] && !u_cu.fresh_bad[u] &&
            (u_cu.trap_q[u] == TRAP_NONE) &&
            (u_cu.info_q[u].meta.wr_kind == WR_REG)) begin
          assert (in_region(u_cu.info_q[u].meta.dst_row, part_cfg_i[u_cu.info_q[u].meta.part]));
        end
`endif
      end
`ifndef FLOW_HANDOFF
      assert (!u_cu.u_handoff.g_staging[0].u_staging.second_q ||
              u_cu.u_handoff.g_staging[0].u_staging.valid_q[u_cu.u_handoff.g_staging[0].u_staging.index_q]);
      assert (!u_cu.u_handoff.g_staging[1].u_staging.second_q ||
              u_cu.u_handoff.g_staging[1].u_staging.valid_q[u_cu.u_handoff.g_staging[1].u_staging.index_q]);
      if (u_cu.u_handoff.g_staging[0].u_staging.req_valid_q && (u_cu.u_handoff.g_staging[0].u_staging.req_q.meta.trap == TRAP_NONE) &&
          (u_cu.u_handoff.g_staging[0].u_staging.req_q.meta.wr_kind == WR_REG)) begin
        assert (in_region(
            u_cu.u_handoff.g_staging[0].u_staging.req_q.meta.dst_row,
            part_cfg_i[u_cu.u_handoff.g_staging[0].u_staging.req_part_q]
        ));
      end
      if (u_cu.u_handoff.g_staging[1].u_staging.req_valid_q && (u_cu.u_handoff.g_staging[1].u_staging.req_q.meta.trap == TRAP_NONE) &&
          (u_cu.u_handoff.g_staging[1].u_staging.req_q.meta.wr_kind == WR_REG)) begin
        assert (in_region(
            u_cu.u_handoff.g_staging[1].u_staging.req_q.meta.dst_row,
            part_cfg_i[u_cu.u_handoff.g_staging[1].u_staging.req_part_q]
        ));
      end
      if (u_cu.u_handoff.g_staging[0].u_staging.second_q && (u_cu.u_handoff.g_staging[0].u_staging.trap_q == TRAP_NONE) &&
          (u_cu.u_handoff.g_staging[0].u_staging.entry_q[u_cu.u_handoff.g_staging[0].u_staging.index_q].meta.wr_kind == WR_REG)) begin
        assert (in_region(
            u_cu.u_handoff.g_staging[0].u_staging.entry_q[u_cu.u_handoff.g_staging[0].u_staging.index_q].meta.dst_row,
            part_cfg_i[u_cu.u_handoff.g_staging[0].u_staging.entry_q[u_cu.u_handoff.g_staging[0].u_staging.index_q].meta.part]
        ));
      end
      if (u_cu.u_handoff.g_staging[1].u_staging.second_q && (u_cu.u_handoff.g_staging[1].u_staging.trap_q == TRAP_NONE) &&
          (u_cu.u_handoff.g_staging[1].u_staging.entry_q[u_cu.u_handoff.g_staging[1].u_staging.index_q].meta.wr_kind == WR_REG)) begin
        assert (in_region(
            u_cu.u_handoff.g_staging[1].u_staging.entry_q[u_cu.u_handoff.g_staging[1].u_staging.index_q].meta.dst_row,
            part_cfg_i[u_cu.u_handoff.g_staging[1].u_staging.entry_q[u_cu.u_handoff.g_staging[1].u_staging.index_q].meta.part]
        ));
      end
      for (int e = 0; e < StageDepth; e++) begin
        if (u_cu.u_handoff.g_staging[0].u_staging.valid_q[e] &&
            (u_cu.u_handoff.g_staging[0].u_staging.entry_q[e].meta.trap == TRAP_NONE) &&
            (u_cu.u_handoff.g_staging[0].u_staging.entry_q[e].meta.wr_kind == WR_REG)) begin
          assert (in_region(
              u_cu.u_handoff.g_staging[0].u_staging.entry_q[e].meta.dst_row,
              part_cfg_i[u_cu.u_handoff.g_staging[0].u_staging.entry_q[e].meta.part]
          ));
        end
        if (u_cu.u_handoff.g_staging[1].u_staging.valid_q[e] &&
            (u_cu.u_handoff.g_staging[1].u_staging.entry_q[e].meta.trap == TRAP_NONE) &&
            (u_cu.u_handoff.g_staging[1].u_staging.entry_q[e].meta.wr_kind == WR_REG)) begin
          assert (in_region(
              u_cu.u_handoff.g_staging[1].u_staging.entry_q[e].meta.dst_row,
              part_cfg_i[u_cu.u_handoff.g_staging[1].u_staging.entry_q[e].meta.part]
          ));
        end
      end
`endif
    end
  end

endmodule
