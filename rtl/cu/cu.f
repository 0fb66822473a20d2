rtl/cu/ksc_cu_pkg.sv
rtl/cu/ksc_cu_staging.sv
rtl/cu/ksc_cu_issue.sv
rtl/cu/ksc_cu_order.sv
rtl/cu/ksc_cu_choose.sv
rtl/cu/ksc_cu_bank_read.sv
rtl/cu/ksc_cu_handoff.sv
rtl/cu/ksc_collector.sv
