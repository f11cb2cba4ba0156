// ============================================================================
// tb_top_swap_in_flight.sv : plan swap with a burst in flight on every carrier
// ============================================================================

module tb_top_swap_in_flight;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 2;
  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 38_400;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 80;
  localparam logic [15:0] CARRIERS = 16'hFFFF;

  // Entries of the old plan, the last two never started
  localparam int OLD_ENTRIES = 18;
  localparam int IN_FLIGHT = 16;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_swap_in_flight");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Bursts of the old plan that are still arriving when the pulse comes
  function automatic int bursts_arriving();
    int count = 0;
    for (int i = 0; i < IN_FLIGHT; i++) begin
      if (env.clock < env.sb.expected[i].end_clock) count++;
    end
    return count;
  endfunction

  initial if (chosen) begin
    string case_dir;
    int    entry;
    int    arriving;

    // Old plan active from the first pulse
    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);

    // New plan requested in the old superframe, swapped at the next pulse
    wait_slot(1);
    env.load_plan({case_dir, "/plan_1.txt"});
    while (!(env.sf_pulse && env.slot_number == SUPERFRAME_SLOTS)) @(posedge env.clk);
    arriving = bursts_arriving();
    $display("%0d old bursts arriving at the swap", arriving);
    if (arriving != IN_FLIGHT) env.sb.error($sformatf("%0d bursts in flight, expected %0d", arriving, IN_FLIGHT));

    // Empty plan after the new one, so that its walk is not repeated
    wait_slot(SUPERFRAME_SLOTS + 1);
    expect_register(REG_PLAN_ACTIVE_COUNT, 32'(IN_FLIGHT), "PLAN_ACTIVE_COUNT of the new plan");
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);

    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Old bursts finish on their own entries, unstarted ones end with the
    // superframe, and the new plan runs from entry 0
    foreach (env.sb.expected[i]) begin
      if (i < IN_FLIGHT) env.sb.expect_outcome(i, OUT_DECODED);
      else if (i < OLD_ENTRIES) env.sb.expect_outcome(i, OUT_LATE, int'(RSN_SF_ENDED));
      else env.sb.expect_outcome(i, OUT_DECODED);
      entry = i < OLD_ENTRIES ? i : i - OLD_ENTRIES;
      if (report_entry.exists(i) && report_entry[i] != entry)
        env.sb.entry_error(i, $sformatf("report names entry %0d, expected %0d", report_entry[i], entry));
    end
    close_test(CARRIERS);
  end

endmodule
