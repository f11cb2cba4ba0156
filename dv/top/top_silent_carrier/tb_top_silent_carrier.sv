// ============================================================================
// tb_top_silent_carrier.sv : silent and disabled carriers, skipped slot
// ============================================================================

module tb_top_silent_carrier;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 7;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] SCENARIO_CARRIERS = 16'h000F;
  localparam logic [15:0] ENABLED_CARRIERS = 16'h000B;
  localparam int DISABLED_CARRIER = 2;
  localparam int SILENT_CARRIER = 1;
  localparam int SKIPPED_SLOT = 4;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_silent_carrier");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // The slot counter steps by two into physical slot 4, so slot index 4 is
  // never seen and the later slots of the superframe move up by one. The
  // extra step is made half a clock after the boundary edge, before the
  // design samples the new count.
  task automatic skip_slot();
    while (!(env.slot_number == SKIPPED_SLOT - 1 && env.slot_phase == env.slot_clocks - 1))
      @(posedge env.clk);
    @(negedge env.clk);
    env.timebase.slot_count = env.timebase.slot_count + 32'd1;
  endtask

  initial if (chosen) begin
    string       case_dir;
    logic [31:0] status;
    int          carrier;

    // Carrier 2 left disabled, one slot skipped
    bring_up(case_dir, ENABLED_CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    skip_slot();
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Silent carrier stalls, disabled carrier fails validation, skipped
    // slot is missed, every other burst decodes
    foreach (env.sb.expected[i]) begin
      carrier = env.sb.expected[i].carrier;
      if (carrier == SILENT_CARRIER)
        env.sb.expect_outcome(i, OUT_LATE, int'(RSN_INPUT_STALL));
      else if (carrier == DISABLED_CARRIER)
        env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_PLAN_CARRIER));
      else if (env.sb.expected[i].slot == SKIPPED_SLOT)
        env.sb.expect_outcome(i, OUT_LATE, int'(RSN_SLOT_MISSED));
      else
        env.sb.expect_outcome(i, OUT_DECODED);
    end

    // Samples of the disabled carrier are dropped and flagged, counted once
    // the last slot has been sent
    wait_slot(SLOTS);
    expect_register(REG_SAMPLES_DROPPED, 32'(env.channelizer.stream_length[DISABLED_CARRIER]),
                    "SAMPLES_DROPPED");
    env.read_register(REG_IRQ_STATUS, status);
    if (!status[IRQ_INPUT_ERROR]) env.sb.error("input error interrupt not raised");
    close_test(SCENARIO_CARRIERS);
  end

endmodule
