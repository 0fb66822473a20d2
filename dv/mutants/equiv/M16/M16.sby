[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I gold/rtl/include --top ksc_slot_launch_miter gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/common/ksc_fifo.sv gold/rtl/slot/ksc_slot_launch.sv gate/rtl/slot/ksc_slot_launch.sv ksc_slot_launch_miter.sv
prep -top ksc_slot_launch_miter

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
ksc_slot_launch_miter.sv
