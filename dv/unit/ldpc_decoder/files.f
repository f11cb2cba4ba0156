-f rtl/ldpc.f
dv/model/rbd_ldpc_model.c
