`verilator_config

// Measure lines and branches of the RTL only
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/model/*"
