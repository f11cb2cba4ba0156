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

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  initial begin
    string        case_dir;
    rbd_outcome_e expected;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.ready_percent   = READY_PERCENT;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});

    // Slot 1 first burst late, slot 2 second burst early, slot 3 a strong
    // 16APSK burst that ends one symbol before the empty slot 4 entry
    env.start(case_dir);
    use_plan_slots();
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    drain_reports();
    print_outcomes();

    // Entries run through the model in start order, as it needs them
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].present) begin
        env.sb.expect_outcome(i, OUT_DECODED);
        expected = OUT_DECODED;
      end else begin
        env.sb.expect_outcome(i, OUT_NO_BURST, int'(RSN_DETECT));
        expected = OUT_NO_BURST;
      end
      if (env.model_outcome(i, MODEL_FIXED) != int'(expected))
        env.sb.entry_error(i, "the model disagrees with the stimulus");
    end
    check_statistics(CARRIERS);
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
