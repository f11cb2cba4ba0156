-f rtl/rbd.f
-f dv/env/rbd_env.f
