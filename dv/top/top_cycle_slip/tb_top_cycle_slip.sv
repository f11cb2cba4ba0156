// ============================================================================
// tb_top_cycle_slip.sv : phase slips between pilot blocks, each modulation
// ============================================================================

module tb_top_cycle_slip;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0007;

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  initial begin
    string case_dir;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.ready_percent   = READY_PERCENT;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});

    // Carrier 0 QPSK by 90 degrees, carrier 1 8PSK by 45 and carrier 2
    // 16APSK by 30, forward in slot 1 and back in slot 2
    env.start(case_dir);
    use_plan_slots();
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    drain_reports();
    print_outcomes();

    // Each burst decodes with its one slip counted
    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      if (!report_slips.exists(i)) continue;
      $display("terminal %0d: %0d slips reported", env.sb.expected[i].terminal, report_slips[i]);
      if (report_slips[i] != 1)
        env.sb.entry_error(i, $sformatf("%0d slips reported, expected 1", report_slips[i]));
    end
    check_statistics(CARRIERS);
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
