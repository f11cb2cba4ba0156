rtl/demod/rbd_symbuf.sv
