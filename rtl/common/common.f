rtl/common/ksc_age_matrix.sv
rtl/common/ksc_csa_tree.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_pipe_envelope.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_ram_1rw.sv
rtl/common/ksc_reset_stage.sv
rtl/common/ksc_reset_sync.sv
rtl/common/ksc_rr_arb.sv
rtl/common/ksc_secded_dec.sv
rtl/common/ksc_secded_enc.sv
rtl/macros/fakeregfile_128x64.sv
