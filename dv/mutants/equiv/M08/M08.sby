[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I gold/rtl/include --top ksc_fetch_miter gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/fetch/ksc_decode.sv gold/rtl/fetch/ksc_fetch.sv gate/rtl/fetch/ksc_fetch.sv ksc_fetch_miter.sv
prep -top ksc_fetch_miter

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
ksc_fetch_miter.sv
