// ============================================================================
// tb_top_empty_slots.sv : empty slots end with no burst
// ============================================================================

module tb_top_empty_slots;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 6;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 60;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_empty_slots");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, 16'h0001, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.drain_status_fifo();

    check_present_bursts();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
