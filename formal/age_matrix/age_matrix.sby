[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I include -G N=4 --top ksc_age_matrix_formal ksc_age_matrix.sv ksc_age_matrix_formal.sv
prep -top ksc_age_matrix_formal

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/common/ksc_age_matrix.sv
ksc_age_matrix_formal.sv
