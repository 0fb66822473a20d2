# Fetch with and without the part_flush_q reset mutant

[gold]
read_slang -D SYNTHESIS -I gold/rtl/include gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/fetch/ksc_decode.sv gold/rtl/fetch/ksc_fetch.sv --top ksc_fetch
prep -flatten -top ksc_fetch

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include gate/rtl/pkg/ksc_isa_pkg.sv gate/rtl/pkg/ksc_pkg.sv gate/rtl/fetch/ksc_decode.sv gate/rtl/fetch/ksc_fetch.sv --top ksc_fetch
prep -flatten -top ksc_fetch

# Keep the epochs, every tag record that carries one and the tag state in one partition, because
# the mutant only shifts the epochs of some warps by one
[match ksc_fetch]
gold-nomatch *part_flush_q*
gate-nomatch *part_flush_q*
gold-nomatch *flush_start*
gate-nomatch *flush_start*
gold-nomatch *epoch*
gate-nomatch *epoch*
gold-nomatch *_rec_*
gate-nomatch *_rec_*
gold-nomatch *tag_busy*
gate-nomatch *tag_busy*
gold-nomatch *rsp_known_q*
gate-nomatch *rsp_known_q*
gold-nomatch *req_valid*
gate-nomatch *req_valid*
gold-nomatch *req_tag*
gate-nomatch *req_tag*

[strategy sat]
use sat
depth 4

[strategy pdr]
use sby
depth 8
timeout 1800
engine abc pdr
