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

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  initial begin
    string case_dir;
    int    decoded = 0;
    int    killed = 0;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.ready_percent   = READY_PERCENT;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});

    // One watchdog bound per slot
    env.start(case_dir);
    use_plan_slots();
    for (int slot = 1; slot <= SWEEP_SLOTS; slot++) begin
      wait_slot(slot);
      env.write_register(REG_WATCHDOG, 32'(WATCHDOG_FIRST + WATCHDOG_STEP * (slot - 1)));
    end
    wait_slot(CHECK_SLOT);
    env.write_register(REG_WATCHDOG, WATCHDOG_CLOCKS);

    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    drain_reports();
    print_outcomes();

    // Each burst is decoded or killed by the watchdog, never both, and the
    // switch checks that no packet was cut off or merged
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].slot == CHECK_SLOT) begin
        env.sb.expect_outcome(i, OUT_DECODED);
        continue;
      end
      if (env.sb.outcome_of(i) == int'(OUT_DECODED)) decoded++;
      else if (env.sb.outcome_of(i) == int'(OUT_LATE) && env.sb.reason_of(i) == int'(RSN_WATCHDOG))
        killed++;
      else
        env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", env.sb.outcome_of(i),
                                        env.sb.reason_of(i)));
    end
    $display("%0d decoded, %0d killed by the watchdog", decoded, killed);
    if (decoded == 0 || killed == 0) env.sb.error("the sweep did not give both outcomes");

    check_statistics(CARRIERS);
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
