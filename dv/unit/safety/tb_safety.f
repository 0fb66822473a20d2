+incdir+rtl/include
rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
rtl/safety/ksc_safety_faults.sv
rtl/safety/ksc_safety.sv
dv/unit/safety/tb_ksc_safety.sv
