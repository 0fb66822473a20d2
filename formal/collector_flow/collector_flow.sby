[tasks]
handoff: small_handoff
handoff_full handoff_bmc: full_handoff
handoff_parts2: parts2_handoff
region region_bmc: full_region

[options]
handoff: mode prove
handoff: depth 2
handoff_full: mode prove
handoff_full: depth 2
handoff_parts2: mode prove
handoff_parts2: depth 2
region: mode prove
region: depth 2
handoff_bmc: mode bmc
handoff_bmc: depth 8
region_bmc: mode bmc
region_bmc: depth 10

[engines]
# Keep going past the first failure, so that a bounded run reports every property that fails
smtbmc --keep-going bitwuzla

[script]
# Four units for the hand-off, whose induction gives no answer with eight units and four partitions
small_handoff: read_slang -DFORMAL -DSYNTHESIS -DFLOW_HANDOFF -I include -G Units=4 --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
full_handoff: read_slang -DFORMAL -DSYNTHESIS -DFLOW_HANDOFF -I include --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
parts2_handoff: read_slang -DFORMAL -DSYNTHESIS -DFLOW_HANDOFF -I include -G Parts=2 --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
full_region: read_slang -DFORMAL -DSYNTHESIS -DFLOW_REGION -I include --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_pkg.sv ksc_cu_staging.sv ksc_cu_issue.sv ksc_cu_order.sv ksc_cu_choose.sv ksc_cu_bank_read.sv ksc_cu_handoff.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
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
../../rtl/cu/ksc_cu_choose.sv
../../rtl/cu/ksc_cu_bank_read.sv
../../rtl/cu/ksc_cu_handoff.sv
../../rtl/cu/ksc_collector.sv
ksc_collector_flow_props.sv
ksc_collector_flow_bind.sv
ksc_collector_flow_formal.sv
