+incdir+rtl/include
rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
rtl/common/ksc_pipe_envelope.sv
rtl/common/ksc_lane_pipe.sv
rtl/common/ksc_csa_tree.sv
rtl/fma/ksc_fma_sum.sv
rtl/fma/ksc_fma_dot.sv
rtl/fma/ksc_fma_half.sv
rtl/fma/ksc_fma_half_ops.sv
rtl/fma/ksc_fma_lane.sv
rtl/fma/ksc_fma_pipe.sv
