[tasks]
prove bmc: ownership
order order_bmc: order_set
rank rank_bmc: rank_set

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20
order: mode prove
order: depth 2
rank: mode prove
rank: depth 2
order_bmc: mode bmc
order_bmc: depth 8
rank_bmc: mode bmc
rank_bmc: depth 8

[engines]
# Keep going past the first failure, so that a bounded run reports every property that fails
smtbmc --keep-going yices

[script]
ownership: read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_collector_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_props.sv ksc_collector_order_props.sv ksc_collector_bind.sv ksc_collector_formal.sv
order_set: read_slang -DFORMAL -DSYNTHESIS -DCU_ORDER -I include --top ksc_collector_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_props.sv ksc_collector_order_props.sv ksc_collector_bind.sv ksc_collector_formal.sv
rank_set: read_slang -DFORMAL -DSYNTHESIS -DCU_RANK -I include --top ksc_collector_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_props.sv ksc_collector_order_props.sv ksc_collector_bind.sv ksc_collector_formal.sv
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
../../rtl/cu/ksc_cu_choose.sv
../../rtl/cu/ksc_cu_bank_read.sv
../../rtl/cu/ksc_cu_handoff.sv
../../rtl/cu/ksc_collector.sv
ksc_collector_props.sv
ksc_collector_order_props.sv
ksc_collector_bind.sv
ksc_collector_formal.sv
