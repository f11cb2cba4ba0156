// ============================================================================
// tb_top_erased_block.sv : burst whose channel LLRs are all zero
// ============================================================================

module tb_top_erased_block;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] ALL_CARRIERS = 16'hFFFF;
  localparam int ERASED_TERMINAL = 1;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_erased_block");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Demapper beats of one terminal, and how many carry a nonzero LLR
  function automatic int llr_beats(int terminal, output int nonzero);
    nonzero = 0;
    if (!env.stages.bursts.exists(terminal)) return 0;
    foreach (env.stages.bursts[terminal].records[STAGE_LLR][n]) begin
      if (env.stages.bursts[terminal].records[STAGE_LLR][n][0] != '0) nonzero++;
    end
    return env.stages.bursts[terminal].records[STAGE_LLR].size();
  endfunction

  initial if (chosen) begin
    string case_dir;
    int    index;
    int    beats;
    int    nonzero;

    bring_up(case_dir, ALL_CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.check_against_model();

    // The case holds only if every data symbol reached the decoder with
    // zero LLRs
    index = index_of(ERASED_TERMINAL);
    beats = llr_beats(ERASED_TERMINAL, nonzero);
    $display("terminal %0d: %0d LLR beats, %0d with a nonzero LLR", ERASED_TERMINAL, beats,
             nonzero);
    if (beats != env.sb.expected[index].data_symbols || nonzero != 0)
      env.sb.entry_error(index, $sformatf("%0d LLR beats, %0d nonzero, so the block is not erased",
                                          beats, nonzero));

    // A block with no channel information is never decoded, on the design
    // or on the model
    case (env.sb.outcome_of(index))
      int'(OUT_NOT_CONVERGED): env.sb.expect_outcome(index, OUT_NOT_CONVERGED, int'(RSN_ITER_MAX));
      int'(OUT_CRC_FAIL):      env.sb.expect_outcome(index, OUT_CRC_FAIL, int'(RSN_NONE));
      default:
        env.sb.entry_error(index, $sformatf("outcome %0d, expected not converged or CRC fail",
                                            env.sb.outcome_of(index)));
    endcase
    if (!env.sb.model_results.exists(index))
      env.sb.entry_error(index, "the model was not run");
    else if (env.sb.model_results[index].outcome == MODEL_DECODED)
      env.sb.entry_error(index, "the model decodes the erased block");
    close_test(ALL_CARRIERS);
  end

endmodule
