-f rtl/rbd.f
-f dv/env/rbd_env.f
+incdir+dv/top
dv/model/rbd_ldpc_model.c
dv/model/rbd_model.c
