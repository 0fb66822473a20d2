# Slot manager with and without the slot_q reset mutant

[gold]
read_slang -D SYNTHESIS -I gold/rtl/include gold/rtl/pkg/ksc_isa_pkg.sv gold/rtl/pkg/ksc_pkg.sv gold/rtl/common/ksc_fifo.sv gold/rtl/common/ksc_rr_arb.sv gold/rtl/slot/ksc_slot_launch.sv gold/rtl/slot/ksc_slot_barrier.sv gold/rtl/slot/ksc_slot_order.sv gold/rtl/slot/ksc_slot_manager.sv --top ksc_slot_manager
prep -flatten -top ksc_slot_manager

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include gate/rtl/pkg/ksc_isa_pkg.sv gate/rtl/pkg/ksc_pkg.sv gate/rtl/common/ksc_fifo.sv gate/rtl/common/ksc_rr_arb.sv gate/rtl/slot/ksc_slot_launch.sv gate/rtl/slot/ksc_slot_barrier.sv gate/rtl/slot/ksc_slot_order.sv gate/rtl/slot/ksc_slot_manager.sv --top ksc_slot_manager
prep -flatten -top ksc_slot_manager

# Keep each sequencer's state and slot, and the valid and grant signals that qualify the slot,
# inside one partition
[match ksc_slot_manager]
gold-nomatch *u_launch*slot_q*
gate-nomatch *u_launch*slot_q*
gold-nomatch *u_launch*slot_d*
gate-nomatch *u_launch*slot_d*
gold-nomatch *u_launch*state_q*
gate-nomatch *u_launch*state_q*
gold-nomatch *u_launch*state_d*
gate-nomatch *u_launch*state_d*
gold-nomatch *alloc_slot*
gate-nomatch *alloc_slot*
gold-nomatch *init_req*
gate-nomatch *init_req*
gold-nomatch *alloc_valid*
gate-nomatch *alloc_valid*
gold-nomatch *init_valid*
gate-nomatch *init_valid*
gold-nomatch *init_grant*
gate-nomatch *init_grant*
gold-nomatch *init_any*
gate-nomatch *init_any*
gold-nomatch *init_idx*
gate-nomatch *init_idx*
gold-nomatch *u_init_arb*
gate-nomatch *u_init_arb*

[strategy sat]
use sat
depth 4
timeout 120

[strategy pdr]
use sby
depth 8
engine abc pdr
