dv/model/rbd_ldpc_model.c
dv/model/rbd_model.c
dv/model/rbd_model_be.c
dv/model/rbd_model_fe.c
