-f rtl/rbd.f
-f dv/env/rbd_env.f
dv/model/rbd_ldpc_model.c
dv/model/rbd_model.c
