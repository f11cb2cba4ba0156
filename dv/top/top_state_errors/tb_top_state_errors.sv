// ============================================================================
// tb_top_state_errors.sv : timing engine state RAM errors by backdoor
// ============================================================================

module tb_top_state_errors;

  import rbd_pkg::*;
  import rbd_env_pkg::*;

  localparam int SLOTS = 4;
  localparam int SLOT_CLOCKS = 22_400;
  localparam int TAIL_CLOCKS = 30_000;
  localparam int READY_PERCENT = 70;
  localparam logic [15:0] CARRIERS = 16'h0003;
  localparam int TIMING_MEMORY_PORT = 7;

  // One fault in each burst: the loop or the fetch state word, one bit or
  // two, once the burst has this many symbols behind it
  localparam int FAULTS = 4;
  localparam int FAULT_SYMBOLS = 80;
  localparam int FIRST_BIT = 7;
  localparam int TERMINAL[FAULTS] = '{1, 2, 3, 4};
  localparam bit IN_FETCH[FAULTS] = '{1'b0, 1'b0, 1'b1, 1'b1};
  localparam bit DOUBLE[FAULTS] = '{1'b1, 1'b0, 1'b1, 1'b0};

  // Set when +TEST names this test
  bit chosen = test_chosen("top_state_errors");

  // Every stage must equal the fixed twin's, except in the bursts that a
  // double-bit error ends
  initial if (chosen) env.exact_stages = STAGES_ALL;

  `include "rbd_recovery_tasks.svh"

  // ==========================================================================
  // Contexts of the target bursts
  // ==========================================================================

  int       fault_ctx        [FAULTS];
  rbd_tag_t fault_tag        [FAULTS];
  bit       fault_armed      [FAULTS];
  bit       fault_placed     [FAULTS];
  int       fault_symbols    [FAULTS];
  int       state_events     [FAULTS] [2];
  int       stray_events = 0;

  initial if (chosen) begin
    for (int f = 0; f < FAULTS; f++) begin
      fault_ctx[f]     = -1;
      fault_armed[f]   = 1'b0;
      fault_placed[f]  = 1'b0;
      fault_symbols[f] = 0;
    end
  end

  // The estimate names the burst's terminal and its context
  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n && env.dut.u_timing.est_fire) begin
      for (int f = 0; f < FAULTS; f++) begin
        if (int'(env.dut.u_timing.est.desc.terminal) == TERMINAL[f]) begin
          fault_ctx[f]   = int'(env.dut.u_timing.est.tag.ctx);
          fault_tag[f]   = env.dut.u_timing.est.tag;
          fault_armed[f] = 1'b1;
        end
      end
    end
  end

  // Symbols whose state went back, by burst
  always @(posedge env.clk) if (chosen) begin
    if (env.rst_n && env.dut.u_timing.g_write && !env.dut.u_timing.g_side.first) begin
      for (int f = 0; f < FAULTS; f++) begin
        if (fault_armed[f] && env.dut.u_timing.g_side.tag == fault_tag[f]) fault_symbols[f]++;
      end
    end
  end

  // ==========================================================================
  // Faults
  // ==========================================================================

  // A word is hit only while no operation of its context is in flight, so
  // that the next one reads it from the array and no earlier write-back can
  // land over it
  function automatic bit loop_idle(int ctx);
    return !env.dut.u_timing.busy[ctx] && !env.dut.u_timing.unwritten[ctx];
  endfunction

  function automatic bit fetch_idle(int ctx);
    for (int s = 0; s < $size(env.dut.u_timing.u_fetch.stage_valid); s++) begin
      if (env.dut.u_timing.u_fetch.stage_valid[s] &&
          int'(env.dut.u_timing.u_fetch.stage_ctx[s]) == ctx)
        return 1'b0;
    end
    return !env.dut.u_timing.u_fetch.reach_pending ||
        int'(env.dut.u_timing.u_fetch.reach_pending_tag.ctx) != ctx;
  endfunction

  always @(negedge env.clk) if (chosen) begin
    int ctx;
    for (int f = 0; f < FAULTS; f++) begin
      ctx = fault_ctx[f];
      if (fault_armed[f] && !fault_placed[f] && fault_symbols[f] >= FAULT_SYMBOLS &&
          env.dut.u_timing.active[ctx]) begin
        if (!IN_FETCH[f] && loop_idle(ctx)) begin
          env.dut.u_timing.u_loop_state.u_ram.g_flops.memory[ctx][FIRST_BIT] ^= 1'b1;
          if (DOUBLE[f])
            env.dut.u_timing.u_loop_state.u_ram.g_flops.memory[ctx][FIRST_BIT+1] ^= 1'b1;
          fault_placed[f] = 1'b1;
        end else if (IN_FETCH[f] && fetch_idle(ctx)) begin
          env.dut.u_timing.u_fetch.u_state.u_ram.g_flops.memory[ctx][FIRST_BIT] ^= 1'b1;
          if (DOUBLE[f])
            env.dut.u_timing.u_fetch.u_state.u_ram.g_flops.memory[ctx][FIRST_BIT+1] ^= 1'b1;
          fault_placed[f] = 1'b1;
        end
        if (fault_placed[f])
          $display(
              "fault %0d placed in context %0d after %0d symbols, %s, %0d bits",
              f,
              ctx,
              fault_symbols[f],
              IN_FETCH[f] ? "fetch" : "loop",
              DOUBLE[f] ? 2 : 1
          );
      end
    end
  end

  // State memory events as they leave the engine, by the burst they name
  always @(posedge env.clk) if (chosen) begin
    bit matched;
    if (env.rst_n && env.dut.mem_event_valid[TIMING_MEMORY_PORT] &&
        env.dut.mem_event_ready[TIMING_MEMORY_PORT]) begin
      matched = 1'b0;
      for (int f = 0; f < FAULTS; f++) begin
        if (fault_armed[f] && env.dut.mem_event[TIMING_MEMORY_PORT].tag == fault_tag[f] &&
            env.dut.mem_event[TIMING_MEMORY_PORT].mem == MEM_STATE &&
            env.dut.mem_event[TIMING_MEMORY_PORT].address ==
                ((16'(STATE_TIMING) << STATE_UNIT_LSB) | 16'(fault_ctx[f]))) begin
          state_events[f][env.dut.mem_event[TIMING_MEMORY_PORT].uncorrectable]++;
          matched = 1'b1;
        end
      end
      if (!matched) stray_events++;
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial if (chosen) begin
    string        case_dir;
    logic  [31:0] corrected;
    logic  [31:0] uncorrected;
    int           index;

    bring_up(case_dir, CARRIERS, READY_PERCENT, SLOTS * SLOT_CLOCKS + 4 * TAIL_CLOCKS);
    start_case(case_dir);
    collect_outcomes(SLOTS * SLOT_CLOCKS + TAIL_CLOCKS);

    // Two bits end only their own burst, one bit leaves it decoded with the
    // model's LLRs
    foreach (env.sb.expected[i]) begin
      index = -1;
      for (int f = 0; f < FAULTS; f++) begin
        if (env.sb.expected[i].terminal == TERMINAL[f]) index = f;
      end
      if (index >= 0 && DOUBLE[index]) env.sb.expect_outcome(i, OUT_MEM_ERROR, int'(RSN_STATE_ECC));
      else env.sb.expect_outcome(i, OUT_DECODED);
    end

    // One event for each fault, of its kind
    for (int f = 0; f < FAULTS; f++) begin
      $display("fault %0d: placed %0d, %0d corrected and %0d uncorrectable events", f,
               fault_placed[f], state_events[f][0], state_events[f][1]);
      if (!fault_placed[f]) env.sb.error($sformatf("fault %0d was never placed", f));
      if (state_events[f][DOUBLE[f]] != 1 || state_events[f][!DOUBLE[f]] != 0)
        env.sb.error($sformatf("fault %0d did not give exactly one event of its kind", f));
    end
    if (stray_events != 0) env.sb.error($sformatf("%0d state events name no fault", stray_events));

    // Counters and log
    env.read_register(REG_CORRECTED, corrected);
    env.read_register(REG_UNCORRECTED, uncorrected);
    $display("CORRECTED %0d, UNCORRECTED %0d", corrected, uncorrected);
    if (corrected != 32'd2) env.sb.error("corrected state errors not counted once each");
    if (uncorrected != 32'd2) env.sb.error("uncorrectable state errors not counted once each");
    read_error_log();
    for (int f = 0; f < FAULTS; f++) begin
      if (log_matches(MEM_STATE, DOUBLE[f], fault_ctx[f], int'(fault_tag[f].gen)) != 1)
        env.sb.error($sformatf("fault %0d is not in the error log once", f));
    end

    // The fixed twin runs the ended bursts to their end, so only their
    // stages are reported
    for (int f = 0; f < FAULTS; f++) begin
      if (DOUBLE[f]) env.exempt_stages(TERMINAL[f]);
    end
    close_test(CARRIERS);
  end

endmodule
