rtl/launch/ksc_launch_dist.sv
rtl/launch/ksc_done_merge.sv
