// ============================================================================
// tb_top_qpsk_noisy.sv : QPSK rate 1/3 at 3 dB with offsets
// ============================================================================

module tb_top_qpsk_noisy;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 5;
  localparam int SLOT_CLOCKS = 86_400;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 80;

  // The front end is not bit-true to the model, so one burst that the
  // model decodes may be lost by the design.
  localparam int DECODE_ALLOWANCE = 1;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_qpsk_noisy");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  initial if (chosen) begin
    string case_dir;
    int    model_decoded = 0;
    int    design_decoded = 0;
    int    outcome;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.ready_percent   = READY_PERCENT;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'h0001);
    env.load_plan({case_dir, "/plan.txt"});

    // Traffic
    env.start(case_dir);
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.drain_status_fifo();

    // Outcomes against the fixed-point model
    foreach (env.sb.expected[i]) begin
      outcome = env.sb.outcome_of(i);
      if (env.model_outcome(i, MODEL_FIXED) == int'(OUT_DECODED)) model_decoded++;
      if (outcome == int'(OUT_DECODED)) design_decoded++;
      if (outcome == int'(OUT_NO_BURST) || outcome == int'(OUT_LATE) ||
          outcome == int'(OUT_MEM_ERROR))
        env.sb.entry_error(i, $sformatf("outcome %0d for a burst that was sent", outcome));
    end
    $display("decoded: design %0d, model %0d", design_decoded, model_decoded);
    if (design_decoded + DECODE_ALLOWANCE < model_decoded)
      env.sb.error("design decoded fewer bursts than the model allows");
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
