# Deliberate test bugs of the divergence proof

# Id, property meant to fail, proof folder, proof task, bounded task, file, whole line before,
# line after
MUTANTS = [
    ("FD1", "ReconvergenceMask", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "result.active = remain;",
     "result.active = ram_rd_data.mask;"),
    ("FD2", "DepthBounded", "divergence", "prove", "bmc",
     "rtl/div/ksc_div_warps.sv",
     "depth_d[warp_init_i.slot] = '0;",
     "depth_d[warp_init_i.slot] = StackPtrW'(Depth + 1);"),
    ("FD3", "StageDepthFollows", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "stage_d.active = rest;",
     "stage_d.active = rest; stage_d.depth = top + 1'b1;"),
    ("FD4", "PushStaged", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "if (top == StackPtrW'(Depth)) begin",
     "if (top > StackPtrW'(Depth)) begin"),
    ("FD5", "PopBelowTop", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "stage_d.ptr = walking_q[pick.slot] ? walk_ptr_q[pick.slot] : EntryIdxW'(top - 1'b1);",
     "stage_d.ptr = walking_q[pick.slot] ? walk_ptr_q[pick.slot] : EntryIdxW'(top);"),
    ("FD6", "WalkBelowTop", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "walk_ptr_q[stage_q.slot] <= stage_q.ptr - 1'b1;",
     "walk_ptr_q[stage_q.slot] <= stage_q.ptr;"),
    ("FD7", "WalkNotStaged", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "walking_q[pick.slot] <= 1'b0;",
     "walking_q[pick.slot] <= walking_q[pick.slot];"),
    ("FD8", "StackMatchesShadow", "divergence", "prove", "bmc",
     "rtl/div/ksc_divergence.sv",
     "ram_wr_data = {ENTRY_RECONV, ^act, cmd.imm[PcW-1:2], act};",
     "ram_wr_data = {ENTRY_RECONV, ^launch[pick.slot], cmd.imm[PcW-1:2], launch[pick.slot]};"),
]

# Name the proof's plain assertions by the check they hold
FORMAL_NAMES = [
    ("landed_reconv", "ReconvergenceMask"),
    ("depth_bounded", "DepthBounded"),
    ("stage_follows", "StageDepthFollows"),
    ("push_staged", "PushStaged"),
    ("pop_below_top", "PopBelowTop"),
    ("walk_below_top", "WalkBelowTop"),
    ("walk_not_staged", "WalkNotStaged"),
    ("entries_match", "StackMatchesShadow"),
]
SOURCES = {
    "ksc_divergence_props.sv": ("divergence", FORMAL_NAMES),
}

SIM_TARGET = "formal-sim-div"
SIM_SCOPE = r"u_reconv_props"
