// Writeback retire and register region properties

module ksc_writeback_flow_props
  import ksc_pkg::*;
#(
    // Clear where the bench has no partition regions, so that only the clean retire is checked
    parameter bit CheckRegion = 1'b1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input part_cfg_t  [ NumParts-1:0]   part_cfg_i,
    input pipe_rsp_t                    int_rsp_i,
    input pipe_rsp_t                    fma_rsp_i,
    input pipe_drop_t                   int_drop_i,
    input pipe_drop_t                   fma_drop_i,
    input pool_credit_t                 int_pool_credit_i,
    input pool_credit_t                 fma_pool_credit_i,
    input logic       [ NumBanks-1:0]   ld_wr_free_i,
    input logic       [ NumBanks-1:0]   ld_wr_reclaim_free_i,
    input logic       [ NumBanks-1:0]   clr_ready_i,
    input rf_wr_t     [ NumBanks-1:0]   rf_wr_i,
    input pred_wr_t   [NumPredWr-1:0]   pred_wr_i,
    input sb_clr_t                      int_sb_clr_i,
    input sb_clr_t                      fma_sb_clr_i,
    input retire_t                      int_retire_i,
    input retire_t                      fma_retire_i,
    input logic       [ NumParts-1:0]   part_flush_i,
    input logic       [ NumParts-1:0]   part_busy_i
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned CountW = 4;
  localparam int unsigned DropCountW = $clog2(DropPoolEntries + 1);
  localparam int unsigned Entries = PoolEntries + ReclaimPoolEntries + DropPoolEntries;
  localparam int unsigned RegionW = RowW + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [DropCountW-1:0] drop_count_t;

  function automatic logic in_region(input logic [RowW-1:0] row, input part_cfg_t cfg);
    return (RegionW'(row) >= {cfg.reg_base, 1'b0}) && (RegionW'(row) < {cfg.reg_limit, 1'b0});
  endfunction

  // Results and drops arriving and retiring on the INT and FMA lanes
  logic [NumLanes-1:0] arrive;
  meta_t [NumLanes-1:0] arrive_meta;
  pipe_drop_t [NumLanes-1:0] drop;
  retire_t [NumLanes-1:0] retire;
  sb_clr_t [NumLanes-1:0] released;
  pool_credit_t [NumLanes-1:0] credit;

  assign arrive[0] = int_rsp_i.valid && !int_rsp_i.half;
  assign arrive[1] = fma_rsp_i.valid && !fma_rsp_i.half;
  assign arrive_meta[0] = int_rsp_i.meta;
  assign arrive_meta[1] = fma_rsp_i.meta;
  assign drop[0] = int_drop_i;
  assign drop[1] = fma_drop_i;
  assign retire[0] = int_retire_i;
  assign retire[1] = fma_retire_i;
  assign released[0] = int_sb_clr_i;
  assign released[1] = fma_sb_clr_i;
  assign credit[0] = int_pool_credit_i;
  assign credit[1] = fma_pool_credit_i;

  // Count each partition's results and drops between arrival and retire
  count_t [NumParts-1:0] pending_q, pending_d;
  count_t [NumParts-1:0] retiring;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      retiring[p]  = '0;
      pending_d[p] = pending_q[p];
      for (int k = 0; k < NumLanes; k++) begin
        retiring[p] += count_t'(retire[k].valid && (retire[k].part == part_t'(p)));
        pending_d[p] += count_t'(arrive[k] && (arrive_meta[k].part == part_t'(p)));
        pending_d[p] += count_t'(drop[k].valid && (drop[k].meta.part == part_t'(p)));
      end
      pending_d[p] -= retiring[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // Count each partition's results that arrived with a fault and those that retire as one
  count_t [NumParts-1:0] faults_q, faults_d;
  count_t [NumParts-1:0] faulting;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      faulting[p] = '0;
      faults_d[p] = faults_q[p];
      for (int k = 0; k < NumLanes; k++) begin
        faulting[p] += count_t'(retire[k].valid && (retire[k].part == part_t'(p)) &&
                                (retire[k].cause == TRAP_FAULT));
        faults_d[p] += count_t'(arrive[k] && (arrive_meta[k].part == part_t'(p)) &&
                                (arrive_meta[k].trap == TRAP_FAULT));
        faults_d[p] += count_t'(drop[k].valid && (drop[k].meta.part == part_t'(p)) &&
                                (drop[k].meta.trap == TRAP_FAULT));
      end
      faults_d[p] -= faulting[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faults_q <= '0;
    end else begin
      faults_q <= faults_d;
    end
  end

  // Count each pool's drops of each partition whose drop credit has not gone out
  drop_count_t [NumLanes-1:0][NumParts-1:0] drops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else begin
      for (int k = 0; k < NumLanes; k++) begin
        for (int p = 0; p < NumParts; p++) begin
          drops_q[k][p] <= drops_q[k][p]
              + drop_count_t'(drop[k].valid && (drop[k].meta.part == part_t'(p)))
              - drop_count_t'(credit[k].drop && (retire[k].part == part_t'(p)));
        end
      end
    end
  end

  // Remember the flushes of the last cycle, because every output of the writeback is registered and
  // shows the drain of the cycle before
  logic [NumParts-1:0] last_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_flush_q <= '0;
    end else begin
      last_flush_q <= part_flush_i;
    end
  end

  // Check each retire lane
  logic [NumParts-1:0] retire_ok;
  logic [NumParts-1:0] lost_ok;
  logic [NumParts-1:0] fault_ok;
  logic [NumParts-1:0] fault_kept_ok;
  logic [NumLanes-1:0] killed_ok;
  logic [NumLanes-1:0] credit_ok;
  logic [NumLanes-1:0] drop_credit_ok;
  logic [NumLanes-1:0] release_ok;
  logic [NumLanes-1:0] pred_ok;
  logic [NumLanes-1:0] clean_reg;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      retire_ok[p] = (retiring[p] <= pending_q[p]) &&
                     (pending_q[p] <= count_t'(NumLanes * Entries));
      lost_ok[p]   = part_busy_i[p] || (pending_q[p] == retiring[p]);
      fault_ok[p]  = (faulting[p] <= faults_q[p]) && (faults_q[p] <= pending_q[p]);
      fault_kept_ok[p] = part_busy_i[p] || (faults_q[p] == faulting[p]);
    end
    for (int k = 0; k < NumLanes; k++) begin
      killed_ok[k] = !retire[k].valid || !last_flush_q[retire[k].part] ||
                     (retire[k].cause == TRAP_KILLED) || (retire[k].cause == TRAP_FAULT);
      credit_ok[k] = retire[k].valid ?
                     ((2'(credit[k].ordinary) + 2'(credit[k].reclaim) + 2'(credit[k].drop) ==
                       2'd1) && (credit[k].ordinary == !retire[k].reclaimed)) : (credit[k] == '0);
      drop_credit_ok[k] = !credit[k].drop ||
                          ((drops_q[k][retire[k].part] != '0) &&
                           ((retire[k].cause == TRAP_KILLED) || (retire[k].cause == TRAP_FAULT)));
      for (int p = 0; p < NumParts; p++) begin
        drop_count_t leaving_now;
        leaving_now = drop_count_t'(credit[k].drop && (retire[k].part == part_t'(p)));
        if (!part_busy_i[p] && (drops_q[k][p] != leaving_now)) drop_credit_ok[k] = 1'b0;
      end
      release_ok[k] = !released[k].valid ||
                      (retire[k].valid && (released[k].slot == retire[k].slot));
      clean_reg[k] = retire[k].valid && (retire[k].cause == TRAP_NONE) &&
                     released[k].valid && (released[k].kind == WR_REG);
      pred_ok[k] = !pred_wr_i[k].valid ||
                   (retire[k].valid && (retire[k].cause == TRAP_NONE) && released[k].valid &&
                    (released[k].kind == WR_PRED) && (pred_wr_i[k].slot == retire[k].slot));
    end
  end

  // Match every result write to a clean register retire whose region holds the row
  logic [NumBanks-1:0] result_write;
  logic [NumBanks-1:0] write_ok;
  logic [2:0] result_writes;
  logic [2:0] clean_retires;

  always_comb begin
    result_writes = '0;
    clean_retires = 3'(clean_reg[0]) + 3'(clean_reg[1]);
    for (int b = 0; b < NumBanks; b++) begin
      // A free pulse marks a held load write, or a dropped one beside a result write that is then
      // left unchecked here
      result_write[b] = rf_wr_i[b].valid && !ld_wr_free_i[b] && !ld_wr_reclaim_free_i[b] &&
                        !clr_ready_i[b];
      result_writes += 3'(result_write[b]);
      write_ok[b] = !result_write[b];
      for (int k = 0; k < NumLanes; k++) begin
        if (clean_reg[k] &&
            (!CheckRegion || in_region(rf_wr_i[b].row, part_cfg_i[retire[k].part]))) begin
          write_ok[b] = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (retire_ok == '1);
      assert (lost_ok == '1);
      assert (killed_ok == '1);
      assert (fault_ok == '1);
      assert (fault_kept_ok == '1);
      assert (credit_ok == '1);
      assert (drop_credit_ok == '1);
      assert (release_ok == '1);
      assert (pred_ok == '1);
      assert (write_ok == '1);
      assert (result_writes <= clean_retires);
    end
  end
`else
  RetireOnlyPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ok == '1);
  NoneLostWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_ok == '1);
  KilledWhenFlushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) killed_ok == '1);
  FaultOnlyWhenArrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_ok == '1);
  FaultKeptOverKill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_kept_ok == '1);
  CreditWithRetire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_ok == '1);
  DropCreditPerDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_credit_ok == '1);
  ReleaseWithRetire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok == '1);
  PredWriteWithCleanRetire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_ok == '1);
  ResultWriteInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_ok == '1) && (result_writes <= clean_retires));
`endif

endmodule
