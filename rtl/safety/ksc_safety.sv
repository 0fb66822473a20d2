// Safety manager and register map

module ksc_safety
  import ksc_pkg::*;
#(
    parameter int unsigned SubCores = 1
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      psel_i,
    input  logic                                                      penable_i,
    input  logic                                                      pwrite_i,
    input  logic         [ApbAddrW-1:0]                               paddr_i,
    input  logic         [ApbDataW-1:0]                               pwdata_i,
    input  logic         [ApbStrbW-1:0]                               pstrb_i,
    input  logic         [         2:0]                               pprot_i,
    output logic         [ApbDataW-1:0]                               prdata_o,
    output logic                                                      pready_o,
    output logic                                                      pslverr_o,
    output part_cfg_t    [NumParts-1:0]                               part_cfg_o,
    output logic         [NumParts-1:0]                               part_flush_o,
    output core_cfg_t    [SubCores-1:0]                               core_cfg_o,
    output rf_inject_t   [SubCores-1:0]                               rf_inject_o,
    output mask_inject_t [SubCores-1:0]                               mask_inject_o,
    input  logic         [SubCores-1:0]                               rf_init_done_i,
    input  logic         [SubCores-1:0]                               inject_busy_i,
    input  logic         [NumParts-1:0]                               part_resident_i,
    input  logic         [NumParts-1:0]                               part_busy_i,
    input  logic         [SubCores-1:0][   NumParts-1:0]              region_zeroed_i,
    input  fault_evt_t   [SubCores-1:0][NumFaultSrc-1:0]              fault_evt_i,
    input  logic         [SubCores-1:0][   NumParts-1:0]              ecc_corrected_i,
    input  logic         [SubCores-1:0][   NumParts-1:0]              starve_wd_i,
    input  logic         [SubCores-1:0][   NumParts-1:0]              progress_wd_i,
    input  logic         [SubCores-1:0][   NumParts-1:0][BudgetW-1:0] issued_i,
    input  logic         [SubCores-1:0][   NumParts-1:0][BudgetW-1:0] reclaimed_i,
    input  logic         [NumParts-1:0][  TagCountW-1:0]              tags_held_i,
    output part_status_t [NumParts-1:0]                               fault_status_o,
    output logic         [NumParts-1:0]                               irq_o
);

  `include "ksc_assert.svh"

  if ((SubCores < 1) || (SubCores > MaxSubCores)) begin : g_bad_subcores
    $error("ksc_safety: SubCores must be 1 to %0d", MaxSubCores);
  end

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
  localparam logic [ApbAddrW-1:0] OffOwner2 = 12'h024;
  localparam logic [ApbAddrW-1:0] OffOwner3 = 12'h028;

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
  localparam int unsigned EccStepW = $clog2(SubCores + 1);
  localparam int unsigned OwnerWords = 2 * SubCores;
  localparam int unsigned CounterStride = 16;
  localparam int unsigned InjectRfSubcore = 28;
  localparam int unsigned InjectMaskSubcore = 10;

  // Fault flag positions
  localparam int unsigned NumFatal = 5;
  localparam int unsigned FlagStarve = 8;
  localparam int unsigned FlagProgress = 9;
  localparam int unsigned FaultW = 10;
  localparam logic [FaultW-1:0] FaultMask = 10'b11_0001_1111;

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
    subcore_t               fault_subcore;
    part_state_e            state;
  } part_reg_t;

  part_reg_t [NumParts-1:0] part_q, part_d;
  logic [15:0] scrub_q, scrub_d;
  logic [OwnerWords-1:0][ApbDataW-1:0] owner_q, owner_d;
  logic [1:0] unowned_q, unowned_d;
  logic [WindowW-1:0] window_q;
  rf_inject_t [SubCores-1:0] rf_inject_q, rf_inject_d;
  mask_inject_t [SubCores-1:0] mask_inject_q, mask_inject_d;
  part_status_t [NumParts-1:0] status_q, status_d;
  logic [NumParts-1:0] irq_q, irq_d;
  logic [NumParts-1:0] flush_q, flush_d;

  // Register the counters and status that the map only reads, so no input reaches prdata_o
  logic [SubCores-1:0][NumParts-1:0][BudgetW-1:0] issued_q;
  logic [SubCores-1:0][NumParts-1:0][BudgetW-1:0] reclaimed_q;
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
      init_done_q <= &rf_init_done_i;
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
  logic [NumParts-1:0][ApbDataW-1:0] issued_view;
  logic [NumParts-1:0][ApbDataW-1:0] reclaimed_view;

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
      state_view[p][7] = part_q[p].fault_subcore;
      issued_view[p] = '0;
      reclaimed_view[p] = '0;
      for (int s = 0; s < SubCores; s++) begin
        issued_view[p][CounterStride*s+:BudgetW] = issued_q[s][p];
        reclaimed_view[p][CounterStride*s+:BudgetW] = reclaimed_q[s][p];
      end
    end
  end

  // Slot owner words, those of a missing sub-core reading as zero
  logic [2*MaxSubCores-1:0][ApbDataW-1:0] owner_view;

  always_comb begin
    owner_view = '0;
    for (int w = 0; w < OwnerWords; w++) begin
      owner_view[w] = owner_q[w];
    end
  end

  // Slot owner word of an address
  function automatic logic [1:0] owner_index(input logic [ApbAddrW-1:0] offset);
    unique case (offset)
      OffOwner1: return 2'd1;
      OffOwner2: return 2'd2;
      OffOwner3: return 2'd3;
      default:   return 2'd0;
    endcase
  endfunction

  // Candidate value of the addressed register after the write
  logic [ApbDataW-1:0] rdata;
  logic [ApbDataW-1:0] cand;
  logic [ApbDataW-1:0] owner_old;
  logic [BlockCountW-1:0] base_cand;
  logic [BlockCountW-1:0] limit_cand;

  assign cand = merge(rdata, pwdata_i, byte_mask);
  assign base_cand = cand[BlockCountW-1:0];
  assign limit_cand = cand[16+:BlockCountW];
  assign owner_old = owner_view[owner_index(addr)];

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
    for (int k = 0; k < ApbDataW / PartW; k++) begin
      if (cand[PartW*k+:PartW] != owner_old[PartW*k+:PartW]) begin
        owner_parts[owner_old[PartW*k+:PartW]] = 1'b1;
        owner_parts[cand[PartW*k+:PartW]] = 1'b1;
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

  // Injection checks and the sub-core each injection is aimed at
  logic inject_refused;
  logic rf_subcore_refused;
  logic mask_subcore_refused;
  logic [SubCores-1:0] rf_aim;
  logic [SubCores-1:0] mask_aim;

  assign inject_refused = (wdata_masked[19:14] > 6'(MaxEccBit)) ||
                          (wdata_masked[26] && (wdata_masked[25:20] > 6'(MaxEccBit)));
  assign rf_subcore_refused = (SubCores == 1) && wdata_masked[InjectRfSubcore];
  assign mask_subcore_refused = (SubCores == 1) && wdata_masked[InjectMaskSubcore];

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      rf_aim[s]   = (wdata_masked[InjectRfSubcore] == 1'(s));
      mask_aim[s] = (wdata_masked[InjectMaskSubcore] == 1'(s));
    end
  end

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
            mux_rdata[k] = issued_view[mux_sel[k]];
            mux_read_only[k] = 1'b1;
          end
          OffReclaimed: begin
            mux_rdata[k] = reclaimed_view[mux_sel[k]];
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
            mux_rdata[k] = ApbDataW'({SubCores > 1, init_done_q});
            mux_read_only[k] = 1'b1;
          end
          OffScrub: mux_rdata[k] = ApbDataW'(scrub_q);
          OffOwner0, OffOwner1: mux_rdata[k] = owner_view[owner_index(mux_addr[k])];
          OffOwner2, OffOwner3: begin
            mux_rdata[k]  = owner_view[owner_index(mux_addr[k])];
            mux_mapped[k] = (SubCores > 1);
          end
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
        OffOwner0, OffOwner1, OffOwner2, OffOwner3: check_owner = 1'b1;
        OffInjectRf: refused = inject_refused || rf_subcore_refused;
        OffInjectMask: refused = mask_subcore_refused;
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
      inject_busy_q <= (addr == OffInjectRf) && ((inject_busy_i & rf_aim) != '0);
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

  // Write strobes per register
  logic [NumParts-1:0] wr_part;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      wr_part[p] = write_ok && acc_space && (acc_sel == PartW'(p));
    end
  end

  // Fault events of every sub-core, sorted per partition
  logic [NumParts-1:0][FaultW-1:0] fault_set;
  logic [NumParts-1:0] fatal_evt;
  fault_class_e [NumParts-1:0] first_class;
  subcore_t [NumParts-1:0] first_subcore;
  logic [1:0] unowned_set;
  logic [NumParts-1:0][EccStepW-1:0] ecc_step;
  logic [NumParts-1:0] enabled;
  part_state_e [NumParts-1:0] state_q;

  // Partitions that this write enables
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      state_q[p] = part_q[p].state;
      enabled[p] = (part_q[p].state == PART_DISABLED) && wr_part[p] && (acc_off == OffCmd) &&
                   cmd_q[CmdEnable];
    end
  end

  ksc_safety_faults #(
      .SubCores    (SubCores),
      .FaultW      (FaultW),
      .NumFatal    (NumFatal),
      .FlagStarve  (FlagStarve),
      .FlagProgress(FlagProgress)
  ) u_faults (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .enable_i       (enabled),
      .region_zeroed_i(region_zeroed_i),
      .fault_evt_i    (fault_evt_i),
      .ecc_corrected_i(ecc_corrected_i),
      .starve_wd_i    (starve_wd_i),
      .progress_wd_i  (progress_wd_i),
      .fault_set_o    (fault_set),
      .fatal_o        (fatal_evt),
      .first_class_o  (first_class),
      .first_subcore_o(first_subcore),
      .unowned_set_o  (unowned_set),
      .ecc_step_o     (ecc_step)
  );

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
        OffOwner0, OffOwner1, OffOwner2, OffOwner3: begin
          for (int w = 0; w < OwnerWords; w++) begin
            if (owner_index(addr_q) == 2'(w)) begin
              owner_d[w] = cand_q;
            end
          end
        end
        OffInjectRf: begin
          for (int s = 0; s < SubCores; s++) begin
            if (rf_aim[s]) begin
              rf_inject_d[s].valid = 1'b1;
              rf_inject_d[s].bank = wdata_masked[1:0];
              rf_inject_d[s].row = wdata_masked[8:2];
              rf_inject_d[s].word = wdata_masked[13:9];
              rf_inject_d[s].bit0 = wdata_masked[19:14];
              rf_inject_d[s].bit1 = wdata_masked[25:20];
              rf_inject_d[s].two_bits = wdata_masked[26];
              rf_inject_d[s].verify = wdata_masked[27];
            end
          end
        end
        OffInjectMask: begin
          for (int s = 0; s < SubCores; s++) begin
            if (mask_aim[s]) begin
              mask_inject_d[s].valid = 1'b1;
              mask_inject_d[s].slot = wdata_masked[4:0];
              mask_inject_d[s].on_stack = wdata_masked[5];
              mask_inject_d[s].entry = wdata_masked[9:6];
            end
          end
        end
        OffUnowned: unowned_d = unowned_q & ~wdata_masked[1:0];
        default: ;
      endcase
    end
    unowned_d = unowned_d | unowned_set;
  end

  // Next partition register values and state
  logic [NumParts-1:0][EccCountW:0] ecc_sum;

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

      // Count corrected errors of both sub-cores, saturating
      ecc_sum[p] = {1'b0, part_q[p].ecc_count} + (EccCountW + 1)'(ecc_step[p]);
      if ((ecc_step[p] != '0) && !(wr_part[p] && (acc_off == OffEccCorrected))) begin
        part_d[p].ecc_count = ecc_sum[p][EccCountW] ? '1 : ecc_sum[p][EccCountW-1:0];
      end

      // Record faults, which win over a clear in the same cycle
      part_d[p].fault = part_d[p].fault | fault_set[p];
      if (fatal_evt[p] && (part_q[p].fault_class == FAULT_NONE)) begin
        part_d[p].fault_class   = first_class[p];
        part_d[p].fault_subcore = first_subcore[p];
      end else if (part_d[p].fault[NumFatal-1:0] == '0) begin
        part_d[p].fault_class   = FAULT_NONE;
        part_d[p].fault_subcore = '0;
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

  // Registered status and interrupts
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      status_d[p].state = part_d[p].state;
      status_d[p].halted = (part_d[p].state == PART_HALTING) || (part_d[p].state == PART_HALTED);
      status_d[p].fault = part_d[p].fault_class;
      status_d[p].fault_subcore = part_d[p].fault_subcore;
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
            fault_subcore: '0,
            state: PART_DISABLED
        };
      end
      scrub_q <= ScrubReset;
      for (int w = 0; w < OwnerWords; w++) begin
        owner_q[w] <= (w % 2 == 0) ? Owner0Reset : Owner1Reset;
      end
      unowned_q <= '0;
      window_q <= '0;
      rf_inject_q <= '0;
      mask_inject_q <= '0;
      status_q <= '0;
      irq_q <= '0;
      flush_q <= '0;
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
    for (int s = 0; s < SubCores; s++) begin
      for (int k = 0; k < NumSlots; k++) begin
        core_cfg_o[s].slot_owner[k] = owner_q[2*s+k/16][PartW*(k%16)+:PartW];
      end
      core_cfg_o[s].scrub_interval = scrub_q;
    end
  end

  assign rf_inject_o = rf_inject_q;
  assign mask_inject_o = mask_inject_q;
  assign part_flush_o = flush_q;
  assign fault_status_o = status_q;
  assign irq_o = irq_q;

  // Word-aligned access ignores the low address bits, and only PPROT[0] is checked. The
  // register kind of the held address is already in the registered checks.
  logic unused_inputs;
  assign unused_inputs = ^{paddr_i[1:0], pprot_i[2:1], wdata_masked[ApbDataW-1:InjectRfSubcore+1],
                           mux_mapped[1], mux_read_only[1]};

  // Budgets held now
  logic [BudgetSumW-1:0] budget_held;

  always_comb begin
    budget_held = '0;
    for (int p = 0; p < NumParts; p++) begin
      budget_held += BudgetSumW'(part_q[p].budget);
    end
  end

  // Fatal flags that this cycle adds
  logic [NumParts-1:0] fatal_unchanged;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      fatal_unchanged[p] = (part_d[p].fault[NumFatal-1:0] & ~part_q[p].fault[NumFatal-1:0]) == '0;
    end
  end

  // Injection pulses per sub-core
  logic [SubCores-1:0] rf_pulse;
  logic [SubCores-1:0] mask_pulse;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      rf_pulse[s]   = rf_inject_q[s].valid;
      mask_pulse[s] = mask_inject_q[s].valid;
    end
  end

  // Invariants of the register map
  `KSC_ASSERT(BudgetSumInRange, budget_held <= BudgetSumW'(BudgetTotal))
  `KSC_ASSERT(NoWriteWhileUnprivileged, write && !pprot_i[0] |-> !write_ok)
  `KSC_ASSERT(AccessHeldAddress, access |-> (addr_q == addr) && (pwrite_q == pwrite_i))
  `KSC_ASSERT_KNOWN(PslverrKnown, pslverr_o)
  `KSC_ASSERT(InjectOneSubcore, $onehot0(rf_pulse))
  `KSC_ASSERT(MaskInjectOneSubcore, $onehot0(mask_pulse))

  for (genvar s = 0; s < SubCores; s++) begin : g_subcore_check
    `KSC_ASSERT(InjectFollowsWrite, rf_pulse[s] == $past(
                write_ok && !acc_space && (addr_q == OffInjectRf) && rf_aim[s]))
    `KSC_ASSERT(MaskInjectFollowsWrite, mask_pulse[s] == $past(
                write_ok && !acc_space && (addr_q == OffInjectMask) && mask_aim[s]))
  end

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
    `KSC_ASSERT_IF(NoFatalEventNoHalt, !fatal_evt[p],
                   fatal_unchanged[p] &&
                   ((part_d[p].state != PART_HALTING) || (part_q[p].state == PART_HALTING)))
    `KSC_ASSERT(StatusMatchesState, status_q[p].state == part_q[p].state)
    `KSC_ASSERT(StatusMatchesClass,
                (status_q[p].fault == part_q[p].fault_class) &&
                                    (status_q[p].fault_subcore == part_q[p].fault_subcore))
    `KSC_ASSERT_IF(SubcoreOnlyWithClass, part_q[p].fault_class == FAULT_NONE,
                   part_q[p].fault_subcore == '0)
    `KSC_ASSERT(IrqFollowsFlags, irq_q[p] == (part_q[p].irq_en && (part_q[p].fault != '0)))
    `KSC_ASSERT(FlushFollowsState,
                flush_q[p] == (part_q[p].state inside {PART_KILLING, PART_HALTING}))
  end

endmodule
