rtl/detect/rbd_detect_pkg.sv
rtl/detect/rbd_det_correlator.sv
rtl/detect/rbd_det_threshold.sv
rtl/detect/rbd_det_search.sv
rtl/detect/rbd_det_events.sv
rtl/detect/rbd_preamble_detector.sv
rtl/detect/rbd_est_lag_corr.sv
rtl/detect/rbd_est_tap_corr.sv
rtl/detect/rbd_est_cordic.sv
rtl/detect/rbd_est_vector.sv
rtl/detect/rbd_est_fine.sv
rtl/detect/rbd_preamble_est.sv
