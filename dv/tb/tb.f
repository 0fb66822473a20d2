+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
dv/model/ksc_fp_model_pkg.sv
dv/model/ksc_model_pkg.sv
dv/tb/ksc_core_if.sv
dv/tb/ksc_tb_pkg.sv
dv/tb/ksc_tb.sv
dv/tests/ksc_rf_load_probe.sv
formal/collector/ksc_collector_props.sv
formal/collector/ksc_collector_order_props.sv
formal/collector/ksc_collector_bind.sv
formal/collector_flow/ksc_collector_flow_props.sv
formal/collector_flow/ksc_collector_flow_bind.sv
formal/writeback/ksc_writeback_flow_props.sv
formal/writeback/ksc_writeback_flow_bind.sv
