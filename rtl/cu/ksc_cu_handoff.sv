// Collector hand-off to the pipes

`include "ksc_assert.svh"

module ksc_cu_handoff
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter  int unsigned Units = NumCu,
    parameter  int unsigned Parts = NumParts,
    localparam int unsigned UnitW = $clog2(Units)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  rank_t                                    rank_i,
    input  logic        [Parts-1:0]                  flush_i,
    input  logic        [Units-1:0]                  ready_i,
    input  logic        [Units-1:0]                  mem_behind_i,
    input  logic        [Units-1:0][      Units-1:0] beats_i,
    input  unit_info_t  [Units-1:0]                  info_i,
    input  logic        [Units-1:0]                  killed_i,
    input  trap_cause_e [Units-1:0]                  trap_i,
    input  mask_t       [Units-1:0]                  exec_i,
    input  mask_t       [Units-1:0]                  pa_i,
    input  mask_t       [Units-1:0]                  pb_i,
    input  warp_data_t  [Units-1:0][NumOperands-1:0] data_i,
    output logic        [Units-1:0]                  released_o,
    output logic        [Units-1:0]                  mem_pick_o,
    output pipe_req_t                                int_req_o,
    output pipe_req_t                                fma_req_o,
    output pipe_drop_t                               int_drop_o,
    output pipe_drop_t                               fma_drop_o,
    input  pool_credit_t                             int_pool_credit_i,
    input  pool_credit_t                             fma_pool_credit_i,
    output mem_in_t                                  mem_in_o,
    output ctrl_in_t                                 ctrl_in_o,
    output logic        [Parts-1:0]                  part_busy_o
);

  localparam int unsigned NumStaging = 2;
  localparam int unsigned StagingInt = 0;
  localparam int unsigned StagingFma = 1;
  localparam pipe_e StagingPipe[NumStaging] = '{PIPE_INT, PIPE_FMA};
  localparam int unsigned StagingStages[NumStaging] = '{IntStages, FmaStages};

  typedef logic [Units-1:0] unit_set_t;

  // Encode a one-hot unit set
  function automatic logic [UnitW-1:0] index_of(input unit_set_t onehot);
    logic [UnitW-1:0] index;
    index = '0;
    for (int u = 0; u < Units; u++) begin
      if (onehot[u]) begin
        index = UnitW'(u);
      end
    end
    return index;
  endfunction

  // Build the facts that travel to retirement
  // A unit hands off no earlier than two cycles after issue, so its late checks are in trap_i by
  // then and the parity input stays off the hand-off ports. A flush turns every cause but a fault
  // into a kill, so that the instruction whose read halted the partition retires as the fault.
  meta_t [Units-1:0] unit_meta;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      unit_meta[u] = info_i[u].meta;
      unit_meta[u].trap = (killed_i[u] && (trap_i[u] != TRAP_FAULT)) ? TRAP_KILLED : trap_i[u];
    end
  end

  // Choose one unit per route
  // A unit asks for a staging queue only while a place of its own class is free there, so a
  // reclaimed unit waiting for the reclaim place never holds back an in-budget push. A killed
  // reclaimed unit asks only while the drop register can take it.
  unit_set_t mem_req, ctrl_req, mem_pick, ctrl_pick;
  unit_set_t reclaimed, dropped;
  unit_set_t [NumStaging-1:0] stage_req, stage_pick;
  logic [NumStaging-1:0] stage_ready, stage_reclaim_ready, stage_drop_ready;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      reclaimed[u] = info_i[u].meta.reclaimed;
      dropped[u] = reclaimed[u] && killed_i[u];
      for (int s = 0; s < NumStaging; s++) begin
        stage_req[s][u] = ready_i[u] && (info_i[u].pipe == StagingPipe[s]) &&
                          (!reclaimed[u] ? stage_ready[s] :
                           dropped[u] ? stage_drop_ready[s] : stage_reclaim_ready[s]);
      end
      mem_req[u]  = ready_i[u] && (info_i[u].pipe == PIPE_MEM) && !mem_behind_i[u];
      ctrl_req[u] = ready_i[u] && (info_i[u].pipe == PIPE_CTRL);
    end
    released_o = stage_pick[StagingInt] | stage_pick[StagingFma] | mem_pick | ctrl_pick;
  end

  // Grant each route to its best-ranked requester
  for (genvar s = 0; s < NumStaging; s++) begin : g_stage_choose
    ksc_cu_choose #(
        .Units(Units)
    ) u_choose (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (stage_req[s]),
        .wins_i (beats_i),
        .grant_o(stage_pick[s])
    );
  end

  ksc_cu_choose #(
      .Units(Units)
  ) u_mem_choose (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mem_req),
      .wins_i (beats_i),
      .grant_o(mem_pick)
  );

  ksc_cu_choose #(
      .Units(Units)
  ) u_ctrl_choose (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ctrl_req),
      .wins_i (beats_i),
      .grant_o(ctrl_pick)
  );

  assign mem_pick_o = mem_pick;

  // Push into the staging queue of each pipe
  pipe_req_t [NumStaging-1:0] stage_out;
  pipe_drop_t [NumStaging-1:0] stage_drop;
  pool_credit_t [NumStaging-1:0] pool_credit;
  logic [NumStaging-1:0][Parts-1:0] stage_part_busy;

  assign pool_credit = {fma_pool_credit_i, int_pool_credit_i};

  for (genvar s = 0; s < NumStaging; s++) begin : g_staging
    logic [UnitW-1:0] unit;

    assign unit = index_of(stage_pick[s]);

    ksc_cu_staging #(
        .Stages(StagingStages[s]),
        .Parts (Parts)
    ) u_staging (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rank_i       (rank_i),
        .part_flush_i (flush_i),
        .push_valid_i (stage_pick[s] != '0),
        .push_reclaimed_i((stage_pick[s] & reclaimed) != '0),
        .push_drop_i  ((stage_pick[s] & dropped) != '0),
        .push_ready_o (stage_ready[s]),
        .push_reclaim_ready_o(stage_reclaim_ready[s]),
        .push_drop_ready_o(stage_drop_ready[s]),
        .push_meta_i  (unit_meta[unit]),
        .push_opcode_i(info_i[unit].opcode),
        .push_func_i  (info_i[unit].func),
        .push_rm_i    (info_i[unit].rm),
        .push_neg_a_i (info_i[unit].neg_a),
        .push_neg_c_i (info_i[unit].neg_c),
        .push_exec_i  (exec_i[unit]),
        .push_pa_i    (pa_i[unit]),
        .push_pb_i    (pb_i[unit]),
        .push_a_i     (data_i[unit][OpA]),
        .push_b_i     (data_i[unit][OpB]),
        .push_c_i     (data_i[unit][OpC]),
        .req_o        (stage_out[s]),
        .drop_o       (stage_drop[s]),
        .pool_credit_i(pool_credit[s]),
        .part_busy_o  (stage_part_busy[s])
    );
  end

  assign int_req_o = stage_out[StagingInt];
  assign fma_req_o = stage_out[StagingFma];
  assign int_drop_o = stage_drop[StagingInt];
  assign fma_drop_o = stage_drop[StagingFma];

  // Hand memory instructions to the partition's memory queue
  // A trapped instruction leaves with an empty mask so nothing downstream acts on it.
  logic [UnitW-1:0] mem_unit;
  meta_t mem_meta;

  assign mem_unit = index_of(mem_pick);
  assign mem_meta = unit_meta[mem_unit];

  always_comb begin
    mem_in_o = '0;
    mem_in_o.valid = (mem_pick != '0);
    mem_in_o.meta = mem_meta;
    mem_in_o.opcode = info_i[mem_unit].opcode;
    mem_in_o.imm = info_i[mem_unit].imm;
    mem_in_o.mask = (mem_meta.trap == TRAP_NONE) ? exec_i[mem_unit] : '0;
    mem_in_o.addr = data_i[mem_unit][OpA];
    mem_in_o.data = data_i[mem_unit][OpB];
  end

  // Hand control and trapping instructions to the divergence unit through a register
  logic [UnitW-1:0] ctrl_unit;
  ctrl_in_t ctrl_q, ctrl_d;

  assign ctrl_unit = index_of(ctrl_pick);

  always_comb begin
    ctrl_d = '0;
    ctrl_d.valid = (ctrl_pick != '0);
    ctrl_d.meta = unit_meta[ctrl_unit];
    ctrl_d.opcode = info_i[ctrl_unit].opcode;
    ctrl_d.imm = info_i[ctrl_unit].imm;
    ctrl_d.exec = exec_i[ctrl_unit];
    ctrl_d.active = info_i[ctrl_unit].active;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // Kill an instruction whose partition is flushed while it waits in the register, keeping a fault
  always_comb begin
    ctrl_in_o = ctrl_q;
    if (flush_i[ctrl_q.meta.part] && (ctrl_q.meta.trap != TRAP_FAULT)) begin
      ctrl_in_o.meta.trap = TRAP_KILLED;
    end
    if (ctrl_in_o.meta.trap != TRAP_NONE) begin
      ctrl_in_o.exec = '0;
    end
  end

  // Report partitions held in the staging queues and the control register
  always_comb begin
    part_busy_o = stage_part_busy[StagingInt] | stage_part_busy[StagingFma];
    if (ctrl_q.valid) begin
      part_busy_o[ctrl_q.meta.part] = 1'b1;
    end
  end

  `KSC_ASSERT(SinglePipeHandoff_A, $onehot0(stage_pick[StagingInt]) && $onehot0
              (stage_pick[StagingFma]) && $onehot0(mem_pick) && $onehot0(ctrl_pick))

endmodule
