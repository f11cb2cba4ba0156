// ============================================================================
// tb_top_end_stop.sv : carriers stopping just after their burst
// ============================================================================

module tb_top_end_stop;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 38_400;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0FFF;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_end_stop");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Every burst has all its samples, so every burst decodes
    check_present_bursts();
    close_test(CARRIERS);
  end

endmodule
