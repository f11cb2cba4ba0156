rtl/top/rbd_top.sv
