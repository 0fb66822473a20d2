rtl/cu/ksc_cu_staging.sv
rtl/cu/ksc_collector.sv
