// ============================================================================
// tb_top_plan_lengths.sv : plans of four, two, one and no entries in turn
// ============================================================================

module tb_top_plan_lengths;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SUPERFRAME_SLOTS = 3;
  localparam int SUPERFRAMES = 5;
  localparam int SLOTS = SUPERFRAMES * SUPERFRAME_SLOTS;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 60;
  localparam logic [15:0] CARRIERS = 16'h0003;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_plan_lengths");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Active count seen in the first slot of each superframe
  localparam int ACTIVE_COUNT[SUPERFRAMES] = '{4, 2, 1, 0, 0};

  task automatic check_active_count(int superframe);
    wait_slot(superframe * SUPERFRAME_SLOTS);
    expect_register(REG_PLAN_ACTIVE_COUNT, 32'(ACTIVE_COUNT[superframe]),
                    $sformatf("PLAN_ACTIVE_COUNT in superframe %0d", superframe));
  endtask

  initial if (chosen) begin
    string       case_dir;
    logic [31:0] status;

    // Four entries in bank 0 for superframe 0
    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    check_active_count(0);

    // Two entries in bank 1 for superframe 1
    env.load_plan({case_dir, "/plan_1.txt"});
    check_active_count(1);

    // One entry over the four of bank 0, whose old tail must stay unused
    env.load_plan({case_dir, "/plan_2.txt"});
    check_active_count(2);

    // Bank 1 emptied for superframe 3, and superframe 4 walks it again
    env.write_register(REG_PLAN_COUNT, 32'd0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);
    check_active_count(3);
    env.read_register(REG_STATUS_LEVEL, status);
    check_active_count(4);
    expect_register(REG_STATUS_LEVEL, status, "STATUS_LEVEL over the empty superframe");

    wait_slot(SLOTS);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    drain_reports();
    print_outcomes();

    // One decoded outcome per entry, and nothing else
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED);    close_test(CARRIERS);
  end

endmodule
