rtl/div/ksc_div_queue.sv
rtl/div/ksc_div_intake.sv
rtl/div/ksc_div_warps.sv
rtl/div/ksc_divergence.sv
