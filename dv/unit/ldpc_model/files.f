dv/model/rbd_ldpc_model.c
