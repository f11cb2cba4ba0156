// ============================================================================
// tb_top_watchdog_early_kill.sv : watchdog kills from the first slot, then decodes
// ============================================================================

module tb_top_watchdog_early_kill;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 11;
  localparam int SWEEP_SLOTS = 8;
  localparam int CHECK_SLOT = 9;
  localparam int SLOT_CLOCKS = 44_800;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // Watchdog bound of each burst slot, swept up from 300 clocks, so that
  // the first bursts after reset are killed before their decode and the
  // later ones have time to pass. Slot 9 runs at the usual bound to show
  // that the kills left nothing behind.
  localparam int READY_PERCENT = 20;
  localparam int WATCHDOG_FIRST = 300;
  localparam int WATCHDOG_STEP = 250;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_watchdog_early_kill");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    sweep_watchdog(WATCHDOG_FIRST, +WATCHDOG_STEP, SWEEP_SLOTS, CHECK_SLOT);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    check_sweep(CHECK_SLOT);
    close_test(CARRIERS);
  end

endmodule
