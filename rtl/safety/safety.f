rtl/safety/ksc_safety_faults.sv
rtl/safety/ksc_safety.sv
