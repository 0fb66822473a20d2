rtl/pkg/ksc_isa_pkg.sv
dv/model/ksc_fp_model_pkg.sv
dv/model/ksc_fp_model_tb.sv
