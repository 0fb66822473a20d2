[tasks]
prove
bmc
# Bounded run of the deliberate test bugs, long enough for each to fail
bugs_bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 12
bugs_bmc: mode bmc
bugs_bmc: depth 8

[engines]
# Keep going past the first failure, so that a bounded run reports every property that fails
smtbmc --keep-going bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_writeback_flow_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_wb_pool.sv ksc_wb_load_queue.sv ksc_writeback.sv ksc_writeback_flow_props.sv ksc_writeback_flow_formal.sv
prep -top ksc_writeback_flow_formal
# Split wide registers so that the bits no property reads are removed
splitcells
opt_clean -purge

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/wb/ksc_wb_pool.sv
../../rtl/wb/ksc_wb_load_queue.sv
../../rtl/wb/ksc_writeback.sv
ksc_writeback_flow_props.sv
ksc_writeback_flow_formal.sv
