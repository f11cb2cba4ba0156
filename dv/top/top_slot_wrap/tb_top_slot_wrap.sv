// ============================================================================
// tb_top_slot_wrap.sv : superframe across the slot_count wrap
// ============================================================================

module tb_top_slot_wrap;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 9_600;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h00FF;

  // The superframe pulse comes with slot_count 0xFFFFFFFE, so slot indices 2
  // and 3 have slot_count 0 and 1
  localparam logic [31:0] FIRST_SLOT_COUNT = 32'hFFFF_FFFE;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_slot_wrap");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    env.first_slot = FIRST_SLOT_COUNT;
    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Every entry decoded on both sides of the wrap
    check_present_bursts();
    close_test(CARRIERS);
  end

endmodule
