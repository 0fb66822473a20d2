rtl/safety/ksc_safety.sv
