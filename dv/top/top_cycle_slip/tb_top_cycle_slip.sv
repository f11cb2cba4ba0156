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

  // Set when +TEST names this test
  bit chosen = test_chosen("top_cycle_slip");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Carrier 0 QPSK by 90 degrees, carrier 1 8PSK by 45 and carrier 2
    // 16APSK by 30, forward in slot 1 and back in slot 2
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Each burst decodes with its one slip counted
    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      if (!report_slips.exists(i)) continue;
      $display("terminal %0d: %0d slips reported", env.sb.expected[i].terminal, report_slips[i]);
      if (report_slips[i] != 1)
        env.sb.entry_error(i, $sformatf("%0d slips reported, expected 1", report_slips[i]));
    end
    close_test(CARRIERS);
  end

endmodule
