[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_collector_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_cu_staging.sv ksc_collector.sv ksc_collector_flow_props.sv ksc_collector_flow_bind.sv ksc_collector_flow_formal.sv
prep -top ksc_collector_flow_formal
# Split wide registers so that the bits no property reads are removed
splitcells
opt_clean -purge

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/common/ksc_age_matrix.sv
../../rtl/cu/ksc_cu_staging.sv
../../rtl/cu/ksc_collector.sv
ksc_collector_flow_props.sv
ksc_collector_flow_bind.sv
ksc_collector_flow_formal.sv
