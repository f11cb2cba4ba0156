// ============================================================================
// tb_top_no_context.sv : contexts run out behind a stalled output
// ============================================================================

module tb_top_no_context;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 3;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;

  // Nine short 16APSK bursts per carrier in slot 1 while the output takes
  // nothing. The status queue stops the decoder, bursts hold their contexts
  // until the watchdog, and later entries find no free context.
  localparam int RELEASE_SLOT = 2;

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  bit     polling = 1'b1;
  int     fifo_reports = 0;
  longint burst_end[int];
  longint commit_clock[int];

  // The status FIFO is emptied as reports come, so that none is lost
  task automatic poll_reports();
    logic [        31:0] level;
    logic [REPORT_W-1:0] report;
    int                  index;
    while (polling) begin
      env.read_register(REG_STATUS_LEVEL, level);
      repeat (level) begin
        for (int word = 0; word < REPORT_WORDS; word++) begin
          env.read_register(REG_STATUS_DATA0 + 16'(word * 4), report[32*word+:32]);
        end
        env.sb.add_fifo(report);
        fifo_reports++;
        index = env.sb.find(int'(report[RW0_TERMINAL_LSB+:TERMINAL_W]));
        if (index >= 0 && !commit_clock.exists(index)) commit_clock[index] = env.clock;
      end
    end
  endtask

  initial begin
    string       case_dir;
    int          count[NUM_OUTCOMES][32];
    int          outcome;
    int          reason;
    logic [31:0] stream_lost;
    logic [31:0] status_lost;
    longint      largest = 0;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks = SLOTS * SLOT_CLOCKS + 6 * TAIL_CLOCKS;
    env.ready_percent   = 0;

    // Bring-up and plan
    env.reset_for(10);
    env.wait_sweep();
    env.configure(CARRIERS);
    env.load_plan({case_dir, "/plan.txt"});

    // Traffic with the output stalled until slot 2. The stall is the
    // test's own, so the bound is checked at the commit to the status FIFO
    // and the scoreboard's check on the stream is turned off.
    env.start(case_dir);
    use_plan_slots();
    foreach (env.sb.expected[i]) begin
      burst_end[i] = env.sb.expected[i].end_clock;
      env.sb.expected[i].end_clock = -1;
    end
    fork
      poll_reports();
    join_none
    wait_slot(RELEASE_SLOT);
    env.ready_percent = 100;
    while (fifo_reports < env.sb.expected.size() && env.slot_number < SLOTS + 1)
      @(posedge env.clk);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    polling = 1'b0;
    repeat (200) @(posedge env.clk);

    // One report per entry, each a decode or a late outcome
    foreach (count[o, r]) count[o][r] = 0;
    foreach (env.sb.expected[i]) begin
      if (!env.sb.fifo_outcomes.exists(i)) begin
        env.sb.entry_error(i, "no FIFO outcome");
        continue;
      end
      outcome = env.sb.fifo_outcomes[i];
      reason  = env.sb.fifo_reasons[i];
      count[outcome][reason]++;
      if (outcome != int'(OUT_DECODED) && outcome != int'(OUT_LATE))
        env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", outcome, reason));
      if (env.sb.stream_outcomes.exists(i) && env.sb.stream_outcomes[i] != outcome)
        env.sb.entry_error(i, "FIFO and stream outcomes differ");
    end
    foreach (count[o, r]) begin
      if (count[o][r] != 0) $display("outcome %0d reason %0d: %0d entries", o, r, count[o][r]);
    end
    if (count[OUT_LATE][RSN_NO_CONTEXT] == 0) env.sb.error("no entry ended with no context");

    // Commit latency from the burst end
    foreach (commit_clock[i]) begin
      if (commit_clock[i] - burst_end[i] > largest) largest = commit_clock[i] - burst_end[i];
    end
    $display("largest commit latency %0d clocks from the burst end (bound %0d)", largest,
             OUTCOME_BOUND_CLOCKS);
    if (largest > OUTCOME_BOUND_CLOCKS) env.sb.error("commit latency past the bound");

    // Status words for other outcomes may be dropped from the stream, never
    // from the FIFO
    env.read_register(REG_STREAM_LOST, stream_lost);
    env.read_register(REG_STATUS_LOST, status_lost);
    $display("stream outcomes %0d, STREAM_LOST %0d, STATUS_LOST %0d", env.sb.stream_outcomes.num(),
             stream_lost, status_lost);
    if (status_lost != 0) env.sb.error("reports lost from the status FIFO");
    if (env.sb.stream_outcomes.num() + int'(stream_lost) != env.sb.expected.size())
      env.sb.error("stream outcomes and STREAM_LOST do not add up to the entries");

    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
