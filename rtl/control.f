rtl/control/rbd_ingress.sv
rtl/control/rbd_sample_ring.sv
rtl/control/rbd_plan_table.sv
rtl/control/rbd_scheduler.sv
rtl/control/rbd_region_pool.sv
rtl/control/rbd_context_mgr.sv
