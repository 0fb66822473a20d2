+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
dv/model/ksc_fp_model_pkg.sv
dv/model/ksc_model_pkg.sv
dv/tb/ksc_core_if.sv
dv/tb/ksc_tb_pkg.sv
dv/tests/ksc_model_selftest.sv
