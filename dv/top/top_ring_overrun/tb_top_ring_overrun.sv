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

  // Ten short 16APSK 4/5 bursts a carrier on 14 carriers, 170 symbols
  // apart, hold every LLR region while the output takes nothing and use up
  // the 64 contexts in the fifth wave. The two long QPSK bursts at 3 Msym/s
  // start within that wave, when only the top context numbers are free. The
  // tracker serves the lowest waiting context first, so they wait for an
  // LLR region in their symbol regions until the ring runs past their
  // samples. The decode deadline is raised to 19,000 clocks so that queued
  // jobs keep their regions longer. With eight 16APSK 2/3 bursts a carrier
  // 200 symbols apart the long bursts got contexts 55 and 56, waited at
  // most 2,400 clocks and decoded.
  localparam int RING_SYMBOLS = RBD_CFG_DEFAULT.RING_SYMBOLS;
  localparam int RELEASE_SLOT = 2;
  localparam int RELEASE_CLOCKS = 20_000;
  localparam logic [31:0] LONG_DEADLINE = 32'd19_000;

  // Set when +TEST names this test
  bit chosen = test_chosen("top_ring_overrun");

  // Every stage must equal the fixed twin's, except in the bursts ended by
  // a ring overrun or the watchdog, which the model does not follow
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // LLR grants and symbol progress
  // ==========================================================================

  longint llr_grant_clock[int];
  longint symbol_grant_clock[int];
  longint overrun_clock[int];
  int     symbols_written[int];
  int     deepest_backlog[int];
  int     long_bursts[$];
  int     symbol_regions = 0;
  int     most_symbol_regions = 0;

  always @(posedge env.clk) if (chosen) begin
    int index;
    if (env.rst_n) begin
      if (env.dut.region_event_valid) begin
        index = index_from_tag(env.dut.region_event.region.tag);
        if (env.dut.region_event.region.pool == POOL_SYMBOL)
          symbol_regions += env.dut.region_event.grant ? 1 : -1;
        if (symbol_regions > most_symbol_regions) most_symbol_regions = symbol_regions;
        if (index >= 0 && env.dut.region_event.grant) begin
          if (env.dut.region_event.region.pool == POOL_LLR) llr_grant_clock[index] = env.clock;
          else symbol_grant_clock[index] = env.clock;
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
  always @(posedge env.clk) if (chosen) begin
    int     index;
    int     carrier;
    longint arrived;
    if (env.rst_n && env.run_start >= 0) begin
      foreach (long_bursts[n]) begin
        index = long_bursts[n];
        if (!start_clock.exists(index)) continue;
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

  function automatic string delay_text(longint grant[int], int index);
    if (!grant.exists(index) || !start_clock.exists(index)) return "-";
    return $sformatf("%0d", grant[index] - start_clock[index]);
  endfunction

  // One line a burst: context, region grants after the start, outcome
  function automatic void print_trace();
    $display("terminal carrier context start symbol_grant llr_grant report outcome reason");
    foreach (env.sb.expected[i]) begin
      $display("%0d %0d %0d %0d %s %s %s %0d %0d", env.sb.expected[i].terminal,
               env.sb.expected[i].carrier, start_tag.exists(i) ? int'(start_tag[i].ctx) : -1,
               start_clock.exists(i) ? start_clock[i] - env.run_start : -1,
               delay_text(symbol_grant_clock, i), delay_text(llr_grant_clock, i),
               delay_text(commit_clock, i),
               env.sb.fifo_outcomes.exists(i) ? env.sb.fifo_outcomes[i] : -1,
               env.sb.fifo_reasons.exists(i) ? env.sb.fifo_reasons[i] : -1);
    end
    $display("symbol regions held at once, most %0d", most_symbol_regions);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string case_dir;
    int    index;

    bring_up(case_dir, CARRIERS, 0, SLOTS * SLOT_CLOCKS + 6 * TAIL_CLOCKS);
    env.write_register(REG_DEADLINE, LONG_DEADLINE);
    start_case(case_dir);
    foreach (env.sb.expected[i]) if (env.sb.expected[i].burst_length > RING_SYMBOLS) long_bursts.push_back(i);
    if (long_bursts.size() == 0) $fatal(1, "no burst longer than the ring");

    // Output stalled into slot 2
    start_polling();
    wait_slot(RELEASE_SLOT);
    repeat (RELEASE_CLOCKS) @(posedge env.clk);
    env.ready_percent = 100;
    stop_polling(SLOTS, TAIL_CLOCKS);

    // Long bursts end late with ring overrun
    print_trace();
    foreach (long_bursts[n]) begin
      index = long_bursts[n];
      $display("terminal %0d: LLR region %0s, %0d symbols written, backlog up to %0d symbols against a ring of %0d, %0s",
               env.sb.expected[index].terminal, llr_grant_clock.exists(index) ? $sformatf(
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
    tally_fifo_outcomes(1'b1);
    check_commit_latency();
    check_lost_reports();
    check_resources_returned();

    foreach (env.sb.expected[i]) begin
      if (env.sb.fifo_outcomes.exists(i) && env.sb.fifo_outcomes[i] == int'(OUT_LATE) &&
          (env.sb.fifo_reasons[i] == int'(RSN_RING_OVERRUN) ||
           env.sb.fifo_reasons[i] == int'(RSN_WATCHDOG)))
        env.exempt_stages(env.sb.expected[i].terminal);
    end

    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
