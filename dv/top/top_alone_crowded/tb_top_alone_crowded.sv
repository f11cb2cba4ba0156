// ============================================================================
// tb_top_alone_crowded.sv : one burst alone and among 15 that end with it
// ============================================================================

module tb_top_alone_crowded;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 2;
  localparam int SLOT_CLOCKS = 44_800;
  localparam int TAIL_CLOCKS = 30_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;
  localparam int ALONE_TERMINAL = 1;
  localparam int CROWDED_TERMINAL = 2;
  localparam int MODEL_ALLOWANCE = 0;

  // Both runs start from reset with every carrier enabled and the same
  // register values, and carrier 0 gets the same samples in the same slot
  // positions. The crowded bursts have the same length and no timing
  // offset, so they end within 16 clocks of each other, one sample a clock
  // being the input's limit.
  // Set when +TEST names this test
  bit chosen = test_chosen("top_alone_crowded");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // Records of the two instances, stage by stage
  function automatic void compare_instances();
    int            alone = ALONE_TERMINAL;
    int            crowded = CROWDED_TERMINAL;
    stage_record_t first;
    stage_record_t second;
    int            count;
    bit            same;

    if (!env.stages.bursts.exists(alone) || !env.stages.bursts.exists(crowded)) begin
      env.sb.error("no stage records of one of the two instances");
      return;
    end
    env.stages.bursts[alone].sort_written();
    env.stages.bursts[crowded].sort_written();
    for (int stage = STAGE_DETECT; stage <= STAGE_SLIPS; stage++) begin
      count = env.stages.bursts[alone].records[stage].size();
      same  = count == env.stages.bursts[crowded].records[stage].size();
      for (int r = 0; same && r < count; r++) begin
        first  = env.stages.bursts[alone].records[stage][r];
        second = env.stages.bursts[crowded].records[stage][r];
        if (first != second) begin
          env.sb.error($sformatf("%s record %0d: alone %h, crowded %h", stage_name(stage), r,
                                 first, second));
          same = 1'b0;
        end
      end
      if (count != env.stages.bursts[crowded].records[stage].size())
        env.sb.error($sformatf("%s: %0d records alone, %0d crowded", stage_name(stage), count,
                               env.stages.bursts[crowded].records[stage].size()));
      $display("%s: %0d records alone, %0d crowded, %s", stage_name(stage), count,
               env.stages.bursts[crowded].records[stage].size(), same ? "equal" : "different");
    end
  endfunction

  initial if (chosen) begin
    string case_dir;
    int    first_crowded;

    bring_up(case_dir, CARRIERS, 100, 2 * (SLOTS * SLOT_CLOCKS + 2 * TAIL_CLOCKS));
    env.sb.model_allowance = MODEL_ALLOWANCE;

    // Alone, carrier 0 only
    env.load_plan({case_dir, "/alone/plan.txt"});
    env.start({case_dir, "/alone"});
    use_plan_slots();
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.check_against_model();
    check_statistics(CARRIERS);

    // Reset, then the same burst among 15 others
    first_crowded = env.sb.expected.size();
    env.time_run       <= 1'b0;
    env.samples_enable <= 1'b0;
    repeat (4) @(posedge env.clk);
    env.channelizer.flush();
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/crowded/plan.txt"});
    env.start({case_dir, "/crowded"});
    use_plan_slots();
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    env.check_against_model(MODEL_FIXED, first_crowded);

    // The watched burst's records do not depend on the traffic
    compare_instances();
    foreach (env.sb.expected[i]) env.sb.expect_outcome(i, OUT_DECODED);
    if (env.sb.outcome_count[OUT_LATE] != 0) env.sb.error("late outcomes");
    check_statistics(CARRIERS, 1'b0, first_crowded);
    report_latency();
    env.sb.check_complete(1'b1);
    env.finish();
    $finish;
  end

endmodule
