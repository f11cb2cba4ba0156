// ============================================================================
// tb_top_norm_one.sv : clean bursts decoded with NORM at one eighth
// ============================================================================

module tb_top_norm_one;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 44_800;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;
  localparam logic [31:0] NORM_ONE_EIGHTH = 32'd1;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_norm_one");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    // The model runs at the same factor
    env.norm_eighths = NORM_ONE_EIGHTH;
    bring_up(case_dir, ALL_CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    expect_register(REG_NORM, NORM_ONE_EIGHTH, "NORM");
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Every burst decoded, and the model agrees
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED, int'(RSN_NONE));
    env.check_against_model();
    close_test(ALL_CARRIERS);
  end

endmodule
