// Binding of the test-plan cover points

// Sample issue, retire and the I-cache port in each sub-core, and the shared completion and memory
// ports at the enclosing core, so every sub-core's instance sees the same port events
bind ksc_subcore ksc_cover_core u_cover (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .issue_i            (issue),
  .exec_i             (u_collector.u_issue.exec),
  .retire_i           (retire),
  .done_valid_i       (ksc_core.done_valid_o),
  .done_ready_i       (ksc_core.done_ready_i),
  .icache_req_valid_i (icache_req_valid_o && fetch_rst_no),
  .icache_req_ready_i (icache_req_ready_i),
  .icache_req_i       (icache_req_o),
  .icache_rsp_valid_i (icache_rsp_valid_i),
  .icache_rsp_ready_i (icache_rsp_ready_o && fetch_rst_no),
  .icache_rsp_i       (icache_rsp_i),
  .mem_req_valid_i    (ksc_core.mem_req_valid_o),
  .mem_req_ready_i    (ksc_core.mem_req_ready_i),
  .mem_req_i          (ksc_core.mem_req_o),
  .mem_rsp_valid_i    (ksc_core.mem_rsp_valid_i),
  .mem_rsp_ready_i    (ksc_core.mem_rsp_ready_o),
  .mem_rsp_i          (ksc_core.mem_rsp_i)
);

bind ksc_fma_lane ksc_cover_fma #(
  .Stages(Stages)
) u_cover (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .live_i              (live_i),
  .opcode_i            (opcode_i),
  .live_o              (live_o),
  .result_o            (result_o),
  .tie_i               (live_q[Stages-2] && stage4_q.carried.src == SRC_FMA && stage4_q.guard &&
                        !stage4_q.sticky && !stage4_q.zero && !stage4_q.overflow),
  .f2i_signed_high_i   ((live_i && is_f2i && !func_i[0] && f2i_is_special && !op_a.is_nan &&
                         !op_a.sign) ||
                        (live_q[2] && stage3_q.carried.src == SRC_F2I && !stage3_q.is_unsigned &&
                         !stage3_q.sign && stage3_q.int_mag > IntMax)),
  .f2i_signed_low_i    ((live_i && is_f2i && !func_i[0] && f2i_is_special && !op_a.is_nan &&
                         op_a.sign) ||
                        (live_q[2] && stage3_q.carried.src == SRC_F2I && !stage3_q.is_unsigned &&
                         stage3_q.sign && stage3_q.int_mag > IntMin)),
  .f2i_unsigned_high_i (live_i && is_f2i && func_i[0] && f2i_is_special && !op_a.is_nan &&
                        !op_a.sign),
  .f2i_unsigned_low_i  ((live_i && is_f2i && func_i[0] && f2i_is_special && !op_a.is_nan &&
                         op_a.sign) ||
                        (live_q[2] && stage3_q.carried.src == SRC_F2I && stage3_q.is_unsigned &&
                         stage3_q.sign && stage3_q.int_mag != '0))
);

bind ksc_fma_pipe ksc_cover_packed u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .req_i  (req_i),
  .rsp_i  (rsp_o)
);

bind ksc_int_pipe ksc_cover_idp4 u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .req_i  (req_i)
);

bind ksc_divergence ksc_cover_divergence u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .bra_i            (pick.valid && !pick.bar_done && !flush_q[cmd.part] &&
                     cmd.trap == TRAP_NONE && cmd.opcode == ksc_isa_pkg::OP_BRA),
  .active_i         (active[pick.slot]),
  .exec_i           (cmd.exec),
  .pop_i            (stage_q.valid && stage_q.pop && !flush_q[stage_q.part]),
  .pop_sync_i       (stage_q.arriving != '0),
  .pop_first_i      (stage_q.first),
  .pop_divergence_i (ram_rd_data.kind == ENTRY_DIV)
);

bind ksc_slot_barrier ksc_cover_barrier u_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .release_i       (release_d),
  .slot_live_i     (slot_live_i),
  .slot_finished_i (slot_finished_i),
  .slot_key_i      (slot_key_i),
  .freed_i         (freed_q)
);

