rtl/ldpc/rbd_ldpc_table.sv
rtl/ldpc/rbd_ldpc_pkg.sv
rtl/ldpc/rbd_ldpc_rotate.sv
rtl/ldpc/rbd_ldpc_shift_net.sv
rtl/ldpc/rbd_ldpc_group.sv
rtl/ldpc/rbd_ldpc_ctrl.sv
rtl/ldpc/rbd_ldpc_loader.sv
rtl/ldpc/rbd_ldpc_output.sv
rtl/ldpc/rbd_ldpc_decoder.sv
