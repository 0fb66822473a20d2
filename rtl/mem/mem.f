rtl/mem/ksc_mem_coalescer.sv
rtl/mem/ksc_mem_table.sv
rtl/mem/ksc_mem_pipe.sv
