rtl/demod/rbd_timing_pkg.sv
rtl/demod/rbd_timing_farrow.sv
rtl/demod/rbd_timing_loop.sv
rtl/demod/rbd_timing.sv
