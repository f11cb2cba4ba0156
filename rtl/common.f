rtl/common/rbd_pkg.sv
