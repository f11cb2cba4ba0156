-f rtl/rbd.f
-f dv/env/rbd_env.f
-f dv/model/rbd_model.f
+incdir+dv/top
