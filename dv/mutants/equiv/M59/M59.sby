[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I gold/rtl/include --top ksc_fma_half_miter gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/common/ksc_csa_tree.sv gold/rtl/fma/ksc_fma_half.sv gate/rtl/fma/ksc_fma_half.sv ksc_fma_half_miter.sv
prep -top ksc_fma_half_miter

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
ksc_fma_half_miter.sv
