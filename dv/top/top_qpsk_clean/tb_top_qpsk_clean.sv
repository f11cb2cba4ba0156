// ============================================================================
// tb_top_qpsk_clean.sv : clean QPSK rate 1/3 payloads end to end
// ============================================================================

module tb_top_qpsk_clean;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 86_400;
  localparam int TAIL_CLOCKS = 40_000;
  localparam int READY_PERCENT = 70;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_qpsk_clean");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  initial if (chosen) begin
    string case_dir;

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

    // Every burst decoded
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED);
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
