rtl/demod/rbd_timing.sv
