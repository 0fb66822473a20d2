rtl/sched/ksc_scheduler.sv
