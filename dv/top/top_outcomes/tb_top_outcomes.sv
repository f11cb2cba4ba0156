// ============================================================================
// tb_top_outcomes.sv : every outcome and reason at the top level
// ============================================================================

module tb_top_outcomes;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 10;
  localparam int SUPERFRAME_SLOTS = 9;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0003;

  // Register values for the late and deadline slots
  localparam logic [31:0] SHORT_WATCHDOG = 32'd200;
  localparam logic [31:0] PAST_DEADLINE = 32'd1;
  localparam logic [31:0] ITERATION_DEADLINE = 32'd1_500;
  localparam logic [31:0] DEFAULT_DEADLINE = 32'd16_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_outcomes");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);

    // An empty plan follows, so the walk does not repeat in superframe 1
    wait_slot(1);
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);

    // Watchdog in slot 3, queue deadline in slot 4, iteration deadline in
    // slot 5
    wait_slot(3);
    env.write_register(REG_WATCHDOG, SHORT_WATCHDOG);
    wait_slot(4);
    env.write_register(REG_WATCHDOG, WATCHDOG_CLOCKS);
    env.write_register(REG_DEADLINE, PAST_DEADLINE);
    wait_slot(5);
    env.write_register(REG_DEADLINE, ITERATION_DEADLINE);
    wait_slot(6);
    env.write_register(REG_DEADLINE, DEFAULT_DEADLINE);

    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    expect_terminal(1, OUT_DECODED, RSN_NONE);
    expect_terminal(2, OUT_CRC_FAIL, RSN_NONE);
    expect_terminal(3, OUT_NOT_CONVERGED, RSN_ITER_MAX);
    expect_terminal(4, OUT_NO_BURST, RSN_DETECT);
    expect_terminal(5, OUT_LATE, RSN_WATCHDOG);
    expect_terminal(6, OUT_LATE, RSN_QUEUE_DEADLINE);
    expect_terminal(7, OUT_NOT_CONVERGED, RSN_ITER_DEADLINE);
    expect_terminal(8, OUT_MEM_ERROR, RSN_PLAN_RANGE);
    expect_terminal(9, OUT_MEM_ERROR, RSN_PLAN_LENGTH);
    expect_terminal(10, OUT_MEM_ERROR, RSN_PLAN_RANGE);
    expect_terminal(11, OUT_MEM_ERROR, RSN_PLAN_RATE);
    expect_terminal(12, OUT_DECODED, RSN_NONE);
    expect_terminal(13, OUT_MEM_ERROR, RSN_PLAN_OVERLAP);
    expect_terminal(14, OUT_DECODED, RSN_NONE);
    expect_terminal(15, OUT_LATE, RSN_SF_ENDED);
    close_test(CARRIERS);
  end

endmodule
