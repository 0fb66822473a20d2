[tasks]
prove
bmc
reach

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 14
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_divergence_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_div_queue.sv ksc_div_intake.sv ksc_div_warps.sv ksc_divergence.sv ksc_divergence_props.sv ksc_divergence_bind.sv ksc_divergence_formal.sv
prep -top ksc_divergence_formal
flatten
cutpoint w:u_div.pick w:u_div.cmd
opt_clean

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/common/ksc_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/div/ksc_div_queue.sv
../../rtl/div/ksc_div_intake.sv
../../rtl/div/ksc_div_warps.sv
../../rtl/div/ksc_divergence.sv
ksc_divergence_props.sv
ksc_divergence_bind.sv
ksc_divergence_formal.sv
