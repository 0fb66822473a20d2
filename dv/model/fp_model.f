rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
dv/model/ksc_fp_model_pkg.sv
dv/model/ksc_model_pkg.sv
dv/model/ksc_fp_model_tb.sv
