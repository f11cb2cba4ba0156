dv/model/rbd_ldpc_model.c
dv/model/rbd_model.c
