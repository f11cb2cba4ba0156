// ============================================================================
// tb_top_plan_swap.sv : plans swapped at superframe pulses
// ============================================================================

module tb_top_plan_swap;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 3;
  localparam int SLOTS = 3 * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 50;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_plan_swap");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    // Longer plan swapped in at the first pulse
    bring_up(case_dir, 16'h0001, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    wait_slot(1);
    expect_register(REG_PLAN_ACTIVE_COUNT, 32'd2, "active count");

    // Shorter plan for superframe 1
    env.load_plan({case_dir, "/plan_1.txt"});
    wait_slot(SUPERFRAME_SLOTS + 1);
    expect_register(REG_PLAN_ACTIVE_COUNT, 32'd1, "active count");

    // Empty plan for superframe 2, whose bank still holds the longer plan
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
    wait_slot(2 * SUPERFRAME_SLOTS + 1);
    expect_register(REG_PLAN_ACTIVE_COUNT, 32'd0, "active count");

    // Run out the last superframe and the decode tail
    wait_slot(SLOTS);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    env.drain_status_fifo();

    // One decoded outcome per entry; a repeat would be a second outcome
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED);
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
