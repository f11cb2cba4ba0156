-f rtl/rbd.f
-f dv/env/rbd_env.f
-f dv/model/rbd_model.f
+incdir+dv/top
+incdir+dv/top/top_regs
dv/top/top_regs/rbd_regs_dpi_pkg.sv
dv/top/top_regs/rbd_regs_dpi.c
dv/top/top_alone_crowded/tb_top_alone_crowded.sv
dv/top/top_back_to_back/tb_top_back_to_back.sv
dv/top/top_counters/tb_top_counters.sv
dv/top/top_cycle_slip/tb_top_cycle_slip.sv
dv/top/top_decoder_counts/tb_top_decoder_counts.sv
dv/top/top_decoder_faults/tb_top_decoder_faults.sv
dv/top/top_detector_errors/tb_top_detector_errors.sv
dv/top/top_edge_offsets/tb_top_edge_offsets.sv
dv/top/top_empty_slots/tb_top_empty_slots.sv
dv/top/top_end_stop/tb_top_end_stop.sv
dv/top/top_erased_block/tb_top_erased_block.sv
dv/top/top_input_gap/tb_top_input_gap.sv
dv/top/top_iteration_budget/tb_top_iteration_budget.sv
dv/top/top_llr_regions/tb_top_llr_regions.sv
dv/top/top_log_order/tb_top_log_order.sv
dv/top/top_long_bursts/tb_top_long_bursts.sv
dv/top/top_long_slips/tb_top_long_slips.sv
dv/top/top_lost_events/tb_top_lost_events.sv
dv/top/top_mem_errors/tb_top_mem_errors.sv
dv/top/top_mixed/tb_top_mixed.sv
dv/top/top_no_context/tb_top_no_context.sv
dv/top/top_norm_one/tb_top_norm_one.sv
dv/top/top_outcomes/tb_top_outcomes.sv
dv/top/top_output_stream/tb_top_output_stream.sv
dv/top/top_plan_lengths/tb_top_plan_lengths.sv
dv/top/top_plan_swap/tb_top_plan_swap.sv
dv/top/top_plan_words/tb_top_plan_words.sv
dv/top/top_qpsk_clean/tb_top_qpsk_clean.sv
dv/top/top_qpsk_long/tb_top_qpsk_long.sv
dv/top/top_qpsk_noisy/tb_top_qpsk_noisy.sv
dv/top/top_r1_apsk/tb_top_r1_apsk.sv
dv/top/top_r2_qpsk/tb_top_r2_qpsk.sv
dv/top/top_rate_offset/tb_top_rate_offset.sv
dv/top/top_refusal_run/tb_top_refusal_run.sv
dv/top/top_region_reuse/tb_top_region_reuse.sv
dv/top/top_regs/tb_top_regs.sv
dv/top/top_reset/tb_top_reset.sv
dv/top/top_reset_traffic/tb_top_reset_traffic.sv
dv/top/top_ring_error/tb_top_ring_error.sv
dv/top/top_ring_overrun/tb_top_ring_overrun.sv
dv/top/top_sample_wrap/tb_top_sample_wrap.sv
dv/top/top_silent_carrier/tb_top_silent_carrier.sv
dv/top/top_slot_wrap/tb_top_slot_wrap.sv
dv/top/top_slow_edges/tb_top_slow_edges.sv
dv/top/top_stall_off/tb_top_stall_off.sv
dv/top/top_state_errors/tb_top_state_errors.sv
dv/top/top_status_fifo/tb_top_status_fifo.sv
dv/top/top_swap_in_flight/tb_top_swap_in_flight.sv
dv/top/top_watchdog_early_kill/tb_top_watchdog_early_kill.sv
dv/top/top_watchdog_race/tb_top_watchdog_race.sv
dv/long/accuracy_top/tb_accuracy_top.sv
dv/long/load_full/tb_load_full.sv
dv/top/tb_top.sv
