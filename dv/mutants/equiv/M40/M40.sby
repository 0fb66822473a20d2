[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -DSYNTHESIS -DKSC_ASSERTIONS_ON -I gold/rtl/include --top ksc_launch_dist_miter ksc_launch_dist_miter.sv gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/common/ksc_fifo.sv gold/rtl/common/ksc_rr_arb.sv gold/rtl/launch/ksc_launch_dist.sv gate/rtl/launch/ksc_launch_dist.sv
prep -top ksc_launch_dist_miter

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
ksc_launch_dist_miter.sv
