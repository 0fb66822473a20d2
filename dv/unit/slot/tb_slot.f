+incdir+rtl/include
rtl/pkg/ksc_isa_pkg.sv
rtl/pkg/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_rr_arb.sv
rtl/slot/ksc_slot_launch.sv
rtl/slot/ksc_slot_barrier.sv
rtl/slot/ksc_slot_order.sv
rtl/slot/ksc_slot_manager.sv
dv/unit/slot/tb_ksc_slot_manager.sv
