-f rtl/detect.f
dv/model/rbd_model_fe.c
