[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_collector_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_props.sv ksc_collector_bind.sv ksc_collector_formal.sv
prep -top ksc_collector_formal

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/common/ksc_age_matrix.sv
../../rtl/cu/ksc_cu_pkg.sv
../../rtl/cu/ksc_cu_staging.sv
../../rtl/cu/ksc_cu_issue.sv
../../rtl/cu/ksc_cu_order.sv
../../rtl/cu/ksc_cu_bank_read.sv
../../rtl/cu/ksc_cu_handoff.sv
../../rtl/cu/ksc_collector.sv
ksc_collector_props.sv
ksc_collector_bind.sv
ksc_collector_formal.sv
