// ============================================================================
// tb_top_watchdog_race.sv : watchdog kills against CRC passes, output stalled
// ============================================================================

module tb_top_watchdog_race;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 11;
  localparam int SWEEP_SLOTS = 8;
  localparam int CHECK_SLOT = 9;
  localparam int SLOT_CLOCKS = 44_800;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // Watchdog bound of each burst slot, swept down across the decode time so
  // that some bursts pass and some are killed, on an output that takes one
  // beat in five. Slot 9 runs at the usual bound to show that the kills
  // left nothing behind.
  localparam int READY_PERCENT = 20;
  localparam int WATCHDOG_FIRST = 2_050;
  localparam int WATCHDOG_STEP = 250;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_watchdog_race");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    sweep_watchdog(WATCHDOG_FIRST, -WATCHDOG_STEP, SWEEP_SLOTS, CHECK_SLOT);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    check_sweep(CHECK_SLOT);
    close_test(CARRIERS);
  end

endmodule
