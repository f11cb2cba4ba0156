// ============================================================================
// tb_top_iteration_budget.sv : superframe iteration budget at low Es/N0
// ============================================================================

module tb_top_iteration_budget;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 2;
  localparam int SUPERFRAMES = 2;
  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 76_800;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 80;
  localparam logic [15:0] CARRIERS = 16'hFFFF;
  localparam int NUM_CARRIERS = 16;

  // Six iterations reserved per carrier and 20 shared, against 16 jobs that
  // would each run to the maximum of 20. The calibrated detection factor is
  // used because the bursts are at 1 dB.
  localparam int SHARE = 6;
  localparam int BUDGET = NUM_CARRIERS * SHARE + 20;
  localparam logic [31:0] CALIBRATED_DETECT = 32'h49;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_iteration_budget");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string        case_dir;
    int           iterations[SUPERFRAMES][NUM_CARRIERS];
    int           total;
    int           superframe;
    int           carrier;
    logic [31:0]  word;

    // Bring-up with the budget registers
    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.write_register(REG_DETECT, CALIBRATED_DETECT);
    env.write_register(REG_ITER_SHARE, 32'(SHARE));
    env.write_register(REG_ITER_BUDGET, 32'(BUDGET));
    start_case(case_dir);

    // Second plan for superframe 1, then an empty plan
    wait_slot(1);
    env.load_plan({case_dir, "/plan_1.txt"});
    wait_slot(SUPERFRAME_SLOTS + 1);
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);

    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Iterations of each carrier in each superframe, from the status words
    foreach (iterations[s, c]) iterations[s][c] = 0;
    foreach (env.sb.expected[i]) begin
      superframe = i / NUM_CARRIERS;
      carrier    = env.sb.expected[i].carrier;
      if (env.sb.outcome_of(i) == int'(OUT_NOT_CONVERGED)) begin
        if (env.sb.reason_of(i) != int'(RSN_ITER_BUDGET) && env.sb.reason_of(i) != int'(RSN_ITER_MAX))
          env.sb.entry_error(i, $sformatf("not converged with reason %0d", env.sb.reason_of(i)));
      end else if (env.sb.outcome_of(i) != int'(OUT_DECODED)) begin
        env.sb.entry_error(i, $sformatf("outcome %0d", env.sb.outcome_of(i)));
      end
    end
    foreach (status_iterations[i]) begin
      iterations[i/NUM_CARRIERS][env.sb.expected[i].carrier] += status_iterations[i];
      if (env.sb.reason_of(i) == int'(RSN_ITER_MAX) && status_iterations[i] != int'(ITERATION_MAX))
        env.sb.entry_error(i, $sformatf("iteration maximum after %0d iterations", status_iterations[i]));
    end

    // Every carrier gets its share, and no superframe runs past the budget
    for (int s = 0; s < SUPERFRAMES; s++) begin
      total = 0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        total += iterations[s][c];
        if (iterations[s][c] < SHARE)
          env.sb.error($sformatf("superframe %0d carrier %0d ran %0d iterations, share %0d", s, c,
                                 iterations[s][c], SHARE));
      end
      $display("superframe %0d: %0d iterations against a budget of %0d", s, total, BUDGET);
      if (total > BUDGET) env.sb.error($sformatf("superframe %0d ran past the budget", s));
    end
    close_test(CARRIERS);
  end

endmodule
