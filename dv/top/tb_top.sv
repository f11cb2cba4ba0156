// ============================================================================
// tb_top.sv : one testbench for every top-level test
// ============================================================================

module tb_top;

  import rbd_env_pkg::*;

  localparam int NUM_TESTS = 52;

  // Every test module below, by the name that +TEST gives
  localparam string TEST_NAMES[NUM_TESTS] = '{
      "top_alone_crowded",
      "top_back_to_back",
      "top_counters",
      "top_cycle_slip",
      "top_decoder_counts",
      "top_decoder_faults",
      "top_detector_errors",
      "top_edge_offsets",
      "top_empty_slots",
      "top_end_stop",
      "top_erased_block",
      "top_input_gap",
      "top_iteration_budget",
      "top_llr_regions",
      "top_log_order",
      "top_long_bursts",
      "top_long_slips",
      "top_lost_events",
      "top_mem_errors",
      "top_mixed",
      "top_no_context",
      "top_norm_one",
      "top_outcomes",
      "top_output_stream",
      "top_plan_lengths",
      "top_plan_swap",
      "top_plan_words",
      "top_qpsk_clean",
      "top_qpsk_long",
      "top_qpsk_noisy",
      "top_r1_apsk",
      "top_r2_qpsk",
      "top_rate_offset",
      "top_refusal_run",
      "top_region_reuse",
      "top_regs",
      "top_reset",
      "top_reset_traffic",
      "top_ring_error",
      "top_ring_overrun",
      "top_sample_wrap",
      "top_silent_carrier",
      "top_slot_wrap",
      "top_slow_edges",
      "top_stall_off",
      "top_state_errors",
      "top_status_fifo",
      "top_swap_in_flight",
      "top_watchdog_early_kill",
      "top_watchdog_race",
      "accuracy_top",
      "load_full"
  };

  // The test modules reach the environment by the upward name env
  rbd_tb_top_env env ();

  initial begin
    string name;
    bit    known = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no test named, give +TEST=<name>");
    foreach (TEST_NAMES[i]) if (TEST_NAMES[i] == name) known = 1'b1;
    if (!known) $fatal(1, "no test %s in this testbench", name);
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  tb_top_alone_crowded       top_alone_crowded ();
  tb_top_back_to_back        top_back_to_back ();
  tb_top_counters            top_counters ();
  tb_top_cycle_slip          top_cycle_slip ();
  tb_top_decoder_counts      top_decoder_counts ();
  tb_top_decoder_faults      top_decoder_faults ();
  tb_top_detector_errors     top_detector_errors ();
  tb_top_edge_offsets        top_edge_offsets ();
  tb_top_empty_slots         top_empty_slots ();
  tb_top_end_stop            top_end_stop ();
  tb_top_erased_block        top_erased_block ();
  tb_top_input_gap           top_input_gap ();
  tb_top_iteration_budget    top_iteration_budget ();
  tb_top_llr_regions         top_llr_regions ();
  tb_top_log_order           top_log_order ();
  tb_top_long_bursts         top_long_bursts ();
  tb_top_long_slips          top_long_slips ();
  tb_top_lost_events         top_lost_events ();
  tb_top_mem_errors          top_mem_errors ();
  tb_top_mixed               top_mixed ();
  tb_top_no_context          top_no_context ();
  tb_top_norm_one            top_norm_one ();
  tb_top_outcomes            top_outcomes ();
  tb_top_output_stream       top_output_stream ();
  tb_top_plan_lengths        top_plan_lengths ();
  tb_top_plan_swap           top_plan_swap ();
  tb_top_plan_words          top_plan_words ();
  tb_top_qpsk_clean          top_qpsk_clean ();
  tb_top_qpsk_long           top_qpsk_long ();
  tb_top_qpsk_noisy          top_qpsk_noisy ();
  tb_top_r1_apsk             top_r1_apsk ();
  tb_top_r2_qpsk             top_r2_qpsk ();
  tb_top_rate_offset         top_rate_offset ();
  tb_top_refusal_run         top_refusal_run ();
  tb_top_region_reuse        top_region_reuse ();
  tb_top_regs                top_regs ();
  tb_top_reset               top_reset ();
  tb_top_reset_traffic       top_reset_traffic ();
  tb_top_ring_error          top_ring_error ();
  tb_top_ring_overrun        top_ring_overrun ();
  tb_top_sample_wrap         top_sample_wrap ();
  tb_top_silent_carrier      top_silent_carrier ();
  tb_top_slot_wrap           top_slot_wrap ();
  tb_top_slow_edges          top_slow_edges ();
  tb_top_stall_off           top_stall_off ();
  tb_top_state_errors        top_state_errors ();
  tb_top_status_fifo         top_status_fifo ();
  tb_top_swap_in_flight      top_swap_in_flight ();
  tb_top_watchdog_early_kill top_watchdog_early_kill ();
  tb_top_watchdog_race       top_watchdog_race ();
  tb_accuracy_top            accuracy_top ();
  tb_load_full               load_full ();

endmodule
