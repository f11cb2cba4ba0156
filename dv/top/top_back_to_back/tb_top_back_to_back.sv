// ============================================================================
// tb_top_back_to_back.sv : one-symbol guards and an empty slot after 16APSK
// ============================================================================

module tb_top_back_to_back;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 6;
  localparam int SLOT_CLOCKS = 35_200;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0001;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_back_to_back");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Slot 1 first burst late, slot 2 second burst early, slot 3 a strong
    // 16APSK burst that ends one symbol before the empty slot 4 entry
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    check_present_bursts();
    close_test(CARRIERS);
  end

endmodule