bind ksc_slot_launch ksc_cover_launch u_cover (
  .clk_i                (clk_i),
  .rst_ni               (rst_ni),
  .decide_i             (state_q == EngIdle && head_valid && live),
  .no_registers_i       (head.reg_count == '0),
  .too_many_registers_i (head.reg_count > RegCountW'(MaxRegs)),
  .empty_mask_i         (head.mask == '0),
  .empty_cta_i          (head.cta_warps == '0),
  .region_too_small_i   (BlockCountW'(need) > region_size),
  .orphan_i             (head_orphan)
);

bind ksc_safety ksc_cover_apb u_cover (
  .clk_i                       (clk_i),
  .rst_ni                      (rst_ni),
  .write_i                     (access && pwrite_i),
  .read_i                      (access && !pwrite_i),
  .privileged_i                (pprot_i[0]),
  .mapped_i                    (mapped),
  .read_only_i                 (read_only),
  .enable_not_disabled_i       (part_space && part_off == OffCmd && cmd == 3'b001 &&
                                sel_state != PART_DISABLED),
  .drain_not_running_i         (part_space && part_off == OffCmd && cmd == 3'b010 &&
                                sel_state != PART_RUNNING),
  .kill_not_live_i             (part_space && part_off == OffCmd && cmd == 3'b100 &&
                                sel_state != PART_RUNNING && sel_state != PART_DRAINING),
  .command_not_one_hot_i       (part_space && part_off == OffCmd && cmd != 3'b000 &&
                                cmd != 3'b001 && cmd != 3'b010 && cmd != 3'b100),
  .budget_over_total_i         (part_space && part_off == OffBudget &&
                                budget_sum > BudgetSumW'(BudgetTotal)),
  .cu_min_not_disabled_i       (part_space && part_off == OffCuMin && !sel_disabled),
  .cu_min_over_total_i         (part_space && part_off == OffCuMin && cu_sum > BudgetSumW'(CuTotal)),
  .tag_quota_not_disabled_i    (part_space && part_off == OffTagQuota && !sel_disabled),
  .tag_quota_over_total_i      (part_space && part_off == OffTagQuota &&
                                tag_sum > BudgetSumW'(TagTotal)),
  .region_not_disabled_i       (part_space && part_off == OffRegion && !sel_disabled),
  .region_base_above_limit_i   (part_space && part_off == OffRegion && base_cand > limit_cand),
  .region_limit_too_high_i     (part_space && part_off == OffRegion &&
                                limit_cand > BlockCountW'(NumBlocks)),
  .region_overlap_i            (part_space && part_off == OffRegion && region_overlap),
  .owner_change_not_disabled_i (!part_space && (addr == OffOwner0 || addr == OffOwner1) &&
                                owner_refused),
  .inject_bit_out_of_range_i   (!part_space && addr == OffInjectRf && inject_refused)
);

bind ksc_mem_coalescer ksc_cover_coalescer u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .start_i     (inst_valid_i),
  .start_ctx_i (inst_i.meta.part),
  .line_i      (pick_valid),
  .line_ctx_i  (pick),
  .last_line_i ((remaining_q[pick] & ~pick_lanes) == '0)
);

bind ksc_tb ksc_cover_random u_cover (
  .clk_i              (clk),
  .rst_ni             (bus.rst_n),
  .mem_req_valid_i    (bus.mem_req_valid),
  .mem_req_ready_i    (bus.mem_req_ready),
  .mem_req_i          (bus.mem_req),
  .mem_rsp_valid_i    (bus.mem_rsp_valid),
  .mem_rsp_ready_i    (bus.mem_rsp_ready),
  .mem_rsp_i          (bus.mem_rsp),
  .icache_req_valid_i (bus.icache_req_valid),
  .icache_req_ready_i (bus.icache_req_ready),
  .done_valid_i       (bus.done_valid),
  .done_ready_i       (bus.done_ready),
  .launch_ready_i     (bus.launch_ready),
  .quota_i            (bus.stat_quota),
  .depth_i            (bus.stat_depth),
  .resident_i         (bus.stat_resident),
  .lines_one_i        (bus.stat_lines_one),
  .lines_warp_i       (bus.stat_lines_warp),
  .kills_i            (bus.stat_kills),
  .drains_i           (bus.stat_drains),
  .single_i           (bus.stat_single),
  .double_i           (bus.stat_double),
  .mask_i             (bus.stat_mask),
  .resets_i           (bus.stat_resets),
  .icache_gaps_i      (bus.stat_icache_gaps)
);
