rtl/demod/rbd_demapper_metrics.sv
rtl/demod/rbd_demapper_llr.sv
rtl/demod/rbd_demapper.sv
dv/model/rbd_model_be.c
