rtl/div/ksc_divergence.sv
