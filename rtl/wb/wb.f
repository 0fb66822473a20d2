rtl/wb/ksc_wb_pool.sv
rtl/wb/ksc_wb_load_queue.sv
rtl/wb/ksc_writeback.sv
