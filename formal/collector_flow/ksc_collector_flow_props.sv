// Collector hand-off and register region properties

module ksc_collector_flow_props
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input issue_t                      issue_i,
    input block_table_t [NumSlots-1:0] block_table_i,
    input part_cfg_t    [NumParts-1:0] part_cfg_i,
    input logic         [NumParts-1:0] part_flush_i,
    input rf_rd_req_t   [NumBanks-1:0] rf_rd_req_i,
    input pipe_req_t                   int_req_i,
    input pipe_req_t                   fma_req_i,
    input mem_in_t                     mem_in_i,
    input ctrl_in_t                    ctrl_in_i,
    input logic         [NumParts-1:0] part_busy_i,
    input fault_evt_t                  region_fault_i
);

  localparam int unsigned RouteCount = 4;
  localparam int unsigned CountW = 5;
  localparam int unsigned MaxInside = NumCu + 4;
  localparam int unsigned RegionW = RowW + 1;

  typedef logic [CountW-1:0] count_t;

  function automatic logic in_region(input logic [RowW-1:0] row, input part_cfg_t cfg);
    return (RegionW'(row) >= {cfg.reg_base, 1'b0}) && (RegionW'(row) < {cfg.reg_limit, 1'b0});
  endfunction

  // Translate a register of a slot to its row as the collector's guide gives it
  function automatic logic [RowW-1:0] row_of(input logic [RegIdxW-1:0] r, input block_table_t bt);
    return {bt[r[5:3]], r[2]};
  endfunction

  // Instructions that leave the collector this cycle, one per route
  logic [RouteCount-1:0] leave;
  meta_t [RouteCount-1:0] leave_meta;
  logic [RouteCount-1:0] leave_masked;

  assign leave[0] = int_req_i.valid && !int_req_i.half;
  assign leave[1] = fma_req_i.valid && !fma_req_i.half;
  assign leave[2] = mem_in_i.valid;
  assign leave[3] = ctrl_in_i.valid;
  assign leave_meta[0] = int_req_i.meta;
  assign leave_meta[1] = fma_req_i.meta;
  assign leave_meta[2] = mem_in_i.meta;
  assign leave_meta[3] = ctrl_in_i.meta;
  assign leave_masked[0] = (int_req_i.mask == '0);
  assign leave_masked[1] = (fma_req_i.mask == '0);
  assign leave_masked[2] = (mem_in_i.mask == '0);
  assign leave_masked[3] = (ctrl_in_i.exec == '0);

  // Count the instructions of each partition between issue and hand-off
  count_t [NumParts-1:0] inside_q, inside_d;
  count_t [NumParts-1:0] leaving;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      leaving[p] = '0;
      for (int r = 0; r < RouteCount; r++) begin
        leaving[p] += count_t'(leave[r] && (leave_meta[r].part == part_t'(p)));
      end
      inside_d[p] = inside_q[p] - leaving[p]
                  + count_t'(issue_i.valid && (issue_i.part == part_t'(p)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      inside_q <= inside_d;
    end
  end

  // Delay the flush as the collector sees it. A unit hands off with the flush of the last cycle,
  // and a staging queue's half reaches its port one cycle after it was formed.
  logic [NumParts-1:0] flush1_q, flush2_q;
  logic [RouteCount-1:0][NumParts-1:0] route_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush1_q <= '0;
      flush2_q <= '0;
    end else begin
      flush1_q <= part_flush_i;
      flush2_q <= flush1_q;
    end
  end

  assign route_flush[0] = flush2_q;
  assign route_flush[1] = flush2_q;
  assign route_flush[2] = flush1_q;
  assign route_flush[3] = flush1_q;

  // Check each leaving instruction
  logic [RouteCount-1:0] killed_ok;
  logic [RouteCount-1:0] trapped_ok;
  logic [RouteCount-1:0] dest_ok;
  logic [NumParts-1:0] leave_ok;
  logic [NumParts-1:0] lost_ok;
  logic [NumBanks-1:0] read_ok;
  logic [NumBanks-1:0] read_owner_ok;
  logic half_one_ok;

  always_comb begin
    for (int r = 0; r < RouteCount; r++) begin
      killed_ok[r] = !leave[r] || !route_flush[r][leave_meta[r].part] ||
                     (leave_meta[r].trap == TRAP_KILLED);
      trapped_ok[r] = !leave[r] || (leave_meta[r].trap == TRAP_NONE) || leave_masked[r];
      dest_ok[r] = !leave[r] || (leave_meta[r].trap != TRAP_NONE) ||
                   (leave_meta[r].wr_kind != WR_REG) ||
                   in_region(leave_meta[r].dst_row, part_cfg_i[leave_meta[r].part]);
    end
    for (int p = 0; p < NumParts; p++) begin
      leave_ok[p] = (leaving[p] <= inside_q[p]) && (inside_q[p] <= count_t'(MaxInside));
      lost_ok[p]  = part_busy_i[p] || (inside_q[p] == '0);
    end
    for (int b = 0; b < NumBanks; b++) begin
      read_ok[b] = !rf_rd_req_i[b].valid ||
                   in_region(rf_rd_req_i[b].row, part_cfg_i[rf_rd_req_i[b].part]);
      read_owner_ok[b] = !rf_rd_req_i[b].valid || (inside_q[rf_rd_req_i[b].part] != '0);
    end
    half_one_ok = 1'b1;
    if (int_req_i.valid && int_req_i.half && (int_req_i.meta.trap == TRAP_NONE) &&
        (int_req_i.meta.wr_kind == WR_REG) &&
        !in_region(int_req_i.meta.dst_row, part_cfg_i[int_req_i.meta.part])) begin
      half_one_ok = 1'b0;
    end
    if (fma_req_i.valid && fma_req_i.half && (fma_req_i.meta.trap == TRAP_NONE) &&
        (fma_req_i.meta.wr_kind == WR_REG) &&
        !in_region(fma_req_i.meta.dst_row, part_cfg_i[fma_req_i.meta.part])) begin
      half_one_ok = 1'b0;
    end
  end

  // Find an issue whose rows leave its partition's region
  logic [NumOperands-1:0] src_read;
  logic [NumOperands-1:0][RegIdxW-1:0] src_reg;
  logic issue_outside;

  assign src_read = {issue_i.inst.reads_c, issue_i.inst.reads_b, issue_i.inst.reads_a};
  assign src_reg  = {issue_i.inst.rc, issue_i.inst.rb, issue_i.inst.ra};

  always_comb begin
    issue_outside = (issue_i.inst.wr_kind == WR_REG) &&
                    !in_region(row_of(issue_i.inst.rd, block_table_i[issue_i.slot]),
                               part_cfg_i[issue_i.part]);
    for (int k = 0; k < NumOperands; k++) begin
      if (src_read[k] && !in_region(row_of(src_reg[k], block_table_i[issue_i.slot]),
                                    part_cfg_i[issue_i.part])) begin
        issue_outside = 1'b1;
      end
    end
  end

  logic fault_due_q;
  part_t fault_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_due_q  <= 1'b0;
      fault_part_q <= '0;
    end else begin
      fault_due_q  <= issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside;
      fault_part_q <= issue_i.part;
    end
  end

  logic fault_ok;

  assign fault_ok = (region_fault_i.valid == fault_due_q) &&
                    (!fault_due_q || ((region_fault_i.part == fault_part_q) &&
                                      (region_fault_i.fault == FAULT_REGION)));

`ifdef FORMAL
  // The proof takes the hand-off and the region properties as two tasks
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FLOW_REGION
      assert (leave_ok == '1);
      assert (lost_ok == '1);
      assert (killed_ok == '1);
      assert (trapped_ok == '1);
      assert (read_owner_ok == '1);
`endif
`ifndef FLOW_HANDOFF
      assert (dest_ok == '1);
      assert (half_one_ok);
      assert (read_ok == '1);
      assert (fault_ok);
`endif
    end
  end
`else
  LeaveOnlyInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_ok == '1);
  NoneLostWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_ok == '1);
  KilledWhenFlushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) killed_ok == '1);
  TrappedLeavesEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trapped_ok == '1);
  DestInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dest_ok == '1) && half_one_ok);
  ReadInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_ok == '1) && (read_owner_ok == '1));
  RegionFaultFollowsIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside |=>
      region_fault_i.valid && (region_fault_i.part == $past(issue_i.part)) &&
      (region_fault_i.fault == FAULT_REGION));
  NoRegionFaultOtherwise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside) |=>
      !region_fault_i.valid);
`endif

endmodule
