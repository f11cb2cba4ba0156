// ============================================================================
// tb_top_stall_off.sv : carrier stopping mid-burst with STALL 0
// ============================================================================

module tb_top_stall_off;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 10;
  localparam int SLOT_CLOCKS = 19_200;
  localparam int TAIL_CLOCKS = 20_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0003;

  // Carrier 1 stops 300 samples after its burst's nominal start, after
  // detection, and sends nothing more
  localparam int STOPPED_CARRIER = 1;
  localparam logic [31:0] STALL_OFF = 32'd0;

  // Context bound of the interface specification, in clocks from the
  // allocation. It is counted in steps of 1,024 clocks, so the context may
  // end from the earliest value on.
  localparam longint CONTEXT_BOUND_EARLIEST = 1_739_776;
  localparam longint CONTEXT_BOUND_CLOCKS = 1_741_200;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_stall_off");

  // Every stage must equal the fixed twin's, except those of the stopped
  // burst, which the model runs on to its end
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Commit of the stopped context
  // ==========================================================================

  int     stopped_index = -1;
  longint stopped_commit = -1;

  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n && stopped_index >= 0 && start_tag.exists(stopped_index) &&
        env.dut.commit_valid && env.dut.commit_ready && env.dut.commit.has_context &&
        env.dut.commit.tag == start_tag[stopped_index] && stopped_commit < 0)
      stopped_commit = env.clock;
  end

  // Late by the context bound, committed within it, and never before it
  function automatic void check_stopped();
    int     outcome = env.sb.outcome_of(stopped_index);
    int     reason = env.sb.reason_of(stopped_index);
    longint age;

    if (outcome != int'(OUT_LATE) || reason != int'(RSN_WATCHDOG))
      env.sb.entry_error(stopped_index, $sformatf(
                         "outcome %0d reason %0d, expected late by the watchdog", outcome, reason));
    if (!start_clock.exists(stopped_index)) begin
      env.sb.entry_error(stopped_index, "no context allocated");
      return;
    end
    if (stopped_commit < 0) begin
      env.sb.entry_error(stopped_index, $sformatf("no commit %0d clocks after the allocation",
                                                  env.clock - start_clock[stopped_index]));
      return;
    end
    age = stopped_commit - start_clock[stopped_index];
    $display("stopped burst committed %0d clocks after its allocation, %0d after its nominal end",
             age, stopped_commit - burst_end[stopped_index]);
    if (age > CONTEXT_BOUND_CLOCKS || age < CONTEXT_BOUND_EARLIEST)
      env.sb.entry_error(stopped_index, $sformatf(
                         "committed %0d clocks after the allocation, expected %0d to %0d", age,
                         CONTEXT_BOUND_EARLIEST, CONTEXT_BOUND_CLOCKS));
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string  case_dir;
    longint limit;

    bring_up(case_dir, CARRIERS, READY_PERCENT,
             SLOTS * SLOT_CLOCKS + CONTEXT_BOUND_CLOCKS + 4 * TAIL_CLOCKS);
    env.write_register(REG_STALL, STALL_OFF);
    start_case(case_dir);

    // The stopped burst is held to the context bound instead of the outcome
    // bound from its end, which it never reaches
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].carrier != STOPPED_CARRIER) continue;
      stopped_index = i;
      burst_end[i] = env.sb.expected[i].end_clock;
      env.sb.expected[i].end_clock = -1;
      env.exempt_stages(env.sb.expected[i].terminal);
    end

    // An empty plan from the second superframe on, so that nothing repeats
    wait_slot(1);
    env.write_register(REG_PLAN_COUNT, 0);
    env.write_register(REG_PLAN_CTRL, PLAN_SWAP_REQUEST);

    // Every outcome, or the context bound and a tail after the allocation
    while (!start_clock.exists(stopped_index) && env.clock < burst_end[stopped_index])
      @(posedge env.clk);
    limit = start_clock.exists(stopped_index) ?
        start_clock[stopped_index] + CONTEXT_BOUND_CLOCKS + TAIL_CLOCKS - env.clock : TAIL_CLOCKS;
    collect_outcomes(limit);

    // The running carrier decodes, the stopped one ends late by the context
    // bound and gives its context back
    foreach (env.sb.expected[i]) begin
      if (i == stopped_index) check_stopped();
      else env.sb.expect_outcome(i, OUT_DECODED);
    end
    check_resources_returned();
    close_test(CARRIERS);
  end

endmodule
