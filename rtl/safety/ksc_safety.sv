// Safety manager and register map

module ksc_safety
  import ksc_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          psel_i,
    input  logic                                          penable_i,
    input  logic                                          pwrite_i,
    input  logic         [   ApbAddrW-1:0]                paddr_i,
    input  logic         [   ApbDataW-1:0]                pwdata_i,
    input  logic         [   ApbStrbW-1:0]                pstrb_i,
    input  logic         [            2:0]                pprot_i,
    output logic         [   ApbDataW-1:0]                prdata_o,
    output logic                                          pready_o,
    output logic                                          pslverr_o,
    output part_cfg_t    [   NumParts-1:0]                part_cfg_o,
    output logic         [   NumParts-1:0]                part_flush_o,
    output core_cfg_t                                     core_cfg_o,
    output rf_inject_t                                    rf_inject_o,
    output mask_inject_t                                  mask_inject_o,
    input  logic                                          rf_init_done_i,
    input  logic                                          inject_busy_i,
    input  logic         [   NumParts-1:0]                part_resident_i,
    input  logic         [   NumParts-1:0]                part_busy_i,
    input  logic         [   NumParts-1:0]                region_zeroed_i,
    input  fault_evt_t   [NumFaultSrc-1:0]                fault_evt_i,
    input  logic         [   NumParts-1:0]                ecc_corrected_i,
    input  logic         [   NumParts-1:0]                starve_wd_i,
    input  logic         [   NumParts-1:0]                progress_wd_i,
    input  logic         [   NumParts-1:0][  BudgetW-1:0] issued_i,
    input  logic         [   NumParts-1:0][  BudgetW-1:0] reclaimed_i,
    input  logic         [   NumParts-1:0][TagCountW-1:0] tags_held_i,
    output part_status_t [   NumParts-1:0]                fault_status_o,
    output logic         [   NumParts-1:0]                irq_o
);

  `include "ksc_assert.svh"

  // Register offsets
  localparam logic [ApbAddrW-1:0] OffId = 12'h000;
  localparam logic [ApbAddrW-1:0] OffStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] OffScrub = 12'h008;
  localparam logic [ApbAddrW-1:0] OffOwner0 = 12'h00C;
  localparam logic [ApbAddrW-1:0] OffOwner1 = 12'h010;
  localparam logic [ApbAddrW-1:0] OffInjectRf = 12'h014;
  localparam logic [ApbAddrW-1:0] OffInjectMask = 12'h018;
  localparam logic [ApbAddrW-1:0] OffUnowned = 12'h01C;
  localparam logic [ApbAddrW-1:0] OffWindow = 12'h020;

  localparam logic [ApbAddrW-1:0] PartBase = 12'h100;
  localparam int unsigned PartStrideW = 6;

  localparam logic [PartStrideW-1:0] OffCtrl = 6'h00;
  localparam logic [PartStrideW-1:0] OffCmd = 6'h04;
  localparam logic [PartStrideW-1:0] OffState = 6'h08;
  localparam logic [PartStrideW-1:0] OffFault = 6'h0C;
  localparam logic [PartStrideW-1:0] OffBudget = 6'h10;
  localparam logic [PartStrideW-1:0] OffCuMin = 6'h14;
  localparam logic [PartStrideW-1:0] OffTagQuota = 6'h18;
  localparam logic [PartStrideW-1:0] OffRegion = 6'h1C;
  localparam logic [PartStrideW-1:0] OffWdStarve = 6'h20;
  localparam logic [PartStrideW-1:0] OffWdProgress = 6'h24;
  localparam logic [PartStrideW-1:0] OffEccCorrected = 6'h28;
  localparam logic [PartStrideW-1:0] OffIssued = 6'h2C;
  localparam logic [PartStrideW-1:0] OffReclaimed = 6'h30;
  localparam logic [PartStrideW-1:0] OffTags = 6'h34;

  // Reset values and limits
  localparam logic [ApbDataW-1:0] IdValue = 32'h4B53_4301;
  localparam logic [15:0] ScrubReset = 16'd256;
  localparam logic [ApbDataW-1:0] Owner0Reset = 32'h5555_0000;
  localparam logic [ApbDataW-1:0] Owner1Reset = 32'hFFFF_AAAA;
  localparam logic [BudgetW-1:0] BudgetReset = 11'd256;
  localparam logic [CuCountW-1:0] CuMinReset = 4'd2;
  localparam logic [TagCountW-1:0] TagQuotaReset = 7'd16;
  localparam int unsigned RegionStep = 16;
  localparam int unsigned BudgetSumW = BudgetW + 2;
  localparam int unsigned BudgetTotal = WindowCycles;
  localparam int unsigned CuTotal = NumCu;
  localparam int unsigned TagTotal = NumMemTags;
  localparam int unsigned MaxEccBit = EccW - 1;
  localparam int unsigned EccCountW = 16;

  // Fault flag positions
  localparam int unsigned NumFatal = 5;
  localparam int unsigned FlagStarve = 8;
  localparam int unsigned FlagProgress = 9;
  localparam int unsigned FaultW = 10;
  localparam logic [FaultW-1:0] FaultMask = 10'b11_0001_1111;
  localparam int unsigned UnownedMem = 0;
  localparam int unsigned UnownedEcc = 1;

  // Command bits
  localparam int unsigned CmdEnable = 0;
  localparam int unsigned CmdDrain = 1;
  localparam int unsigned CmdKill = 2;

  // Per-partition registers
  typedef struct packed {
    logic [LevelW-1:0]      level;
    logic                   slack_en;
    logic                   irq_en;
    logic [BudgetW-1:0]     budget;
    logic [CuCountW-1:0]    cu_min;
    logic [TagCountW-1:0]   tag_quota;
    logic [BlockCountW-1:0] reg_base;
    logic [BlockCountW-1:0] reg_limit;
    logic [WatchdogW-1:0]   starve_limit;
    logic [WatchdogW-1:0]   progress_limit;
    logic [EccCountW-1:0]   ecc_count;
    logic [FaultW-1:0]      fault;
    fault_class_e           fault_class;
    part_state_e            state;
  } part_reg_t;

  part_reg_t [NumParts-1:0] part_q, part_d;
  logic [15:0] scrub_q, scrub_d;
  logic [2*NumSlots-1:0] owner_q, owner_d;
  logic [1:0] unowned_q, unowned_d;
  logic [WindowW-1:0] window_q;
  rf_inject_t rf_inject_q, rf_inject_d;
  mask_inject_t mask_inject_q, mask_inject_d;
  part_status_t [NumParts-1:0] status_q, status_d;
  logic [NumParts-1:0] irq_q, irq_d;
  logic [NumParts-1:0] flush_q, flush_d;
  logic [NumParts-1:0] clear_pend_q, clear_pend_d;

  // Register the counters and status that the map only reads, so no input reaches prdata_o
  logic [NumParts-1:0][BudgetW-1:0] issued_q;
  logic [NumParts-1:0][BudgetW-1:0] reclaimed_q;
  logic [NumParts-1:0][TagCountW-1:0] tags_held_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      reclaimed_q <= '0;
      tags_held_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      issued_q <= issued_i;
      reclaimed_q <= reclaimed_i;
      tags_held_q <= tags_held_i;
      init_done_q <= rf_init_done_i;
    end
  end

  // Setup phase decode
  logic setup;
  logic [ApbAddrW-1:0] addr;
  logic part_space;
  logic [PartW-1:0] part_sel;
  logic [PartStrideW-1:0] part_off;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] wdata_masked;

  assign setup = psel_i && !penable_i;
  assign addr = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign part_space = (addr[ApbAddrW-1:8] == PartBase[ApbAddrW-1:8]);
  assign part_sel = addr[7:6];
  assign part_off = addr[PartStrideW-1:0];

  // Access phase decode from the address held since the setup phase
  logic access;
  logic write;
  logic pwrite_q;
  logic [ApbAddrW-1:0] addr_q;
  logic acc_space;
  logic [PartW-1:0] acc_sel;
  logic [PartStrideW-1:0] acc_off;

  assign access = psel_i && penable_i;
  assign write = access && pwrite_q;
  assign acc_space = (addr_q[ApbAddrW-1:8] == PartBase[ApbAddrW-1:8]);
  assign acc_sel = addr_q[7:6];
  assign acc_off = addr_q[PartStrideW-1:0];

  // Expand byte strobes
  always_comb begin
    for (int i = 0; i < ApbStrbW; i++) begin
      byte_mask[8*i+:8] = {8{pstrb_i[i]}};
    end
  end

  assign wdata_masked = pwdata_i & byte_mask;

  // Merge a write into a register value
  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] old_value,
                                                input logic [ApbDataW-1:0] new_value,
                                                input logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Register views of one partition
  logic [NumParts-1:0][ApbDataW-1:0] ctrl_view;
  logic [NumParts-1:0][ApbDataW-1:0] region_view;
  logic [NumParts-1:0][ApbDataW-1:0] state_view;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ctrl_view[p] = '0;
      ctrl_view[p][LevelW-1:0] = part_q[p].level;
      ctrl_view[p][4] = part_q[p].slack_en;
      ctrl_view[p][8] = part_q[p].irq_en;
      region_view[p] = '0;
      region_view[p][BlockCountW-1:0] = part_q[p].reg_base;
      region_view[p][16+:BlockCountW] = part_q[p].reg_limit;
      state_view[p] = '0;
      state_view[p][2:0] = part_q[p].state;
      state_view[p][3] = status_q[p].halted;
      state_view[p][6:4] = part_q[p].fault_class;
    end
  end

  // Candidate value of the addressed register after the write
  logic [ApbDataW-1:0] rdata;
  logic [ApbDataW-1:0] cand;
  logic [2*NumSlots-1:0] owner_cand;
  logic [BlockCountW-1:0] base_cand;
  logic [BlockCountW-1:0] limit_cand;

  assign cand = merge(rdata, pwdata_i, byte_mask);
  assign base_cand = cand[BlockCountW-1:0];
  assign limit_cand = cand[16+:BlockCountW];

  always_comb begin
    owner_cand = owner_q;
    if (addr == OffOwner0) begin
      owner_cand[ApbDataW-1:0] = cand;
    end
    if (addr == OffOwner1) begin
      owner_cand[2*ApbDataW-1:ApbDataW] = cand;
    end
  end

  // Sums over partitions with the candidate in place
  logic [BudgetSumW-1:0] budget_sum;
  logic [BudgetSumW-1:0] cu_sum;
  logic [BudgetSumW-1:0] tag_sum;

  always_comb begin
    budget_sum = '0;
    cu_sum = '0;
    tag_sum = '0;
    for (int p = 0; p < NumParts; p++) begin
      if (p == int'(part_sel)) begin
        budget_sum += BudgetSumW'(cand[BudgetW-1:0]);
        cu_sum += BudgetSumW'(cand[CuCountW-1:0]);
        tag_sum += BudgetSumW'(cand[TagCountW-1:0]);
      end else begin
        budget_sum += BudgetSumW'(part_q[p].budget);
        cu_sum += BudgetSumW'(part_q[p].cu_min);
        tag_sum += BudgetSumW'(part_q[p].tag_quota);
      end
    end
  end

  // Region overlap with other non-empty regions
  logic region_overlap;

  always_comb begin
    region_overlap = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      if ((p != int'(part_sel)) && (part_q[p].reg_base != part_q[p].reg_limit) &&
          (base_cand != limit_cand) && (base_cand < part_q[p].reg_limit) &&
          (part_q[p].reg_base < limit_cand)) begin
        region_overlap = 1'b1;
      end
    end
  end

  // Partitions on either side of a slot owner change
  logic [NumParts-1:0] owner_parts;

  always_comb begin
    owner_parts = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (owner_cand[2*s+:PartW] != owner_q[2*s+:PartW]) begin
        owner_parts[owner_q[2*s+:PartW]] = 1'b1;
        owner_parts[owner_cand[2*s+:PartW]] = 1'b1;
      end
    end
  end

  // Apply the state rules at the access phase, because the state can move after the setup phase
  logic [NumParts-1:0] part_disabled;
  logic [NumParts-1:0] owner_parts_q;
  logic owner_refused;
  logic [2:0] cmd;
  logic [2:0] cmd_q;
  logic cmd_refused;
  part_state_e sel_state;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_disabled[p] = (part_q[p].state == PART_DISABLED);
    end
  end

  assign owner_refused = |(owner_parts_q & ~part_disabled);
  assign cmd = wdata_masked[2:0];
  assign sel_state = part_q[acc_sel].state;

  always_comb begin
    unique case (cmd_q)
      3'b000:  cmd_refused = 1'b0;
      3'b001:  cmd_refused = (sel_state != PART_DISABLED);
      3'b010:  cmd_refused = (sel_state != PART_RUNNING);
      3'b100:  cmd_refused = (sel_state != PART_RUNNING) && (sel_state != PART_DRAINING);
      default: cmd_refused = 1'b1;
    endcase
  end

  // Injection check
  logic inject_refused;

  assign inject_refused = (wdata_masked[19:14] > 6'(MaxEccBit)) ||
                          (wdata_masked[26] && (wdata_masked[25:20] > 6'(MaxEccBit)));

  // Read data and register kind
  logic mapped;
  logic read_only;
  logic [ApbDataW-1:0] acc_rdata;
  logic sel_disabled;

  assign sel_disabled = (sel_state == PART_DISABLED);

  // Read both the setup address, for the write candidate, and the held access address
  logic [1:0][ApbAddrW-1:0] mux_addr;
  logic [1:0] mux_space;
  logic [1:0][PartW-1:0] mux_sel;
  logic [1:0][PartStrideW-1:0] mux_off;
  logic [1:0][ApbDataW-1:0] mux_rdata;
  logic [1:0] mux_mapped;
  logic [1:0] mux_read_only;

  assign mux_addr  = {addr_q, addr};
  assign mux_space = {acc_space, part_space};
  assign mux_sel   = {acc_sel, part_sel};
  assign mux_off   = {acc_off, part_off};

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      mux_mapped[k] = 1'b1;
      mux_read_only[k] = 1'b0;
      mux_rdata[k] = '0;
      if (mux_space[k]) begin
        unique case (mux_off[k])
          OffCtrl: mux_rdata[k] = ctrl_view[mux_sel[k]];
          OffCmd: mux_rdata[k] = '0;
          OffState: begin
            mux_rdata[k] = state_view[mux_sel[k]];
            mux_read_only[k] = 1'b1;
          end
          OffFault: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].fault);
          OffBudget: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].budget);
          OffCuMin: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].cu_min);
          OffTagQuota: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].tag_quota);
          OffRegion: mux_rdata[k] = region_view[mux_sel[k]];
          OffWdStarve: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].starve_limit);
          OffWdProgress: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].progress_limit);
          OffEccCorrected: mux_rdata[k] = ApbDataW'(part_q[mux_sel[k]].ecc_count);
          OffIssued: begin
            mux_rdata[k] = ApbDataW'(issued_q[mux_sel[k]]);
            mux_read_only[k] = 1'b1;
          end
          OffReclaimed: begin
            mux_rdata[k] = ApbDataW'(reclaimed_q[mux_sel[k]]);
            mux_read_only[k] = 1'b1;
          end
          OffTags: begin
            mux_rdata[k] = ApbDataW'(tags_held_q[mux_sel[k]]);
            mux_read_only[k] = 1'b1;
          end
          default: mux_mapped[k] = 1'b0;
        endcase
      end else begin
        unique case (mux_addr[k])
          OffId: begin
            mux_rdata[k] = IdValue;
            mux_read_only[k] = 1'b1;
          end
          OffStatus: begin
            mux_rdata[k] = ApbDataW'(init_done_q);
            mux_read_only[k] = 1'b1;
          end
          OffScrub: mux_rdata[k] = ApbDataW'(scrub_q);
          OffOwner0: mux_rdata[k] = owner_q[ApbDataW-1:0];
          OffOwner1: mux_rdata[k] = owner_q[2*ApbDataW-1:ApbDataW];
          OffInjectRf: mux_rdata[k] = '0;
          OffInjectMask: mux_rdata[k] = '0;
          OffUnowned: mux_rdata[k] = ApbDataW'(unowned_q);
          OffWindow: begin
            mux_rdata[k] = ApbDataW'(window_q);
            mux_read_only[k] = 1'b1;
          end
          default: mux_mapped[k] = 1'b0;
        endcase
      end
    end
  end

  assign rdata = mux_rdata[0];
  assign mapped = mux_mapped[0];
  assign read_only = mux_read_only[0];
  assign acc_rdata = mux_rdata[1];

  // Refusal rules that hold from the setup phase to the access phase
  logic refused;
  logic need_disabled;
  logic check_cmd;
  logic check_owner;

  always_comb begin
    refused = 1'b0;
    need_disabled = 1'b0;
    check_cmd = 1'b0;
    check_owner = 1'b0;
    if (part_space) begin
      unique case (part_off)
        OffCmd: check_cmd = 1'b1;
        OffBudget: refused = (budget_sum > BudgetSumW'(BudgetTotal));
        OffCuMin: begin
          need_disabled = 1'b1;
          refused = (cu_sum > BudgetSumW'(CuTotal));
        end
        OffTagQuota: begin
          need_disabled = 1'b1;
          refused = (tag_sum > BudgetSumW'(TagTotal));
        end
        OffRegion: begin
          need_disabled = 1'b1;
          refused = (base_cand > limit_cand) || (limit_cand > BlockCountW'(NumBlocks)) ||
                    region_overlap;
        end
        default: ;
      endcase
    end else begin
      unique case (addr)
        OffOwner0, OffOwner1: check_owner = 1'b1;
        OffInjectRf: refused = inject_refused;
        default: ;
      endcase
    end
  end

  // Hold the decode and the checks for the access phase
  logic static_error_q;
  logic mapped_q;
  logic need_disabled_q;
  logic check_cmd_q;
  logic check_owner_q;
  logic inject_busy_q;
  logic [ApbDataW-1:0] cand_q;

  // Capture without reset, because the core's reset ends a few cycles after the port's and a
  // transfer may start in between. Every access phase follows a setup phase that loads them.
  // The register file's busy flag is taken in the setup phase too, so it never reaches pslverr_o in
  // the same cycle. Its spare queue entry covers the pulse of a write accepted one cycle before.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      pwrite_q <= pwrite_i;
      addr_q <= addr;
      static_error_q <= !pprot_i[0] || !mapped || read_only || refused;
      mapped_q <= mapped;
      need_disabled_q <= need_disabled;
      check_cmd_q <= check_cmd;
      check_owner_q <= check_owner;
      inject_busy_q <= (addr == OffInjectRf) && inject_busy_i;
      owner_parts_q <= owner_parts;
      cmd_q <= cmd;
      cand_q <= cand;
    end
  end

  // Accepted write and its error
  logic write_error;
  logic write_ok;
  logic [BlockCountW-1:0] base_new;
  logic [BlockCountW-1:0] limit_new;
  logic [2*NumSlots-1:0] owner_new;

  assign write_error = static_error_q || (need_disabled_q && !sel_disabled) ||
                       (check_cmd_q && cmd_refused) || (check_owner_q && owner_refused) ||
                       inject_busy_q;
  assign write_ok = write && !write_error;

  assign pready_o = 1'b1;
  assign prdata_o = (access && !pwrite_q && mapped_q) ? acc_rdata : '0;
  assign pslverr_o = access && (pwrite_q ? write_error : !mapped_q);

  // Written values, stable since the setup phase
  assign base_new = cand_q[BlockCountW-1:0];
  assign limit_new = cand_q[16+:BlockCountW];

  always_comb begin
    owner_new = owner_q;
    if (addr_q == OffOwner0) begin
      owner_new[ApbDataW-1:0] = cand_q;
    end
    if (addr_q == OffOwner1) begin
      owner_new[2*ApbDataW-1:ApbDataW] = cand_q;
    end
  end

  // Write strobes per register
  logic [NumParts-1:0] wr_part;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      wr_part[p] = write_ok && acc_space && (acc_sel == PartW'(p));
    end
  end

  // Fault events per partition
  logic [NumParts-1:0][FaultW-1:0] fault_set;
  logic [NumParts-1:0] fatal_evt;
  fault_class_e [NumParts-1:0] first_class;
  logic [1:0] unowned_set;
  logic [NumParts-1:0] region_idle;
  logic [NumFaultSrc-1:0] maint_src;
  logic [NumFaultSrc-1:0] evt_unowned;

  // Treat a scrub or verify report of a partition that does not run yet, or still clears its
  // region, as a report of an unowned row
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      region_idle[p] = (part_q[p].state == PART_DISABLED) || clear_pend_q[p];
    end
    for (int i = 0; i < NumFaultSrc; i++) begin
      maint_src[i] = (i == FaultSrcRfScrub) || (i == FaultSrcRfVerify);
      evt_unowned[i] = fault_evt_i[i].unowned || (maint_src[i] && region_idle[fault_evt_i[i].part]);
    end
  end

  always_comb begin
    fault_set   = '0;
    fatal_evt   = '0;
    first_class = '{default: FAULT_NONE};
    unowned_set = '0;
    for (int i = NumFaultSrc - 1; i >= 0; i--) begin
      if (fault_evt_i[i].valid) begin
        if (evt_unowned[i]) begin
          if (i == FaultSrcMem) begin
            unowned_set[UnownedMem] = 1'b1;
          end else begin
            unowned_set[UnownedEcc] = 1'b1;
          end
        end else if (fault_evt_i[i].fault != FAULT_NONE) begin
          fault_set[fault_evt_i[i].part][int'(fault_evt_i[i].fault)-1] = 1'b1;
          fatal_evt[fault_evt_i[i].part] = 1'b1;
          first_class[fault_evt_i[i].part] = fault_evt_i[i].fault;
        end
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      fault_set[p][FlagStarve]   = starve_wd_i[p];
      fault_set[p][FlagProgress] = progress_wd_i[p];
    end
  end

  // Next global register values
  always_comb begin
    scrub_d = scrub_q;
    owner_d = owner_q;
    unowned_d = unowned_q;
    rf_inject_d = '0;
    mask_inject_d = '0;
    if (write_ok && !acc_space) begin
      unique case (addr_q)
        OffScrub: scrub_d = cand_q[15:0];
        OffOwner0, OffOwner1: owner_d = owner_new;
        OffInjectRf: begin
          rf_inject_d.valid = 1'b1;
          rf_inject_d.bank = wdata_masked[1:0];
          rf_inject_d.row = wdata_masked[8:2];
          rf_inject_d.word = wdata_masked[13:9];
          rf_inject_d.bit0 = wdata_masked[19:14];
          rf_inject_d.bit1 = wdata_masked[25:20];
          rf_inject_d.two_bits = wdata_masked[26];
          rf_inject_d.verify = wdata_masked[27];
        end
        OffInjectMask: begin
          mask_inject_d.valid = 1'b1;
          mask_inject_d.slot = wdata_masked[4:0];
          mask_inject_d.on_stack = wdata_masked[5];
          mask_inject_d.entry = wdata_masked[9:6];
        end
        OffUnowned: unowned_d = unowned_q & ~wdata_masked[1:0];
        default: ;
      endcase
    end
    unowned_d = unowned_d | unowned_set;
  end

  // Next partition register values and state
  always_comb begin
    part_d = part_q;
    for (int p = 0; p < NumParts; p++) begin
      // Apply the register write
      if (wr_part[p]) begin
        unique case (acc_off)
          OffCtrl: begin
            part_d[p].level = cand_q[LevelW-1:0];
            part_d[p].slack_en = cand_q[4];
            part_d[p].irq_en = cand_q[8];
          end
          OffFault: part_d[p].fault = part_q[p].fault & ~(wdata_masked[FaultW-1:0] & FaultMask);
          OffBudget: part_d[p].budget = cand_q[BudgetW-1:0];
          OffCuMin: part_d[p].cu_min = cand_q[CuCountW-1:0];
          OffTagQuota: part_d[p].tag_quota = cand_q[TagCountW-1:0];
          OffRegion: begin
            part_d[p].reg_base  = base_new;
            part_d[p].reg_limit = limit_new;
          end
          OffWdStarve: part_d[p].starve_limit = cand_q[WatchdogW-1:0];
          OffWdProgress: part_d[p].progress_limit = cand_q[WatchdogW-1:0];
          OffEccCorrected: part_d[p].ecc_count = '0;
          default: ;
        endcase
      end

      // Count corrected errors, saturating
      if (ecc_corrected_i[p] && !(wr_part[p] && (acc_off == OffEccCorrected)) &&
          (part_q[p].ecc_count != '1)) begin
        part_d[p].ecc_count = part_q[p].ecc_count + 1'b1;
      end

      // Record faults, which win over a clear in the same cycle
      part_d[p].fault = part_d[p].fault | fault_set[p];
      if (fatal_evt[p] && (part_q[p].fault_class == FAULT_NONE)) begin
        part_d[p].fault_class = first_class[p];
      end else if (part_d[p].fault[NumFatal-1:0] == '0) begin
        part_d[p].fault_class = FAULT_NONE;
      end

      // Step the partition state
      unique case (part_q[p].state)
        PART_DISABLED: begin
          if (wr_part[p] && (acc_off == OffCmd) && cmd_q[CmdEnable]) begin
            part_d[p].state = PART_RUNNING;
          end
        end
        PART_RUNNING: begin
          if (fatal_evt[p]) begin
            part_d[p].state = PART_HALTING;
          end else if (wr_part[p] && (acc_off == OffCmd) && cmd_q[CmdKill]) begin
            part_d[p].state = PART_KILLING;
          end else if (wr_part[p] && (acc_off == OffCmd) && cmd_q[CmdDrain]) begin
            part_d[p].state = PART_DRAINING;
          end
        end
        PART_DRAINING: begin
          if (fatal_evt[p]) begin
            part_d[p].state = PART_HALTING;
          end else if (wr_part[p] && (acc_off == OffCmd) && cmd_q[CmdKill]) begin
            part_d[p].state = PART_KILLING;
          end else if (!part_resident_i[p]) begin
            part_d[p].state = PART_DISABLED;
          end
        end
        PART_KILLING: begin
          if (fatal_evt[p]) begin
            part_d[p].state = PART_HALTING;
          end else if (!part_resident_i[p] && !part_busy_i[p]) begin
            part_d[p].state = PART_DISABLED;
          end
        end
        PART_HALTING: begin
          if (!part_resident_i[p] && !part_busy_i[p]) begin
            part_d[p].state = PART_HALTED;
          end
        end
        PART_HALTED: begin
          if (part_d[p].fault[NumFatal-1:0] == '0) begin
            part_d[p].state = PART_DISABLED;
          end
        end
        default: part_d[p].state = PART_DISABLED;
      endcase
    end
  end

  // Hold the clear-pending flag from the enable until the slot manager has cleared the region, or
  // until a kill or halt during the clear has ended
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      clear_pend_d[p] = ((part_q[p].state == PART_DISABLED) && (part_d[p].state == PART_RUNNING)) ||
                        (clear_pend_q[p] && !region_zeroed_i[p] &&
                         (part_q[p].state != PART_DISABLED) && (part_q[p].state != PART_HALTED));
    end
  end

  // Registered status and interrupts
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      status_d[p].state = part_d[p].state;
      status_d[p].halted = (part_d[p].state == PART_HALTING) || (part_d[p].state == PART_HALTED);
      status_d[p].fault = part_d[p].fault_class;
      irq_d[p] = part_d[p].irq_en && (part_d[p].fault != '0);
      flush_d[p] = (part_d[p].state == PART_KILLING) || (part_d[p].state == PART_HALTING);
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        part_q[p] <= '{
            level: '0,
            slack_en: 1'b0,
            irq_en: 1'b0,
            budget: BudgetReset,
            cu_min: CuMinReset,
            tag_quota: TagQuotaReset,
            reg_base: BlockCountW'(RegionStep * p),
            reg_limit: BlockCountW'(RegionStep * (p + 1)),
            starve_limit: '0,
            progress_limit: '0,
            ecc_count: '0,
            fault: '0,
            fault_class: FAULT_NONE,
            state: PART_DISABLED
        };
      end
      scrub_q <= ScrubReset;
      owner_q <= {Owner1Reset, Owner0Reset};
      unowned_q <= '0;
      window_q <= '0;
      rf_inject_q <= '0;
      mask_inject_q <= '0;
      status_q <= '0;
      irq_q <= '0;
      flush_q <= '0;
      clear_pend_q <= '0;
    end else begin
      part_q <= part_d;
      scrub_q <= scrub_d;
      owner_q <= owner_d;
      unowned_q <= unowned_d;
      window_q <= window_q + 1'b1;
      rf_inject_q <= rf_inject_d;
      mask_inject_q <= mask_inject_d;
      status_q <= status_d;
      irq_q <= irq_d;
      flush_q <= flush_d;
      clear_pend_q <= clear_pend_d;
    end
  end

  // Configuration outputs
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_cfg_o[p].state = part_q[p].state;
      part_cfg_o[p].level = part_q[p].level;
      part_cfg_o[p].budget = part_q[p].budget;
      part_cfg_o[p].slack_en = part_q[p].slack_en;
      part_cfg_o[p].cu_min = part_q[p].cu_min;
      part_cfg_o[p].tag_quota = part_q[p].tag_quota;
      part_cfg_o[p].reg_base = part_q[p].reg_base;
      part_cfg_o[p].reg_limit = part_q[p].reg_limit;
      part_cfg_o[p].starve_limit = part_q[p].starve_limit;
      part_cfg_o[p].progress_limit = part_q[p].progress_limit;
    end
    for (int s = 0; s < NumSlots; s++) begin
      core_cfg_o.slot_owner[s] = owner_q[2*s+:PartW];
    end
    core_cfg_o.scrub_interval = scrub_q;
  end

  assign rf_inject_o = rf_inject_q;
  assign mask_inject_o = mask_inject_q;
  assign part_flush_o = flush_q;
  assign fault_status_o = status_q;
  assign irq_o = irq_q;

  // Word-aligned access ignores the low address bits, and only PPROT[0] is checked. The
  // register kind of the held address is already in the registered checks.
  logic unused_inputs;
  assign unused_inputs = ^{paddr_i[1:0], pprot_i[2:1], wdata_masked[ApbDataW-1:28],
                           mux_mapped[1], mux_read_only[1]};

  // Budgets held now
  logic [BudgetSumW-1:0] budget_held;

  always_comb begin
    budget_held = '0;
    for (int p = 0; p < NumParts; p++) begin
      budget_held += BudgetSumW'(part_q[p].budget);
    end
  end

  // Events of the maintenance reads per partition
  logic [NumFaultSrc-1:0] evt_valid;
  logic [NumParts-1:0][NumFaultSrc-1:0] maint_hit;
  logic [NumParts-1:0] fatal_unchanged;
  logic scrub_turned;
  logic verify_turned;

  always_comb begin
    for (int i = 0; i < NumFaultSrc; i++) begin
      evt_valid[i] = fault_evt_i[i].valid;
      for (int p = 0; p < NumParts; p++) begin
        maint_hit[p][i] = maint_src[i] && evt_valid[i] && (fault_evt_i[i].part == PartW'(p));
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      fatal_unchanged[p] = (part_d[p].fault[NumFatal-1:0] & ~part_q[p].fault[NumFatal-1:0]) == '0;
    end
  end

  assign scrub_turned = evt_valid[FaultSrcRfScrub] && !fault_evt_i[FaultSrcRfScrub].unowned &&
                        evt_unowned[FaultSrcRfScrub];
  assign verify_turned = evt_valid[FaultSrcRfVerify] && !fault_evt_i[FaultSrcRfVerify].unowned &&
                         evt_unowned[FaultSrcRfVerify];

  // Invariants of the register map
  `KSC_ASSERT(BudgetSumInRange, budget_held <= BudgetSumW'(BudgetTotal))
  `KSC_ASSERT(InjectFollowsWrite, rf_inject_q.valid == $past
              (write_ok && !acc_space && (addr_q == OffInjectRf)))
  `KSC_ASSERT(NoWriteWhileUnprivileged, write && !pprot_i[0] |-> !write_ok)
  `KSC_ASSERT(AccessHeldAddress, access |-> (addr_q == addr) && (pwrite_q == pwrite_i))
  `KSC_ASSERT_KNOWN(PslverrKnown, pslverr_o)
  `KSC_COVER(ScrubReportUnowned, scrub_turned)
  `KSC_COVER(VerifyReportUnowned, verify_turned)

  for (genvar p = 0; p < NumParts; p++) begin : g_part_check
    `KSC_ASSERT(StateLegal,
                part_q[p].state inside {PART_DISABLED, PART_RUNNING, PART_DRAINING,
                                                     PART_KILLING, PART_HALTING, PART_HALTED})
    `KSC_ASSERT(RegionOrdered, part_q[p].reg_base <= part_q[p].reg_limit)
    `KSC_ASSERT(RegionInRange, part_q[p].reg_limit <= BlockCountW'(NumBlocks))
    `KSC_ASSERT(FatalEventHalts,
                fatal_evt[p] && (part_q[p].state inside {PART_RUNNING,
                PART_DRAINING, PART_KILLING}) |=> part_q[p].state == PART_HALTING)
    `KSC_ASSERT(
        FaultFlagsSeenNextCycle,
        fault_set[p] != '0 |=> (part_q[p].fault & $past(fault_set[p])) == $past(fault_set[p]))
    `KSC_ASSERT(StatusMatchesState, status_q[p].state == part_q[p].state)
    `KSC_ASSERT(IrqFollowsFlags, irq_q[p] == (part_q[p].irq_en && (part_q[p].fault != '0)))
    `KSC_ASSERT(FlushFollowsState,
                flush_q[p] == (part_q[p].state inside {PART_KILLING, PART_HALTING}))
    `KSC_ASSERT_IF(IdleRegionNotFatal,
                   region_idle[p] && ((evt_valid & ~maint_src) == '0) && (maint_hit[p] != '0),
                   fatal_unchanged[p] && (part_d[p].state != PART_HALTING) && unowned_d[UnownedEcc])
    `KSC_ASSERT(ClearPendingUntilZeroed,
                (part_q[p].state inside {PART_RUNNING, PART_DRAINING}) && !region_zeroed_i[p]
                |-> clear_pend_q[p])
  end

endmodule
