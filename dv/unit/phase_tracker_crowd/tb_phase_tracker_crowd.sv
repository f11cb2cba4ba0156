// ============================================================================
// tb_phase_tracker_crowd.sv : phase tracker test with 25 bursts in flight
// ============================================================================

module tb_phase_tracker_crowd;

  tb_phase_tracker #(
      .BURSTS        (25),
      .MAX_SYMBOLS   (2600),
      .WATCHDOG      (3_000_000),
      .RESPONSE_DELAY(2)
  ) u_test ();

endmodule
