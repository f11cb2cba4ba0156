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

  rbd_tb_top_env env ();

  initial begin
    string        case_dir;
    rbd_outcome_e model_expected;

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

    // Sent bursts decode, empty slots end with no burst on detection
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].present) begin
        env.sb.expect_outcome(i, OUT_DECODED);
        model_expected = OUT_DECODED;
      end else begin
        env.sb.expect_outcome(i, OUT_NO_BURST, int'(RSN_DETECT));
        model_expected = OUT_NO_BURST;
      end
      if (env.model_outcome(i, MODEL_FIXED) != int'(model_expected))
        env.sb.entry_error(i, "the model disagrees with the stimulus");
    end
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
