rtl/mem/ksc_mem_first.sv
rtl/mem/ksc_mem_tracker.sv
rtl/mem/ksc_mem_queue.sv
rtl/mem/ksc_mem_coalescer.sv
rtl/mem/ksc_mem_table.sv
rtl/mem/ksc_mem_ldbuf.sv
rtl/mem/ksc_mem_pipe.sv
