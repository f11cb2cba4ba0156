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
  localparam int RING_SYMBOLS = RBD_CFG_DEFAULT.RING_SYMBOLS;
  localparam int RELEASE_SLOT = 2;
  localparam int RELEASE_CLOCKS = 20_000;
  localparam logic [31:0] LONG_DEADLINE = 32'd19_000;

  rbd_tb_top_env env ();

  // Stage comparison with the fixed twin, reported only
  initial env.exact_stages = STAGES_NONE;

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

  always @(posedge env.clk) begin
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
  always @(posedge env.clk) begin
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
    $display("terminal carrier context start symbol_grant llr_grant outcome reason");
    foreach (env.sb.expected[i]) begin
      $display("%0d %0d %0d %0d %s %s %0d %0d", env.sb.expected[i].terminal,
               env.sb.expected[i].carrier, start_tag.exists(i) ? int'(start_tag[i].ctx) : -1,
               start_clock.exists(i) ? start_clock[i] - env.run_start : -1,
               delay_text(symbol_grant_clock, i), delay_text(llr_grant_clock, i),
               env.sb.fifo_outcomes.exists(i) ? env.sb.fifo_outcomes[i] : -1,
               env.sb.fifo_reasons.exists(i) ? env.sb.fifo_reasons[i] : -1);
    end
    $display("symbol regions held at once, most %0d", most_symbol_regions);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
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

    check_statistics(CARRIERS, 1'b1);
    env.finish();
    $finish;
  end

endmodule
