rtl/fetch/ksc_decode.sv
rtl/fetch/ksc_fetch.sv
rtl/sched/ksc_scoreboard.sv
