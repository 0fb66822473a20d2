[tasks]
handoff: handoff_set
region: region_set
handoff_bmc: handoff_set
region_bmc: region_set

[options]
handoff: mode prove
handoff: depth 2
region: mode prove
region: depth 2
handoff_bmc: mode bmc
handoff_bmc: depth 8
region_bmc: mode bmc
region_bmc: depth 10

[engines]
smtbmc bitwuzla

[script]
handoff_set: read_slang -DFORMAL -DSYNTHESIS -DFLOW_HANDOFF -I include --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
region_set: read_slang -DFORMAL -DSYNTHESIS -DFLOW_REGION -I include --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
prep -top ksc_collector_flow_formal
# Split wide registers so that the bits no property reads are removed
splitcells
opt_clean -purge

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
ksc_collector_flow_props.sv
ksc_collector_flow_bind.sv
ksc_collector_flow_formal.sv
