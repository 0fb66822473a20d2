rtl/int/ksc_int_lane.sv
rtl/int/ksc_int_pipe.sv
