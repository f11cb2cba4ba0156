// ============================================================================
// tb_top_no_context.sv : contexts run out behind a stalled output
// ============================================================================

module tb_top_no_context;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;

  // Nine short 16APSK bursts per carrier in slot 1 while the output takes
  // nothing. The status queue stops the decoder, bursts hold their contexts
  // until the watchdog, and later entries find no free context.
  localparam int RELEASE_SLOT = 2;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_no_context");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, 0, SLOTS * SLOT_CLOCKS + 6 * TAIL_CLOCKS);
    start_case(case_dir);

    // Output stalled until slot 2
    start_polling();
    wait_slot(RELEASE_SLOT);
    env.ready_percent = 100;
    stop_polling(SLOTS, TAIL_CLOCKS);

    tally_fifo_outcomes(1'b0);
    if (fifo_count[OUT_LATE][RSN_NO_CONTEXT] == 0) env.sb.error("no entry ended with no context");
    check_commit_latency();
    check_lost_reports();

    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
