// ============================================================================
// tb_top_r2_qpsk.sv : 16 QPSK 1/3 1,536-bit bursts ending together
// ============================================================================

module tb_top_r2_qpsk;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 41_600;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;
  localparam int MODEL_ALLOWANCE = 0;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_r2_qpsk");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  initial if (chosen) begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS;
    env.sb.model_allowance = MODEL_ALLOWANCE;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(ALL_CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    env.start_status_service();

    // Outcomes
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.stop_status_service();
    env.sb.check_complete(1'b1);
    env.check_against_model();
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    env.finish();
    $finish;
  end

endmodule
