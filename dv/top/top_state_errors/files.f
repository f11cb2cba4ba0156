-f rtl/rbd.f
-f dv/env/rbd_env.f
+incdir+dv/top
-f dv/model/rbd_model.f
