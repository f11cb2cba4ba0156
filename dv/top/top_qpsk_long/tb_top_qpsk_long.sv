// ============================================================================
// tb_top_qpsk_long.sv : 4,096-symbol QPSK 1/3 bursts near 1 dB
// ============================================================================

module tb_top_qpsk_long;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 161_280;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;
  localparam int MODEL_ALLOWANCE = 0;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_qpsk_long");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS);
    env.sb.model_allowance = MODEL_ALLOWANCE;

    // One burst a carrier in slot 1, slot 0 idle for the noise floor
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Outcomes, report fields and stages against the fixed twin
    env.check_against_model();
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    close_test(CARRIERS);
  end

endmodule
