+incdir+rtl/include
rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
-f rtl/common/common.f
-f rtl/safety/safety.f
-f rtl/launch/launch.f
-f rtl/slot/slot.f
-f rtl/fetch/fetch.f
-f rtl/sched/sched.f
-f rtl/rf/rf.f
-f rtl/cu/cu.f
-f rtl/div/div.f
-f rtl/int/int.f
rtl/common/ksc_lane_pipe.sv
rtl/fma/ksc_fma_sum.sv
rtl/fma/ksc_fma_dot.sv
rtl/fma/ksc_fma_half.sv
rtl/fma/ksc_fma_half_ops.sv
rtl/fma/ksc_fma_lane.sv
rtl/fma/ksc_fma_pipe.sv
-f rtl/mem/mem.f
-f rtl/wb/wb.f
rtl/core/ksc_subcore.sv
rtl/core/ksc_core.sv
