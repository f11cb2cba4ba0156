rtl/demod/rbd_timing_pkg.sv
rtl/demod/rbd_timing_farrow.sv
rtl/demod/rbd_timing_loop.sv
rtl/demod/rbd_timing_fetch.sv
rtl/demod/rbd_timing_gain.sv
rtl/demod/rbd_timing_output.sv
rtl/demod/rbd_timing.sv
dv/model/rbd_model_fe.c
