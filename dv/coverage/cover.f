dv/coverage/ksc_cover_core.sv
dv/coverage/ksc_cover_fma.sv
dv/coverage/ksc_cover_packed.sv
dv/coverage/ksc_cover_idp4.sv
dv/coverage/ksc_cover_divergence.sv
dv/coverage/ksc_cover_barrier.sv
dv/coverage/ksc_cover_launch.sv
dv/coverage/ksc_cover_apb.sv
dv/coverage/ksc_cover_coalescer.sv
dv/coverage/ksc_cover_random.sv
dv/coverage/ksc_cover_bind.sv
