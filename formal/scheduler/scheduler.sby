[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_scheduler_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_scheduler.sv ksc_scheduler_props.sv ksc_scheduler_bind.sv ksc_scheduler_formal.sv
prep -top ksc_scheduler_formal

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/common/ksc_age_matrix.sv
../../rtl/sched/ksc_scheduler.sv
ksc_scheduler_props.sv
ksc_scheduler_bind.sv
ksc_scheduler_formal.sv
