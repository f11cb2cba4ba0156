// ============================================================================
// tb_top_ring_overrun.sv : long bursts overrun the ring behind a stalled output
// ============================================================================

module tb_top_ring_overrun;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 57_600;
  localparam int TAIL_CLOCKS = 40_000;
  localparam logic [15:0] CARRIERS = 16'hFFFF;

  // Eight short 16APSK bursts a carrier on 14 carriers fill the LLR
  // regions while the output takes nothing, then two long QPSK bursts start
  // at 3 Msym/s. They wait behind the short bursts for LLR regions, their
  // symbol regions fill, the timing engine stops reading their carriers and
  // the ring moves on past their samples. The decode deadline is raised to
  // 19,000 clocks so that queued jobs keep their regions longer. With the
  // reset deadline and six short bursts a carrier, the long bursts fell
  // only 83 symbols behind the 256 of the ring and decoded.
  localparam int LONG_TERMINALS[2] = '{57, 58};
  localparam int RING_SYMBOLS = RBD_CFG_DEFAULT.RING_SYMBOLS;
  localparam int RELEASE_SLOT = 2;
  localparam int RELEASE_CLOCKS = 20_000;
  localparam logic [31:0] LONG_DEADLINE = 32'd19_000;

  rbd_tb_top_env env ();

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Contexts, regions and symbol progress
  // ==========================================================================

  int     index_of_tag[int];
  int     contexts_open[int];
  int     regions_held[int];
  longint start_clock[int];
  longint llr_grant_clock[int];
  longint overrun_clock[int];
  int     symbols_written[int];
  int     deepest_backlog[int];

  function automatic int index_from_tag(rbd_tag_t tag);
    return index_of_tag.exists(int'(tag)) ? index_of_tag[int'(tag)] : -1;
  endfunction

  always @(posedge env.clk) begin
    int index;
    int key;
    if (env.rst_n) begin
      if (env.dut.ctx_start_valid) begin
        index = env.sb.find(int'(env.dut.ctx_start.desc.terminal));
        index_of_tag[int'(env.dut.ctx_start.tag)] = index;
        contexts_open[int'(env.dut.ctx_start.tag.ctx)] = index;
        start_clock[index] = env.clock;
      end
      if (env.dut.commit_valid && env.dut.commit_ready && env.dut.commit.has_context)
        contexts_open.delete(int'(env.dut.commit.tag.ctx));

      if (env.dut.region_event_valid) begin
        key = 256 * int'(env.dut.region_event.region.pool) + int'(env.dut.region_event.region.region);
        index = index_from_tag(env.dut.region_event.region.tag);
        if (env.dut.region_event.grant) begin
          regions_held[key] = index;
          if (env.dut.region_event.region.pool == POOL_LLR && index >= 0)
            llr_grant_clock[index] = env.clock;
        end else begin
          regions_held.delete(key);
        end
      end

      if (env.dut.tim_ring_rsp_valid && env.dut.tim_ring_rsp.status == RING_OVERRUN) begin
        index = index_from_tag(env.dut.tim_ring_rsp.tag);
        if (index >= 0 && !overrun_clock.exists(index)) overrun_clock[index] = env.clock;
      end
      if (env.dut.sym_written_valid) begin
        index = index_from_tag(env.dut.sym_written.tag);
        if (index >= 0) symbols_written[index] = int'(env.dut.sym_written.count);
      end
    end
  end

  // Symbols of a long burst that have arrived but are not yet in its
  // symbol region
  always @(posedge env.clk) begin
    int     index;
    int     carrier;
    longint arrived;
    if (env.rst_n && env.run_start >= 0) begin
      foreach (LONG_TERMINALS[n]) begin
        index = env.sb.find(LONG_TERMINALS[n]);
        if (index < 0 || !start_clock.exists(index)) continue;
        carrier = env.sb.expected[index].carrier;
        arrived = (env.clock - env.run_start - env.channelizer.sample_clock(
            carrier, longint'(env.sb.expected[index].nominal_sample))) /
            (2 * env.channelizer.period[carrier]);
        if (arrived > env.sb.expected[index].burst_length)
          arrived = env.sb.expected[index].burst_length;
        if (arrived - symbols_written[index] > deepest_backlog[index])
          deepest_backlog[index] = int'(arrived) - symbols_written[index];
      end
    end
  end

  // ==========================================================================
  // Status FIFO, emptied as reports come so that none is lost
  // ==========================================================================

  bit     polling = 1'b1;
  int     fifo_reports = 0;
  longint burst_end[int];
  longint commit_clock[int];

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

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    string       case_dir;
    int          count[NUM_OUTCOMES][32];
    int          outcome;
    int          reason;
    int          index;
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
    env.write_register(REG_DEADLINE, LONG_DEADLINE);
    env.load_plan({case_dir, "/plan.txt"});

    // Traffic with the output stalled into slot 2. The bound is checked at
    // the commit to the status FIFO, as the stall is the test's own.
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
    repeat (RELEASE_CLOCKS) @(posedge env.clk);
    env.ready_percent = 100;
    while (fifo_reports < env.sb.expected.size() && env.slot_number < SLOTS + 1)
      @(posedge env.clk);
    repeat (TAIL_CLOCKS) @(posedge env.clk);
    polling = 1'b0;
    repeat (200) @(posedge env.clk);

    // Long bursts end late with ring overrun
    foreach (LONG_TERMINALS[n]) begin
      index = index_of(LONG_TERMINALS[n]);
      $display("terminal %0d: LLR region %0s, %0d symbols written, backlog up to %0d symbols against a ring of %0d, %0s",
               LONG_TERMINALS[n], llr_grant_clock.exists(index) ? $sformatf(
               "granted %0d clocks after the start", llr_grant_clock[index] - start_clock[index]) :
               "never granted", symbols_written[index], deepest_backlog[index], RING_SYMBOLS,
               overrun_clock.exists(index) ? "overrun read by the timing engine" : "no overrun read");
      if (!env.sb.fifo_outcomes.exists(index)) continue;
      if (env.sb.fifo_outcomes[index] != int'(OUT_LATE) ||
          env.sb.fifo_reasons[index] != int'(RSN_RING_OVERRUN))
        env.sb.entry_error(index, $sformatf("outcome %0d reason %0d, expected late with ring overrun",
                                            env.sb.fifo_outcomes[index], env.sb.fifo_reasons[index]));
    end

    // Every other burst is decoded, late or cut short by its deadline
    foreach (count[o, r]) count[o][r] = 0;
    foreach (env.sb.expected[i]) begin
      if (!env.sb.fifo_outcomes.exists(i)) begin
        env.sb.entry_error(i, "no FIFO outcome");
        continue;
      end
      outcome = env.sb.fifo_outcomes[i];
      reason  = env.sb.fifo_reasons[i];
      count[outcome][reason]++;
      if (outcome != int'(OUT_DECODED) && outcome != int'(OUT_LATE) &&
          !(outcome == int'(OUT_NOT_CONVERGED) && reason == int'(RSN_ITER_DEADLINE)))
        env.sb.entry_error(i, $sformatf("outcome %0d reason %0d", outcome, reason));
      if (env.sb.stream_outcomes.exists(i) && env.sb.stream_outcomes[i] != outcome)
        env.sb.entry_error(i, "FIFO and stream outcomes differ");
    end
    foreach (count[o, r]) begin
      if (count[o][r] != 0) $display("outcome %0d reason %0d: %0d entries", o, r, count[o][r]);
    end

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

    // Contexts and regions all returned
    $display("contexts still open %0d, regions still held %0d", contexts_open.num(),
             regions_held.num());
    if (contexts_open.num() != 0) env.sb.error("contexts left open");
    if (regions_held.num() != 0) env.sb.error("regions left held");

    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
