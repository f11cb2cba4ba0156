rtl/demod/rbd_symbuf.sv
rtl/demod/rbd_phase_tracker_pkg.sv
rtl/demod/rbd_phase_tracker_measure.sv
rtl/demod/rbd_phase_tracker_prior.sv
rtl/demod/rbd_phase_tracker_drift.sv
rtl/demod/rbd_phase_tracker_state.sv
rtl/demod/rbd_phase_tracker_setup.sv
rtl/demod/rbd_phase_tracker_test.sv
rtl/demod/rbd_phase_tracker_angles.sv
rtl/demod/rbd_phase_tracker_smooth.sv
rtl/demod/rbd_phase_tracker_lanes.sv
rtl/demod/rbd_phase_tracker_run.sv
rtl/demod/rbd_phase_tracker_events.sv
rtl/demod/rbd_phase_tracker_emit.sv
rtl/demod/rbd_phase_tracker_output.sv
rtl/demod/rbd_phase_tracker.sv
rtl/demod/rbd_demapper_metrics.sv
rtl/demod/rbd_demapper_llr.sv
rtl/demod/rbd_demapper.sv
-f dv/model/rbd_model.f
dv/unit/phase_tracker/tb_phase_tracker.sv
