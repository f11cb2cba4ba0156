-f rtl/rbd.f
-f dv/env/rbd_env.f
+incdir+dv/top/top_regs
dv/top/top_regs/rbd_regs_dpi_pkg.sv
-f dv/model/rbd_model.f
dv/top/top_regs/rbd_regs_dpi.c
