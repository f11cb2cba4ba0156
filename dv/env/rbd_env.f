dv/env/rbd_env_pkg.sv
dv/env/rbd_tb_apb_if.sv
dv/env/rbd_tb_timebase.sv
dv/env/rbd_tb_channelizer.sv
dv/env/rbd_tb_switch.sv
dv/env/rbd_tb_probe.sv
dv/env/rbd_tb_top_env.sv
dv/env/rbd_tb_cover.sv
dv/env/rbd_tb_process.cpp
