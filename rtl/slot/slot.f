rtl/slot/ksc_slot_launch.sv
rtl/slot/ksc_slot_barrier.sv
rtl/slot/ksc_slot_order.sv
rtl/slot/ksc_slot_manager.sv
