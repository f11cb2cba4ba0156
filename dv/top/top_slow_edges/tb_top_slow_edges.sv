// ============================================================================
// tb_top_slow_edges.sv : 0.25 Msym/s bursts at the window edges, output held
// ============================================================================

module tb_top_slow_edges;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 115_200;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'h0001;

  // The output is held from shortly before each burst end until well after
  // its decode, so that the framer and the watchdog both wait on it
  localparam int HOLD_BEFORE_END = 5_000;
  localparam int HOLD_AFTER_END = 15_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_slow_edges");

  // Every stage must equal the fixed twin's
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  task automatic hold_output();
    foreach (env.sb.expected[i]) begin
      while (env.clock < env.sb.expected[i].end_clock - HOLD_BEFORE_END) @(posedge env.clk);
      env.ready_percent = 0;
      while (env.clock < env.sb.expected[i].end_clock + HOLD_AFTER_END) @(posedge env.clk);
      env.ready_percent = 100;
    end
  endtask

  initial if (chosen) begin
    string  case_dir;
    longint latency;
    longint largest = 0;

    bring_up(case_dir, CARRIERS, 100, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);

    // Traffic 8 symbols early and late, with the output held at each end.
    // Reports are popped as they are written, so that the clock of each
    // commit is known to within one poll.
    start_case(case_dir);
    fork
      poll_reports();
      hold_output();
    join_none
    env.wait_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);
    polling = 1'b0;
    repeat (200) @(posedge env.clk);
    print_outcomes();

    // Commit latency from the true burst end, which includes the timing
    // offset
    foreach (env.sb.expected[i]) begin
      env.sb.expect_outcome(i, OUT_DECODED);
      if (!commit_clock.exists(i)) continue;
      latency = commit_clock[i] - env.sb.expected[i].end_clock;
      $display("terminal %0d: committed %0d clocks after its burst end",
               env.sb.expected[i].terminal, latency);
      if (latency > largest) largest = latency;
      if (latency > OUTCOME_BOUND_CLOCKS) env.sb.entry_error(i, "commit past the outcome bound");
    end
    $display("largest commit latency %0d clocks", largest);
    close_test(CARRIERS);
  end

endmodule
