+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
dv/model/ksc_model_pkg.sv
dv/tb/ksc_core_if.sv
dv/tb/ksc_tb_pkg.sv
dv/tb/ksc_tb.sv
