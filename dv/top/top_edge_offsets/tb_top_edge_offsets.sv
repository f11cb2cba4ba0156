// ============================================================================
// tb_top_edge_offsets.sv : bursts at the corners of the search range
// ============================================================================

module tb_top_edge_offsets;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h000F;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_edge_offsets");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  initial if (chosen) begin
    string case_dir;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Timing of +-8 symbols and frequency of +-5% in all four pairs
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      if (env.model_outcome(i, MODEL_FIXED) != int'(OUT_DECODED))
        env.sb.entry_error(i, "the model does not decode this burst");
    end
    close_test(CARRIERS);
  end

endmodule
