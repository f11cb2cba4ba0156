// ============================================================================
// tb_top_output_stream.sv : output stream under backpressure and reset
// ============================================================================

module tb_top_output_stream;

  import rbd_pkg::*;
  import rbd_env_pkg::*;
  import rbd_regs_dpi_pkg::*;

  localparam int SUPERFRAME_SLOTS      = 4;
  localparam int SLOTS                 = 6;
  localparam int SLOT_CLOCKS           = 22_400;
  localparam int TAIL_CLOCKS           = 30_000;
  localparam int RESET_SLOT            = 2;
  localparam int RESET_PHASE           = 17_000;  // some bursts decoding, the rest arriving
  localparam int RESET_CLOCKS          = 20;
  localparam int SWEEP_CLOCKS          = 8_192;
  localparam int SWEEP_SLACK           = 64;
  localparam int PATTERN_PERIOD        = 7_000;
  localparam int LONG_STALL            = 3_000;
  localparam int RANDOM_PERCENT        = 35;
  localparam logic [23:0] PROBE_SAMPLE = 24'h00F_00A;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_output_stream");

  // Stage comparison with the fixed twin, reported only
  initial if (chosen) env.exact_stages = STAGES_NONE;

  `include "rbd_regs_tasks.svh"

  // ==========================================================================
  // Backpressure
  // ==========================================================================

  // Long stalls alternate with a random ready
  bit     pattern_on = 1'b0;
  longint pattern_clock = 0;

  always @(negedge env.clk) if (chosen) begin
    if (pattern_on) begin
      env.ready_percent = (pattern_clock % PATTERN_PERIOD) < LONG_STALL ? 0 : RANDOM_PERCENT;
      pattern_clock++;
    end
  end

  // ==========================================================================
  // Stream monitors
  // ==========================================================================

  int stream_order[$];
  bit quiet = 1'b0;
  int quiet_errors = 0;
  int status_words = 0;

  // Status word fields the scoreboard leaves out, and the header's fields
  // against the scoreboard's
  always @(posedge env.clk) if (chosen) begin
    int      outcome;
    int      iterations;
    status_t status;
    if (env.rst_n === 1'b1 && env.m_axis_tvalid === 1'b1 && env.m_axis_tready === 1'b1 &&
        env.m_axis_tuser === 1'b1) begin
      outcome    = field(env.m_axis_tdata, "RBD_SW_OUTCOME");
      iterations = field(env.m_axis_tdata, "RBD_SW_ITER");
      status     = decode_status(env.m_axis_tdata);
      if (field(env.m_axis_tdata, "RBD_SW_SLOT") != status.slot ||
          field(env.m_axis_tdata, "RBD_SW_TERMINAL") != status.terminal ||
          field(env.m_axis_tdata, "RBD_SW_CARRIER") != status.carrier ||
          outcome != int'(status.outcome) ||
          field(env.m_axis_tdata, "RBD_SW_REASON") != int'(status.reason) ||
          iterations != status.iterations ||
          field(env.m_axis_tdata, "RBD_SW_BYTES") != status.payload_bytes)
        env.sb.error($sformatf("header fields of status word %h disagree", env.m_axis_tdata));
      status_words++;
      stream_order.push_back(field(env.m_axis_tdata, "RBD_SW_TERMINAL"));
      if (outcome == int'(OUT_DECODED) && (iterations == 0 || iterations > ITERATION_MAX))
        env.sb.error($sformatf("decoded with %0d iterations", iterations));
      if (outcome >= int'(OUT_NO_BURST) && iterations != 0)
        env.sb.error($sformatf("outcome %0d with %0d iterations", outcome, iterations));
    end
  end

  // No beat is offered in reset or during the sweep
  always @(negedge env.clk) if (chosen) begin
    if (quiet && env.m_axis_tvalid !== 1'b0) begin
      if (quiet_errors == 0)
        env.sb.error($sformatf("m_axis_tvalid %b at clock %0d, rst_n %b, s_axis_tready %b",
                               env.m_axis_tvalid, env.clock, env.rst_n, env.s_axis_tready));
      quiet_errors++;
    end
  end

  // ==========================================================================
  // Reset in traffic
  // ==========================================================================

  task automatic wait_slot(int slot, int phase);
    while (env.slot_number < slot || (env.slot_number == slot && env.slot_phase < phase))
      @(negedge env.clk);
  endtask

  // Reset while a payload is part sent, then a sample, an APB read and a
  // ready output in the first clock after the release
  task automatic reset_in_traffic(output int outcomes_before);
    logic [31:0] value;
    logic        error;
    longint      release_clock;
    longint      ready_clock = -1;
    longint      accepted_before;
    longint      deadline = env.clock + 4_000;
    int          arriving;

    while (!(env.m_axis_tvalid === 1'b1 && env.m_axis_tuser === 1'b0) && env.clock < deadline)
      @(negedge env.clk);
    if (env.clock >= deadline) $display("no payload beat was pending at the reset");
    outcomes_before = env.sb.stream_outcomes.num();
    arriving = 0;
    foreach (env.sb.expected[i])
      if (env.sb.expected[i].slot == RESET_SLOT && env.sb.expected[i].end_clock > env.clock)
        arriving++;
    $display("reset at slot %0d phase %0d with %0d outcomes on the stream and %0d bursts arriving",
             env.slot_number, env.slot_phase, outcomes_before, arriving);
    if (arriving == 0) env.sb.error("no burst was arriving at the reset");

    pattern_on = 1'b0;
    env.ready_percent = 100;
    env.rst_n          <= 1'b0;
    env.samples_enable <= 1'b0;
    @(posedge env.clk);
    quiet = 1'b1;
    repeat (RESET_CLOCKS - 2) @(posedge env.clk);

    // The probe is queued one clock early so that it is offered in the
    // first clock after the release
    env.channelizer.flush();
    env.channelizer.inject(0, PROBE_SAMPLE);
    @(posedge env.clk);
    env.rst_n <= 1'b1;

    // The clock read here is one edge behind, so the release edge is the next
    release_clock   = env.clock + 1;
    accepted_before = env.channelizer.sent_samples;

    fork
      begin
        access(1'b0, address_of("ID"), 32'h0, 4'h0, 3'h0, value, error);
        if (apb_setup_clock != release_clock)
          env.sb.error($sformatf("APB set-up %0d clocks after the release",
                                 apb_setup_clock - release_clock));
        if (error !== 1'b0 || value !== 32'(constant("RBD_ID_VALUE")))
          env.sb.error($sformatf("ID read %h, pslverr %b, after the release", value, error));
        if (apb_done_clock - release_clock < SWEEP_CLOCKS)
          env.sb.error($sformatf("APB read done %0d clocks after the release",
                                 apb_done_clock - release_clock));
      end
      begin
        @(negedge env.clk);
        if (env.m_axis_tready !== 1'b1) env.sb.error("m_axis_tready low in the first clock");
        if (env.s_axis_tvalid !== 1'b1) env.sb.error("no sample offered in the first clock");
        while (env.s_axis_tready !== 1'b1) begin
          if (env.channelizer.sent_samples != accepted_before)
            env.sb.error("sample accepted during the sweep");
          @(negedge env.clk);
        end
        ready_clock = env.clock;
      end
    join
    quiet = 1'b0;

    if (ready_clock - release_clock < SWEEP_CLOCKS ||
        ready_clock - release_clock > SWEEP_CLOCKS + SWEEP_SLACK)
      env.sb.error($sformatf("s_axis_tready rose %0d clocks after the release",
                             ready_clock - release_clock));
    repeat (4) @(negedge env.clk);
    if (env.channelizer.pending.size() != 0) env.sb.error("probe sample not accepted");
    if (env.channelizer.sent_samples != accepted_before + 1)
      env.sb.error("probe sample not taken exactly once");
    $display("s_axis_tready rose %0d clocks after the release, the APB read completed after %0d",
             ready_clock - release_clock, apb_done_clock - release_clock);
  endtask

  // Entries of the first plan that the reset cleared never end, so the
  // wait covers the second plan only
  task automatic wait_second_plan(longint limit_clocks);
    longint deadline = env.clock + limit_clocks;
    int     open_entries = 1;
    while (open_entries != 0 && env.clock < deadline) begin
      repeat (100) @(negedge env.clk);
      open_entries = 0;
      foreach (env.sb.expected[i])
        if (env.sb.expected[i].slot > SUPERFRAME_SLOTS && !env.sb.stream_outcomes.exists(i))
          open_entries++;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string        case_dir;
    int           outcomes_before;
    int           had_outcome[int];
    int           fifo_order[$];
    int           after_reset[$];
    logic [ 31:0] level;
    logic [127:0] report;

    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "CASE_DIR not given");
    env.watchdog_clocks   = SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS;
    env.allow_input_stall = 1'b1;

    // Bring-up and the first plan, every carrier
    env.reset_for(10);
    env.wait_sweep();
    env.configure(16'hFFFF);
    env.load_plan({case_dir, "/plan.txt"});
    env.start(case_dir);
    pattern_on = 1'b1;

    // Reset inside the second slot of bursts
    wait_slot(RESET_SLOT, RESET_PHASE);
    reset_in_traffic(outcomes_before);
    foreach (env.sb.expected[i]) if (env.sb.stream_outcomes.exists(i)) had_outcome[i] = 1;
    stream_order.delete();

    // Second plan after the reset, then an empty plan so it runs once
    env.samples_enable <= 1'b1;
    env.configure(16'hFFFF);
    env.load_plan({case_dir, "/plan_1.txt"});
    pattern_clock = 0;
    pattern_on    = 1'b1;
    wait_slot(SUPERFRAME_SLOTS + 1, 0);
    write_name("PLAN_COUNT", 0);
    write_name("PLAN_CTRL", 32'(constant("RBD_PLAN_SWAP")));
    wait_slot(SLOTS, 0);
    pattern_on = 1'b0;
    env.ready_percent = 100;
    wait_second_plan(TAIL_CLOCKS);
    repeat (1_000) @(negedge env.clk);

    // FIFO, in the same commit order as the stream
    read_name("STATUS_LEVEL", level);
    repeat (level) begin
      pop_report(report);
      fifo_order.push_back(field(report[31:0], "RBD_RW0_TERMINAL"));
      env.sb.add_fifo(report);
    end
    if (fifo_order != stream_order)
      env.sb.error($sformatf("FIFO order %p, stream order %p", fifo_order, stream_order));

    // Entries of the first plan end before the reset or not at all, the
    // second plan decodes on every carrier
    foreach (env.sb.expected[i]) begin
      if (env.sb.expected[i].slot > SUPERFRAME_SLOTS) begin
        env.sb.expect_outcome(i, OUT_DECODED);
        if (!env.sb.fifo_outcomes.exists(i)) env.sb.entry_error(i, "no FIFO outcome");
        else if (env.sb.fifo_outcomes[i] != env.sb.stream_outcomes[i])
          env.sb.entry_error(i, "FIFO and stream outcomes differ");
      end else if (had_outcome.exists(i)) begin
        env.sb.expect_outcome(i, OUT_DECODED);
      end else if (env.sb.stream_outcomes.exists(i) || env.sb.fifo_outcomes.exists(i)) begin
        env.sb.entry_error(i, "outcome for an entry cleared by the reset");
      end
    end
    if (outcomes_before == 0) env.sb.error("no outcome before the reset");

    report_latency();
    if (rbd_regs_misses() != 0) env.sb.error("header constants missing from the DPI table");
    $display("%0d status words, %0d outcomes before the reset", status_words, outcomes_before);
    env.finish();
    $finish;
  end

endmodule
