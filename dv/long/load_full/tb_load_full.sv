// ============================================================================
// tb_load_full.sv : 16 carriers of 16APSK 2/3 at full load
// ============================================================================

module tb_load_full;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 8;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;

  // Set when +TEST names this test
  bit chosen = test_chosen("load_full");

  // Every stage equal to the fixed twin
  initial if (chosen) env.exact_stages = STAGES_ALL;

  initial if (chosen) begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS;
    env.sb.model_allowance = 0;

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
    $display("late bursts %0d of %0d", env.sb.outcome_count[OUT_LATE], env.sb.expected.size());
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    env.finish();
    $finish;
  end

endmodule
