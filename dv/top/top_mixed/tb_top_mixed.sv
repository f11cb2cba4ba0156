// ============================================================================
// tb_top_mixed.sv : every mode on 16 carriers at mixed rates
// ============================================================================

module tb_top_mixed;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 4;
  localparam int SLOTS = 2 * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 61_440;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;

  // Bursts at 17 dB decode with a wide margin on both sides
  localparam int MODEL_ALLOWANCE = 0;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_mixed");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  task automatic wait_slot(int slot);
    while (env.slot_number < slot) @(posedge env.clk);
  endtask

  initial if (chosen) begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = (SLOTS + 1) * SLOT_CLOCKS + 2 * TAIL_CLOCKS;
    env.sb.model_allowance = MODEL_ALLOWANCE;

    // Bring-up and the first superframe's plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(ALL_CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    env.start_status_service();

    // Second superframe's plan, then an empty one so that nothing repeats
    wait_slot(1);
    env.load_plan({case_dir, "/plan_1.txt"});
    wait_slot(SUPERFRAME_SLOTS + 1);
    env.write_register(REG_PLAN_COUNT, 0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);

    // Outcomes
    env.wait_outcomes(longint'(SLOTS) * SLOT_CLOCKS + TAIL_CLOCKS);
    env.stop_status_service();
    env.sb.check_complete(1'b1);
    env.check_against_model();
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    env.finish();
    $finish;
  end

endmodule
